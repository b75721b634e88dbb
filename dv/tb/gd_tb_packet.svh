// Packets, tokens and the check counter shared by the testbench classes

class gd_log;
  static int unsigned checks;
  static int unsigned failures;
  static longint cycle;
  static bit verbose;
  static int unsigned max_failures = 50;

  // A test that plants a fault names the failure texts it must raise. A failure that contains
  // one of them is counted as caught instead of failed, and the test checks that it came.
  static string planted[$];
  static int unsigned caught;

  // Stop at a bound of failed checks, so that a broken run ends early and its log stays short
  static function void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  static function bit contains(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  // Failure of a check already counted, such as an assertion's else branch
  static function void fail(string what);
    foreach (planted[i]) begin
      if (contains(what, planted[i])) begin
        caught++;
        $display("[%0d] planted fault caught: %s", cycle, what);
        return;
      end
    end
    failures++;
    $error("[%0d] check failed: %s", cycle, what);
    if (failures >= max_failures)
      $fatal(1, "TEST FAILED, stopped at the bound (%0d of %0d checks)", failures, checks);
  endfunction

  static function void note(string what);
    if (verbose) $display("[%0d] %s", cycle, what);
  endfunction
endclass

// Bytes a link moves per cycle, in 1/1152 byte, for a given fraction of the
// 200 Gb/s line rate in percent. 200 Gb/s over the flit rate of 360 MHz is
// 625/1152 of a flit per cycle, so the figure scales with the build's flit.
function automatic int unsigned link_rate_fixed(int unsigned percent);
  return FLIT_BYTES * 625 * percent / 100;
endfunction

function automatic int unsigned units_of(int unsigned length);
  return ((length + FLIT_BYTES - 1) / FLIT_BYTES) * CELL_UNITS;
endfunction

function automatic int unsigned flits_of(int unsigned length);
  return (length + FLIT_BYTES - 1) / FLIT_BYTES;
endfunction

class gd_packet;
  kind_e                kind;
  vl_t                  vl;
  sl_t                  sl;
  logic           [6:0] flags;
  node_t                dst_id;
  node_t                src_id;
  int unsigned          length;
  epoch_t               epoch;
  logic           [3:0] spare;

  // Tag carried in the reserved header bytes: sending port and sequence
  int unsigned          port;
  int unsigned          seq;

  byte unsigned         bytes[];

  // Routing function the sender expects (its epoch), and error shaping
  int                   fn;
  int unsigned          send_flits;
  int unsigned          extra_flits;
  bit                   expect_drop;

  longint               t_in;

  function new();
    fn = 0;
    expect_drop = 0;
    t_in = -1;
  endfunction

  function bit is_data();
    return kind == KIND_UC || kind == KIND_MC;
  endfunction

  function int unsigned charge();
    return is_data() ? units_of(length) : 0;
  endfunction

  function int unsigned num_flits();
    return is_data() ? flits_of(length) : 1;
  endfunction

  // Header image with every reserved bit set from the tag or at random
  function hdr_t header();
    hdr_t h;
    h = '0;
    h.kind = kind;
    h.vl = vl;
    h.sl = sl;
    h.flags = flags;
    h.dst_id = dst_id;
    h.src_id = src_id;
    h.length = len_t'(length);
    h.epoch = epoch;
    h.rsvd0 = spare;
    h.rsvd1 = spare ^ 4'h5;
    h.rsvd2 = spare[2:0];
    h.rsvd3 = {seq, 8'(port), 16'(seq ^ 32'h5a5a)};
    return h;
  endfunction

  // Payload after the header, at random; the header goes into bytes 0 to 15
  function void build();
    hdr_t h;
    int unsigned total;
    total = num_flits() * FLIT_BYTES;
    bytes = new[total];
    h = header();
    for (int i = 0; i < HDR_BYTES; i++) bytes[i] = h[8*i+:8];
    for (int i = HDR_BYTES; i < total; i++) bytes[i] = (i < length) ? 8'($urandom) : 8'h00;
    send_flits = num_flits();
    extra_flits = 0;
  endfunction

  function flit_data_t flit(int unsigned index);
    flit_data_t d;
    d = '0;
    if (index < num_flits())
      for (int i = 0; i < FLIT_BYTES; i++) d[8*i+:8] = bytes[index*FLIT_BYTES+i];
    else
      for (int i = 0; i < FLIT_BYTES; i++) d[8*i+:8] = 8'($urandom);
    return d;
  endfunction

  static function gd_packet token(kind_e kind, vl_t vl, epoch_t epoch);
    gd_packet t;
    t = new();
    t.kind = kind;
    t.vl = (kind == KIND_TOKEN) ? vl : '0;
    t.sl = '0;
    t.flags = '0;
    t.dst_id = '0;
    t.src_id = '0;
    t.length = MIN_PKT_BYTES;
    t.epoch = epoch;
    t.spare = '0;
    t.port = 0;
    t.seq = 0;
    t.bytes = new[FLIT_BYTES];
    foreach (t.bytes[i]) t.bytes[i] = 0;
    begin
      hdr_t h;
      h = '0;
      h.kind = kind;
      h.vl = t.vl;
      h.length = len_t'(MIN_PKT_BYTES);
      h.epoch = epoch;
      for (int i = 0; i < HDR_BYTES; i++) t.bytes[i] = h[8*i+:8];
    end
    t.send_flits = 1;
    t.extra_flits = 0;
    return t;
  endfunction

  function string describe();
    return $sformatf("pkt p%0d#%0d %s vl%0d sl%0d dst%0d len%0d ep%0d", port, seq, kind.name(), vl,
                     sl, dst_id, length, epoch);
  endfunction
endclass

// Packet as it arrived at a link model from the switch
class gd_rx_packet;
  int unsigned port;
  flit_data_t  flits[$];
  bit          closed;
  longint      t_sop;
  longint      t_eop;

  function hdr_t header();
    return hdr_t'(flits[0][HDR_W-1:0]);
  endfunction

  function int unsigned tag_seq();
    hdr_t h;
    h = header();
    return h.rsvd3[55:24];
  endfunction

  function int unsigned tag_port();
    hdr_t h;
    h = header();
    return h.rsvd3[23:16];
  endfunction
endclass
