// Traffic sources and the environment that ties links, model and firmware together

typedef enum int unsigned {
  PATTERN_UNIFORM,
  PATTERN_PERMUTATION
} pattern_e;

class gd_traffic;
  int unsigned port;
  int unsigned rate;           // offered load in 1/1152 byte per cycle, 0 is off
  int unsigned min_length;
  int unsigned max_length;
  pattern_e    pattern;
  int unsigned target;         // output port under permutation
  int unsigned mc_percent;
  int unsigned queue_cap;
  int          credit;
  int unsigned next_length;
  int unsigned seq;
  int unsigned limit;          // packets to make, 0 is no limit
  int unsigned made;

  function new(int unsigned port_i);
    port = port_i;
    rate = 0;
    min_length = 64;
    max_length = 64;
    pattern = PATTERN_UNIFORM;
    target = 0;
    mc_percent = 0;
    queue_cap = 64;
    credit = 0;
    seq = 0;
    limit = 0;
    made = 0;
    next_length = 64;
  endfunction

  function void pick_length();
    next_length = $urandom_range(max_length, min_length);
  endfunction
endclass

class gd_env;
  gd_model      model;
  gd_scoreboard sb;
  gd_firmware   fw;
  gd_link       links  [NUM_PORTS];
  gd_traffic    sources[NUM_PORTS];
  longint       now;
  int unsigned  seq_base;

  // Destinations per output port under every function, for permutation traffic
  int unsigned  dst_by_port[int][NUM_PORTS][$];

  function new();
    model = new();
    sb = new(model);
    fw = new(model, sb);
    for (int p = 0; p < NUM_PORTS; p++) begin
      links[p] = new(p, sb, model);
      sources[p] = new(p);
    end
    now = 0;
    seq_base = 0;
  endfunction

  // Functions 0 to count-1, all over the same destinations
  function void make_functions(int unsigned count, int unsigned num_dst, int unsigned num_groups);
    model.fns.delete();
    dst_by_port.delete();
    for (int i = 0; i < count; i++) add_function(num_dst, num_groups);
  endfunction

  function void add_function(int unsigned num_dst, int unsigned num_groups, pmask_t avoid = '0);
    gd_route_fn f;
    int i;
    i = model.fns.size();
    f = new();
    f.generate_random(num_dst, num_groups, model.active_vls, i, avoid);
    model.fns.push_back(f);
    for (int d = 0; d < num_dst; d++) dst_by_port[i][f.uc_port[d]].push_back(d);
  endfunction

  function gd_packet make_packet(int unsigned p, int unsigned length);
    gd_packet k;
    gd_traffic s;
    int fn;
    s = sources[p];
    fn = links[p].epoch;
    k = new();
    k.kind = ($urandom_range(99, 0) < s.mc_percent) ? KIND_MC : KIND_UC;
    k.sl = sl_t'($urandom_range(model.sls_used - 1, 0));
    k.vl = vl_t'(model.nic_vl(k.sl));
    k.flags = 7'($urandom);
    k.src_id = node_t'($urandom);
    k.spare = 4'($urandom);
    k.length = length;
    k.epoch = epoch_t'(fn);
    k.fn = fn;
    k.port = p;
    k.seq = seq_base + s.seq;
    s.seq++;
    if (k.kind == KIND_MC) begin
      k.dst_id = node_t'($urandom_range(model.fns[fn].num_groups - 1, 0));
    end else if (s.pattern == PATTERN_PERMUTATION && dst_by_port[fn][s.target].size() > 0) begin
      int unsigned n;
      n = dst_by_port[fn][s.target].size();
      k.dst_id = node_t'(dst_by_port[fn][s.target][$urandom_range(n - 1, 0)]);
    end else begin
      k.dst_id = node_t'($urandom_range(model.fns[fn].num_dst - 1, 0));
    end
    k.build();
    return k;
  endfunction

  // Offered load: a byte budget per cycle, spent on whole packets
  function void generate_traffic();
    for (int p = 0; p < NUM_PORTS; p++) begin
      gd_traffic s;
      s = sources[p];
      if (s.rate == 0 || !links[p].enable) continue;
      if (s.limit != 0 && s.made >= s.limit) continue;
      s.credit += int'(s.rate);
      if (s.credit > int'(8 * MAX_PKT_BYTES * 1152)) s.credit = 8 * MAX_PKT_BYTES * 1152;
      while (s.credit >= int'(s.next_length * 1152) && links[p].queued() < s.queue_cap &&
             (s.limit == 0 || s.made < s.limit)) begin
        links[p].push(make_packet(p, s.next_length));
        s.credit -= int'(s.next_length * 1152);
        s.made++;
        s.pick_length();
      end
    end
  endfunction

  function void traffic_off();
    for (int p = 0; p < NUM_PORTS; p++) sources[p].rate = 0;
  endfunction

  function bit quiet();
    for (int p = 0; p < NUM_PORTS; p++) if (!links[p].quiet()) return 0;
    return 1;
  endfunction

  function pmask_t links_up();
    pmask_t m;
    for (int p = 0; p < NUM_PORTS; p++) m[p] = links[p].link_up;
    return m;
  endfunction
endclass
