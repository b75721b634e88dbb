// Network testbench: switches wired into a mesh or torus, reconfigured under uniform traffic

`ifndef GD_NET_SWITCHES
`define GD_NET_SWITCHES 16
`endif

module tb_net;
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  import gd_pkg::*;
  import gd_tb_pkg::*;
  import gd_net_pkg::*;

  localparam int unsigned NUM_SW = `GD_NET_SWITCHES;
  localparam int unsigned AXI_ADDR_W = 16;
  localparam int unsigned MTU = 256;
  localparam logic [15:0] REG_STUCK_IN = 16'h0800;
  localparam logic [15:0] REG_STUCK_OUT = 16'h0880;

  logic clk;
  logic rst_n;

  flit_t   [NUM_PORTS-1:0] rx_flit  [NUM_SW];
  credit_t [NUM_PORTS-1:0] rx_credit[NUM_SW];
  flit_t   [NUM_PORTS-1:0] tx_flit  [NUM_SW];
  logic    [NUM_PORTS-1:0] tx_ready [NUM_SW];
  credit_t [NUM_PORTS-1:0] tx_credit[NUM_SW];
  logic    [NUM_PORTS-1:0] link_up  [NUM_SW];
  logic    [NUM_PORTS-1:0] port_en  [NUM_SW];
  logic                    irq      [NUM_SW];

  gd_net        net;
  gd_model      models[NUM_SW];
  gd_scoreboard boards[NUM_SW];
  gd_firmware   firmware[NUM_SW];
  gd_link       hosts[NUM_SW];
  gd_link       stubs[NUM_SW][NEIGHBOUR_PORTS];
  bit           stub_ports;
  bit           ready;

  longint       cycle;
  longint       max_cycles;
  string        scenario;
  string        cases;
  int unsigned  load_percent;
  int unsigned  cable;
  int unsigned  reconf_limit;

  // Traffic sources, one per host
  int           budget[NUM_SW];
  int unsigned  next_length[NUM_SW];
  int unsigned  next_seq[NUM_SW];
  bit           traffic_on;
  int unsigned  queue_cap;

  // Switches
  for (genvar g = 0; g < NUM_SW; g++) begin : g_switch
    logic                  awvalid;
    logic                  awready;
    logic [AXI_ADDR_W-1:0] awaddr;
    logic                  wvalid;
    logic                  wready;
    logic [          31:0] wdata;
    logic                  bvalid;
    logic                  bready;
    logic [           1:0] bresp;
    logic                  arvalid;
    logic                  arready;
    logic [AXI_ADDR_W-1:0] araddr;
    logic                  rvalid;
    logic                  rready;
    logic [          31:0] rdata;
    logic [           1:0] rresp;

    gd_switch #(
        .AXI_ADDR_W(AXI_ADDR_W)
    ) u_switch (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .rx_flit_i      (rx_flit[g]),
        .rx_credit_o    (rx_credit[g]),
        .tx_flit_o      (tx_flit[g]),
        .tx_ready_i     (tx_ready[g]),
        .tx_credit_i    (tx_credit[g]),
        .link_up_i      (link_up[g]),
        .port_en_o      (port_en[g]),
        .s_axi_awvalid_i(awvalid),
        .s_axi_awready_o(awready),
        .s_axi_awaddr_i (awaddr),
        .s_axi_awprot_i (3'b000),
        .s_axi_wvalid_i (wvalid),
        .s_axi_wready_o (wready),
        .s_axi_wdata_i  (wdata),
        .s_axi_wstrb_i  (4'hf),
        .s_axi_bvalid_o (bvalid),
        .s_axi_bready_i (bready),
        .s_axi_bresp_o  (bresp),
        .s_axi_arvalid_i(arvalid),
        .s_axi_arready_o(arready),
        .s_axi_araddr_i (araddr),
        .s_axi_arprot_i (3'b000),
        .s_axi_rvalid_o (rvalid),
        .s_axi_rready_i (rready),
        .s_axi_rdata_o  (rdata),
        .s_axi_rresp_o  (rresp),
        .irq_o          (irq[g])
    );

    // AXI4-Lite master of this switch's firmware model
    task automatic axi_write(gd_axi_req r);
      int unsigned n;
      bit aw_done;
      bit w_done;
      @(posedge clk);
      awvalid <= 1'b1;
      awaddr <= r.addr;
      wvalid <= 1'b1;
      wdata <= r.data;
      bready <= 1'b1;
      aw_done = 0;
      w_done = 0;
      n = 0;
      do begin
        @(posedge clk);
        if (!aw_done && awready) begin
          aw_done = 1;
          awvalid <= 1'b0;
        end
        if (!w_done && wready) begin
          w_done = 1;
          wvalid <= 1'b0;
        end
        n++;
      end while (!(aw_done && w_done) && n < 10000);
      gd_log::check(aw_done && w_done, $sformatf("switch %0d write %h not accepted", g, r.addr));
      do begin
        @(posedge clk);
        n++;
      end while (!bvalid && n < 20000);
      gd_log::check(bvalid, $sformatf("switch %0d write %h got no response", g, r.addr));
      r.resp = bresp;
      bready <= 1'b0;
    endtask

    task automatic axi_read(gd_axi_req r);
      int unsigned n;
      @(posedge clk);
      arvalid <= 1'b1;
      araddr <= r.addr;
      rready <= 1'b1;
      n = 0;
      do begin
        @(posedge clk);
        n++;
      end while (!arready && n < 10000);
      gd_log::check(arready, $sformatf("switch %0d read %h not accepted", g, r.addr));
      arvalid <= 1'b0;
      do begin
        @(posedge clk);
        n++;
      end while (!rvalid && n < 20000);
      gd_log::check(rvalid, $sformatf("switch %0d read %h got no response", g, r.addr));
      r.data = rdata;
      r.resp = rresp;
      rready <= 1'b0;
    endtask

    initial begin
      awvalid = 1'b0;
      awaddr = '0;
      wvalid = 1'b0;
      wdata = '0;
      bready = 1'b0;
      arvalid = 1'b0;
      araddr = '0;
      rready = 1'b0;
      wait (ready);
      forever begin
        gd_axi_req r;
        firmware[g].requests.get(r);
        if (r.write) axi_write(r);
        else axi_read(r);
        firmware[g].responses.put(r);
      end
    end
  end

  // Clock of 360 MHz
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  initial begin
    cycle = 0;
    ready = 0;
    traffic_on = 0;
    for (int s = 0; s < NUM_SW; s++) begin
      rx_flit[s] = '0;
      tx_credit[s] = '0;
      tx_ready[s] = '0;
      link_up[s] = '0;
    end
  end

  // Links, hosts and traffic, once per edge
  always @(posedge clk) begin
    cycle = cycle + 1;
    gd_log::cycle = cycle;
    if (ready) begin
      net.now = cycle;
      if (traffic_on) make_traffic();
      for (int s = 0; s < NUM_SW; s++) begin
        flit_t   rx_next  [NUM_PORTS];
        credit_t cr_next  [NUM_PORTS];
        logic    [NUM_PORTS-1:0] ready_next;
        logic    [NUM_PORTS-1:0] up_next;
        for (int p = 0; p < NUM_PORTS; p++) begin
          rx_next[p] = '0;
          cr_next[p] = '0;
        end
        ready_next = '0;
        up_next = '0;

        hosts[s].tick(cycle, tx_flit[s][HOST], rx_credit[s][HOST], port_en[s][HOST]);
        rx_next[HOST] = hosts[s].drive_flit;
        cr_next[HOST] = hosts[s].drive_credit;
        ready_next[HOST] = hosts[s].drive_ready;
        up_next[HOST] = hosts[s].drive_link_up;

        // A wire carries flits from s and credits back to s from its far end
        for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
          gd_net_wire w;
          w = net.wires[s*NEIGHBOUR_PORTS+p];
          if (w == null && stubs[s][p] != null) begin
            stubs[s][p].tick(cycle, tx_flit[s][p], rx_credit[s][p], port_en[s][p]);
            rx_next[p] = stubs[s][p].drive_flit;
            cr_next[p] = stubs[s][p].drive_credit;
            ready_next[p] = stubs[s][p].drive_ready;
            up_next[p] = stubs[s][p].drive_link_up;
          end
          if (w == null) continue;
          net.tick_wire(w, port_en[s][p] && port_en[w.to_switch][w.to_port], tx_flit[s][p],
                        rx_credit[w.to_switch][w.to_port]);
          cr_next[p] = w.drive_credit;
          ready_next[p] = w.drive_ready;
          up_next[p] = w.up;
        end
        for (int p = 0; p < NUM_PORTS; p++) tx_credit[s][p] <= cr_next[p];
        tx_ready[s] <= ready_next;
        link_up[s] <= up_next;
        for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
          gd_net_wire w;
          w = net.wires[s*NEIGHBOUR_PORTS+p];
          if (w != null) rx_flit[w.to_switch][w.to_port] <= w.drive_flit;
        end
        rx_flit[s][HOST] <= rx_next[HOST];
        for (int p = 0; p < NEIGHBOUR_PORTS; p++)
          if (stubs[s][p] != null) rx_flit[s][p] <= rx_next[p];
        firmware[s].irq = irq[s];
        ->firmware[s].tick;
      end
    end
    if (cycle > max_cycles)
      $fatal(1, "TEST %s: cycle watchdog, no end after %0d cycles", scenario, cycle);
  end

  // Uniform random unicast between hosts, as a byte budget per cycle
  function automatic void make_traffic();
    for (int s = 0; s < NUM_SW; s++) begin
      budget[s] += int'(link_rate_fixed(load_percent));
      if (budget[s] > int'(4 * MAX_PKT_BYTES * 1152)) budget[s] = 4 * MAX_PKT_BYTES * 1152;
      while (budget[s] >= int'(next_length[s] * 1152) && hosts[s].queued() < queue_cap &&
             hosts[s].link_up) begin
        inject(s, $urandom_range(NUM_SW - 2, 0), next_length[s]);
        budget[s] -= int'(next_length[s] * 1152);
        next_length[s] = $urandom_range(MTU + MIN_PKT_BYTES, MIN_PKT_BYTES);
      end
    end
  endfunction

  // The packet is tagged with its source and sequence, and takes the host's epoch as its
  // function. The destination's scoreboard expects it. The source's NIC also registers it with
  // its own scoreboard when sent, where nothing reads it back.
  function automatic void inject(int unsigned s, int unsigned pick, int unsigned length);
    gd_packet     p;
    gd_net_record r;
    int unsigned  dst;
    dst = (pick >= s) ? pick + 1 : pick;
    p = new();
    p.kind = KIND_UC;
    p.sl = sl_t'($urandom_range(NUM_SLS - 1, 0));
    p.vl = vl_t'(models[s].nic_vl(p.sl));
    p.flags = 7'($urandom);
    p.dst_id = node_t'(dst);
    p.src_id = node_t'(s);
    p.spare = 4'($urandom);
    p.length = length;
    p.epoch = epoch_t'(hosts[s].epoch);
    p.fn = hosts[s].epoch;
    p.port = s;
    p.seq = next_seq[s];
    next_seq[s]++;
    p.build();
    r = new(p, s, dst, cycle);
    net.records[gd_scoreboard::key(s, p.seq)] = r;
    boards[dst].sent(p);
    hosts[s].push(p);
  endfunction

  task automatic step(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Sweep, configuration, Rold swapped in, ports up
  task automatic bring_up(int unsigned s);
    gd_firmware fw;
    fw = firmware[s];
    fw.wait_init();
    fw.set_config(MTU, net.active_vls, RESERVE_DEFAULT, VL_CAP_DEFAULT);
    fw.write(REG_WDOG_LIMIT, reconf_limit / 2);
    fw.bring_up((stub_ports || $test$plusargs("ALL_PORTS_EN")) ? pmask_t'('1) :
                                                                  net.used_ports(s));
  endtask

  // Rnew into the shadow bank, and the masks of Rold
  task automatic prepare(int unsigned s);
    firmware[s].load_function(1);
    for (int c = 0; c < NUM_CH; c++)
      for (int w = 0; w < (NUM_CH + 31) / 32; w++)
        firmware[s].write(dep_mask_addr(c, w), 32'(net.masks[s][c] >> (32 * w)));
  endtask

  function automatic bit all_links_up();
    for (int s = 0; s < NUM_SW; s++) begin
      if (!hosts[s].link_up || !hosts[s].have_pool) return 0;
      for (int p = 0; p < NEIGHBOUR_PORTS; p++)
        if (stubs[s][p] != null && !(stubs[s][p].link_up && stubs[s][p].have_pool)) return 0;
      for (int p = 0; p < NEIGHBOUR_PORTS; p++)
        if (net.wires[s*NEIGHBOUR_PORTS+p] != null)
          if (!net.wires[s*NEIGHBOUR_PORTS+p].have_pool) return 0;
    end
    return 1;
  endfunction

  function automatic int unsigned undelivered();
    int unsigned n;
    n = 0;
    foreach (net.records[k]) begin
      gd_net_record r;
      r = net.records[k];
      if (!boards[r.dst].expected.exists(k) || boards[r.dst].expected[k].got_ports == '0) n++;
    end
    return n;
  endfunction

  function automatic bit network_quiet();
    for (int s = 0; s < NUM_SW; s++) begin
      if (!hosts[s].quiet()) return 0;
      for (int p = 0; p < NEIGHBOUR_PORTS; p++)
        if (stubs[s][p] != null && !stubs[s][p].quiet()) return 0;
      for (int p = 0; p < NEIGHBOUR_PORTS; p++)
        if (net.wires[s*NEIGHBOUR_PORTS+p] != null)
          if (!net.wires[s*NEIGHBOUR_PORTS+p].quiet() ||
              !net.wires[s*NEIGHBOUR_PORTS+p].credits_home())
            return 0;
    end
    return 1;
  endfunction

  task automatic show_stuck();
    for (int s = 0; s < NUM_SW; s++) begin
      logic [31:0] status;
      logic [31:0] stuck_in;
      logic [31:0] stuck_out;
      firmware[s].read(REG_STATUS, status);
      if (!status[STATUS_ACTIVE]) continue;
      firmware[s].read(REG_STUCK_IN, stuck_in);
      firmware[s].read(REG_STUCK_OUT, stuck_out);
      $display("  switch %0d ACTIVE: STUCK_IN %h STUCK_OUT %h", s, stuck_in, stuck_out);
    end
  endtask

  // Delivery, paths, tokens, credits and counters once the network has drained
  task automatic final_checks(longint t_start);
    int unsigned old_count;
    int unsigned new_count;
    int unsigned old_late;
    int unsigned lost;
    old_count = 0;
    new_count = 0;
    old_late = 0;
    lost = 0;

    foreach (net.records[k]) begin
      gd_net_record r;
      gd_expect e;
      bit delivered;
      r = net.records[k];
      delivered = boards[r.dst].expected.exists(k);
      if (delivered) begin
        e = boards[r.dst].expected[k];
        delivered = e.got_ports == pmask_t'(1 << HOST);
      end
      gd_log::checks++;
      if (!delivered || r.at != r.dst || r.hops != net.path_len[r.fn][r.src*NUM_SW+r.dst]) begin
        lost++;
        if (lost <= 10)
          $error("%s from %0d to %0d of function %0d: delivered %0d, reached switch %0d after %0d hops of %0d",
                 r.pkt.describe(), r.src, r.dst, r.fn, delivered, r.at, r.hops,
                 net.path_len[r.fn][r.src*NUM_SW+r.dst]);
        continue;
      end
      if (r.fn == 0) begin
        old_count++;
        if (e.t_tail_out > t_start) old_late++;
      end else begin
        new_count++;
      end
    end
    if (lost > 0) begin
      gd_log::failures++;
      $error("%0d packets lost, duplicated or off their path", lost);
    end
    $display("TEST %s: %0d old packets (%0d delivered after the start), %0d new packets",
             scenario, old_count, old_late, new_count);
    gd_log::check(old_late > 0 && new_count > 0,
                  "no old packet crossed the start or no new packet was sent");

    // Exactly one start token and one token per active channel, credits home
    for (int s = 0; s < NUM_SW; s++) begin
      for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
        gd_net_wire w;
        w = net.wires[s*NEIGHBOUR_PORTS+p];
        if (w == null) continue;
        gd_log::check(w.start_epoch == 1, $sformatf("%s start epoch %0d", w.name(),
                                                    w.start_epoch));
        for (int v = 0; v < NUM_VLS; v++) begin
          int unsigned want;
          want = (v < net.active_vls) ? 1 : 0;
          gd_log::check(w.token_count[v] == want, $sformatf("%s vl%0d carried %0d tokens",
                                                            w.name(), v, w.token_count[v]));
          gd_log::check(w.out[v] == 0, $sformatf("%s vl%0d holds %0d units after drain",
                                                 w.name(), v, w.out[v]));
          gd_log::check(w.token_credit[v], $sformatf("%s vl%0d token credit not home", w.name(),
                                                     v));
        end
      end
      gd_log::check(boards[s].start_epoch[HOST] == 1, $sformatf(
                    "host %0d start epoch %0d", s, boards[s].start_epoch[HOST]));
      for (int v = 0; v < net.active_vls; v++)
        gd_log::check(boards[s].chan_epoch[HOST][v] == 1, $sformatf(
                      "host %0d vl%0d channel at epoch %0d", s, v,
                      boards[s].chan_epoch[HOST][v]));
      gd_log::check(hosts[s].epoch == 1, $sformatf("host %0d at epoch %0d", s, hosts[s].epoch));
      hosts[s].check_balance();
      for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
        if (stubs[s][p] == null) continue;
        gd_log::check(boards[s].start_epoch[p] == 1 && stubs[s][p].epoch == 1, $sformatf(
                      "stub %0d.%0d start epoch %0d", s, p, boards[s].start_epoch[p]));
        for (int v = 0; v < net.active_vls; v++)
          gd_log::check(boards[s].chan_epoch[p][v] == 1, $sformatf(
                        "stub %0d.%0d vl%0d channel at epoch %0d", s, p, v,
                        boards[s].chan_epoch[p][v]));
        stubs[s][p].check_balance();
      end
    end

    // Nothing dropped or misclassified, one completion per switch
    for (int s = 0; s < NUM_SW; s++) begin
      fork
        automatic int unsigned k = s;
        begin
          logic [31:0] count;
          firmware[k].read(REG_CNT_RECONF_DONE, count);
          gd_log::check(count == 1, $sformatf("switch %0d CNT_RECONF_DONE %0d", k, count));
          for (int p = 0; p < NUM_PORTS; p++)
            for (int c = 0; c < NUM_CAUSES; c++) begin
              firmware[k].read_cause(p, cause_e'(c), count);
              gd_log::check(count == 0, $sformatf("switch %0d port %0d cause %0d counted %0d", k,
                                                  p, c, count));
            end
        end
      join_none
    end
    wait fork;
  endtask

  initial begin
    longint t_start;
    longint t_done[NUM_SW];
    longint t_last;
    int unsigned start_switch;
    int unsigned warmup;
    int unsigned after;
    int unsigned n;

    if (!$value$plusargs("SCENARIO=%s", scenario)) $fatal(1, "no +SCENARIO given");
    if (!$value$plusargs("CASES=%s", cases)) cases = "dv/tests/cases";
    if (!$value$plusargs("LOAD=%d", load_percent)) load_percent = 30;
    if (!$value$plusargs("CABLE=%d", cable)) cable = 8;
    if (!$value$plusargs("WARMUP=%d", warmup)) warmup = 2000;
    if (!$value$plusargs("AFTER=%d", after)) after = 2000;
    if (!$value$plusargs("RECONF_LIMIT=%d", reconf_limit)) reconf_limit = 20000;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    queue_cap = 16;
    stub_ports = $test$plusargs("STUB_PORTS");

    net = new();
    net.load({cases, "/net_", scenario, ".hex"}, NUM_SW);
    if (!$value$plusargs("START=%d", start_switch)) start_switch = $urandom_range(NUM_SW - 1, 0);
    for (int s = 0; s < NUM_SW; s++) begin
      models[s] = new();
      models[s].active_vls = net.active_vls;
      models[s].mtu = MTU;
      models[s].fns.push_back(net.table_of(s, 0));
      models[s].fns.push_back(net.table_of(s, 1));
      boards[s] = new(models[s]);
      firmware[s] = new(models[s], boards[s]);
      hosts[s] = new(HOST, boards[s], models[s]);
      hosts[s].cable_cycles = cable;
      hosts[s].enable = 1;
      budget[s] = 0;
      next_seq[s] = 0;
      next_length[s] = $urandom_range(MTU + MIN_PKT_BYTES, MIN_PKT_BYTES);

      // Idle end nodes on the ports a mesh leaves open, so that every link of a switch is up
      for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
        stubs[s][p] = null;
        if (!stub_ports || net.neighbour[s][p] >= 0) continue;
        stubs[s][p] = new(p, boards[s], models[s]);
        stubs[s][p].cable_cycles = cable;
        stubs[s][p].enable = 1;
      end
    end
    foreach (net.wires[i]) if (net.wires[i] != null) net.wires[i].cable_cycles = cable;
    $display("TEST %s: %0d switches, load %0d%%, cable %0d cycles, start at switch %0d%s",
             scenario, NUM_SW, load_percent, cable, start_switch,
             stub_ports ? ", idle end nodes on open ports" : "");

    // Reset and bring-up of every switch at once
    rst_n = 1'b0;
    ready = 1;
    step(8);
    rst_n <= 1'b1;
    step(2);
    for (int s = 0; s < NUM_SW; s++)
      fork
        automatic int unsigned k = s;
        bring_up(k);
      join_none
    wait fork;
    n = 0;
    while (!all_links_up() && n < 5000) begin
      step(1);
      n++;
    end
    gd_log::check(all_links_up(), "links not all up after bring-up");
    $display("[%0d] links up", cycle);

    // Traffic under Rold, then Rnew and the masks loaded under traffic
    traffic_on = 1;
    step(warmup);
    for (int s = 0; s < NUM_SW; s++)
      fork
        automatic int unsigned k = s;
        prepare(k);
      join_none
    wait fork;
    step(warmup / 2);

    // Start at one switch, and the start tokens reach the rest
    t_start = cycle;
    $display("[%0d] RECONF_START at switch %0d", cycle, start_switch);
    firmware[start_switch].start_reconf();
    for (int s = 0; s < NUM_SW; s++)
      fork
        automatic int unsigned k = s;
        begin
          bit done;
          firmware[k].wait_done(reconf_limit, done);
          gd_log::check(done, $sformatf("switch %0d no RECONF_DONE within %0d cycles", k,
                                        reconf_limit));
          t_done[k] = done ? cycle : -1;
        end
      join_none
    wait fork;
    t_last = t_start;
    n = 0;
    for (int s = 0; s < NUM_SW; s++) begin
      if (t_done[s] > t_last) t_last = t_done[s];
      if (t_done[s] < 0) n++;
    end
    if (n > 0) begin
      show_stuck();
      $fatal(1, "TEST %s: FAILED, %0d switches did not complete the reconfiguration (%0d of %0d checks failed)",
             scenario, n, gd_log::failures, gd_log::checks);
    end
    $display("[%0d] RECONF_DONE on every switch, %0d cycles after the start", cycle,
             t_last - t_start);

    // More traffic under Rnew, then drain
    step(after);
    traffic_on = 0;
    n = 0;
    while (n < 100000 && !(network_quiet() && undelivered() == 0)) begin
      step(64);
      n += 64;
    end
    gd_log::check(network_quiet() && undelivered() == 0, $sformatf(
                  "network did not drain, %0d packets undelivered", undelivered()));
    $display("[%0d] drained, %0d packets injected", cycle, net.records.num());
    final_checks(t_start);

    if (gd_log::failures > 0)
      $fatal(1, "TEST %s: FAILED (%0d of %0d checks)", scenario, gd_log::failures,
             gd_log::checks);
    $display("TEST %s: PASSED (%0d checks)", scenario, gd_log::checks);
    $finish;
  end
endmodule
