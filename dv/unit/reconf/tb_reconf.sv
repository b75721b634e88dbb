// Unit testbench of reconf: directed cases and random reconfigurations, every cycle checked
// against the model in tb_reconf_pkg

module tb_reconf;

  import gd_pkg::*;
  import tb_reconf_pkg::*;

  localparam longint MAX_CYCLES = 400000;
  localparam int IDLE_LIMIT = 2000;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  cfg_t                              cfg;
  chmask_t   [   NUM_CH-1:0]         dep_mask;
  start_t    [NUM_PORTS-1:0]         start;
  start_t                            csr_start;
  logic                              csr_swap;
  start_t                            epoch_set;
  vmask_t    [NUM_PORTS-1:0]         processed;
  pmask_t                            link_up;
  vmask_t    [NUM_PORTS-1:0]         tok_sent;
  pmask_t                            start_sent;
  rc_state_t                         state;
  logic                              swap;
  vmask_t    [NUM_PORTS-1:0]         tok_req;
  pmask_t                            start_req;
  chmask_t                           gate;
  pmask_t                            port_hold;
  rc_evt_t                           evt;
  chmask_t                           stuck_in;
  chmask_t                           stuck_out;

  reconf_model                       model;
  reconf_env                         env;
  reconf_settings                    settings;
  stim_t                             stim;
  int unsigned                       checks;
  int unsigned                       errors;
  int unsigned                       model_checks;
  int unsigned                       model_errors;
  longint                            total_cycles;

  // One-shot requests of the test thread for the next cycle
  start_t    [NUM_PORTS-1:0]         pend_start;
  start_t                            pend_csr_start;
  logic                              pend_csr_swap;
  start_t                            pend_epoch_set;
  pmask_t                            tx_block;
  pmask_t                            tok_block;
  logic                              pend_mask_clear;

  gd_reconf u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .dep_mask_i  (dep_mask),
      .start_i     (start),
      .csr_start_i (csr_start),
      .csr_swap_i  (csr_swap),
      .epoch_set_i (epoch_set),
      .processed_i (processed),
      .link_up_i   (link_up),
      .tok_sent_i  (tok_sent),
      .start_sent_i(start_sent),
      .state_o     (state),
      .swap_o      (swap),
      .tok_req_o   (tok_req),
      .start_req_o (start_req),
      .gate_o      (gate),
      .port_hold_o (port_hold),
      .evt_o       (evt),
      .stuck_in_o  (stuck_in),
      .stuck_out_o (stuck_out)
  );

  always #5 clk = ~clk;

  // Inputs of each cycle, driven after the edge from the registered outputs and the test thread
  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      if (pend_mask_clear) begin
        fill_masks(1'b0);
        pend_mask_clear = 1'b0;
      end
      env.drive(model.cycle, state, chmask_t'(tok_req), start_req, stim);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tx_block[p]) begin
          stim.start_sent[p] = 1'b0;
        end
        if (tx_block[p] || tok_block[p]) begin
          stim.tok_sent[p*NUM_VLS+:NUM_VLS] = '0;
        end
      end
      stim.start = pend_start;
      stim.csr_start = pend_csr_start;
      stim.csr_swap = pend_csr_swap;
      stim.epoch_set = pend_epoch_set;
      stim.dep_mask = dep_mask;
      pend_start = '0;
      pend_csr_start = '0;
      pend_csr_swap = 1'b0;
      pend_epoch_set = '0;
      apply();
      total_cycles++;
    end
  end

  // Outputs checked against the model in the middle of the cycle
  always @(negedge clk) begin
    if (rst_n) begin
      answer_t answer;
      answer.state = state;
      answer.swap = swap;
      answer.tok_req = chmask_t'(tok_req);
      answer.start_req = start_req;
      answer.gate = gate;
      answer.port_hold = port_hold;
      answer.evt = evt;
      answer.stuck_in = stuck_in;
      answer.stuck_out = stuck_out;
      model.check_answer(stim, answer);
      model.take(stim, answer);
    end
  end

  always @(posedge clk) begin
    if (total_cycles > MAX_CYCLES) begin
      $error("cycle watchdog: no end after %0d cycles", MAX_CYCLES);
      $finish;
    end
  end

  function automatic void apply();
    cfg.active_vls = VLCNT_W'(stim.active_vls);
    cfg.wdog_limit = 32'(stim.wdog_limit);
    start = stim.start;
    csr_start = stim.csr_start;
    csr_swap = stim.csr_swap;
    epoch_set = stim.epoch_set;
    processed = stim.processed;
    link_up = stim.link_up;
    tok_sent = stim.tok_sent;
    start_sent = stim.start_sent;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_reconf: %s", what);
    end
  endfunction

  // Test steps run just after the model has taken the cycle
  task automatic cycles(int n);
    repeat (n) @(negedge clk);
    #1;
  endtask

  // Every mask empty or full; set row by row because the whole array is 16 Kbit at full size
  function automatic void fill_masks(bit value);
    for (int c = 0; c < NUM_CH; c++) begin
      dep_mask[c] = value ? '1 : '0;
    end
  endfunction

  // Masks with each input channel set at the given percentage
  function automatic void random_masks(int density);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < NUM_CH; i++) begin
        dep_mask[c][i] = $urandom_range(99) < density;
      end
    end
  endfunction

  function automatic void default_plan();
    env.active_vls = NUM_VLS;
    env.send_percent = 100;
    env.wdog_limit = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      env.proc_delay[c] = 1 + int'($urandom_range(8));
      env.stalled[c] = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.down_at[p] = -1;
      env.up_at[p] = -1;
      env.drain[p] = 2;
      env.down_idle[p] = 1'b0;
    end
    tx_block = '0;
    tok_block = '0;
  endfunction

  function automatic epoch_t next_epoch();
    return model.cur + epoch_t'(1);
  endfunction

  task automatic wait_idle(string name);
    int waited = 0;
    while (model.active && waited < IDLE_LIMIT) begin
      cycles(1);
      waited++;
    end
    check(!model.active, $sformatf("%s: no completion after %0d cycles", name, IDLE_LIMIT));
    cycles(2);
  endtask

  task automatic start_by_register(string name);
    int count = model.starts;
    pend_csr_start = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
    cycles(1);
    check(model.starts == count + 1, $sformatf("%s: RECONF_START did not start", name));
  endtask

  // Reconfiguration from RECONF_START with the masks in place
  task automatic test_basic();
    default_plan();
    random_masks(20);
    start_by_register("basic");
    wait_idle("basic");
  endtask

  // Empty masks ask for every token as soon as the start tokens have gone, with no input
  // processed yet
  task automatic test_empty_mask();
    default_plan();
    fill_masks(1'b0);
    for (int c = 0; c < NUM_CH; c++) begin
      env.stalled[c] = 1'b1;
    end
    tx_block[0] = 1'b1;
    start_by_register("empty mask");
    cycles(10);
    check(start_req[0] && tok_req[0] == '0, "empty mask: token asked before the start token");
    tx_block[0] = 1'b0;
    cycles(10);
    for (int c = 0; c < NUM_CH; c++) begin
      check(model.sent_at[c] >= 0, $sformatf("empty mask: token %0d not sent", c));
    end
    check(model.active, "empty mask: completed with no input processed");
    for (int c = 0; c < NUM_CH; c++) begin
      env.stalled[c] = 1'b0;
    end
    wait_idle("empty mask");
  endtask

  // Masks rewritten in the first ACTIVE cycle, as a DEP_MASK write that takes effect at the edge
  // ending the last IDLE cycle: the new (empty) masks are the ones used
  task automatic test_mask_last_idle();
    default_plan();
    fill_masks(1'b1);
    for (int c = 0; c < NUM_CH; c++) begin
      env.stalled[c] = 1'b1;
    end
    pend_csr_start = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
    cycles(1);
    check(model.active, "mask in the last IDLE cycle: no start");
    pend_mask_clear = 1'b1;
    cycles(20);
    for (int c = 0; c < NUM_CH; c++) begin
      check(model.sent_at[c] >= 0, $sformatf("mask in the last IDLE cycle: token %0d not sent", c));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      env.stalled[c] = 1'b0;
    end
    wait_idle("mask in the last IDLE cycle");
  endtask

  // Start tokens on two ports in one cycle, then a neighbour's start token later
  task automatic test_two_ports();
    int starts = model.starts;
    int dups = model.dups;
    default_plan();
    random_masks(10);
    pend_start[1] = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
    pend_start[NUM_PORTS-1] = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
    cycles(1);
    check(model.starts == starts + 1 && model.dups == dups, "two ports: not one start");
    cycles(4);
    pend_start[0] = '{valid: 1'b1, token: 1'b0, epoch: model.target()};
    cycles(1);
    check(model.dups == dups + 1, "two ports: later start token not a duplicate");
    wait_idle("two ports");
  endtask

  // Starts of another epoch while ACTIVE
  task automatic test_overlap();
    int overlaps = model.overlaps;
    default_plan();
    random_masks(30);
    start_by_register("overlap");
    cycles(2);
    pend_start[2%NUM_PORTS] = '{valid: 1'b1, token: 1'b0, epoch: model.target() + epoch_t'(1)};
    cycles(2);
    pend_csr_start = '{valid: 1'b1, token: 1'b0, epoch: model.cur};
    cycles(1);
    check(model.overlaps == overlaps + 2, "overlap: starts not counted as overlapping");
    wait_idle("overlap");
  endtask

  // Stale and duplicate starts while IDLE
  task automatic test_stale();
    int stales = model.stales;
    int dups = model.dups;
    pend_csr_start = '{valid: 1'b1, token: 1'b0, epoch: model.cur + epoch_t'(5)};
    cycles(2);
    pend_start[1] = '{valid: 1'b1, token: 1'b0, epoch: model.cur};
    cycles(2);
    pend_start[0] = '{valid: 1'b1, token: 1'b0, epoch: model.cur - epoch_t'(1)};
    cycles(2);
    check(model.stales == stales + 2 && model.dups == dups + 1, "stale: outcomes not counted");
    check(!model.active, "stale: switch started");
  endtask

  // A start token and a RECONF_START write in one cycle, judged by the port
  task automatic test_meet();
    int stales = model.stales;
    int starts = model.starts;
    default_plan();
    random_masks(15);
    pend_start[1] = '{valid: 1'b1, token: 1'b0, epoch: model.cur + epoch_t'(7)};
    pend_csr_start = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
    cycles(2);
    check(model.stales == stales + 1 && model.starts == starts, "meet: not judged by the port");
    pend_start[NUM_PORTS-1] = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
    pend_csr_start = '{valid: 1'b1, token: 1'b0, epoch: model.cur + epoch_t'(9)};
    cycles(2);
    check(model.starts == starts + 1 && model.stales == stales + 1,
          "meet: port start with a stale register write not one start");
    wait_idle("meet");
  endtask

  // A reconfiguration token of the next epoch while IDLE starts the switch, and its channel is
  // processed early
  task automatic test_token_idle();
    int starts = model.starts;
    default_plan();
    random_masks(25);
    env.proc_delay[1*NUM_VLS] = 1;
    pend_start[1] = '{valid: 1'b1, token: 1'b1, epoch: next_epoch()};
    cycles(1);
    check(model.starts == starts + 1, "token while IDLE: no start");
    wait_idle("token while IDLE");
  endtask

  // A reconfiguration token of the next epoch starts an IDLE switch on its own when a start token
  // of a wrong epoch on a lower port comes in the same cycle, and that start token is not counted.
  // While ACTIVE the first port judges the cycle as before.
  task automatic test_token_beside_stale();
    int starts = model.starts;
    int stales = model.stales;
    int overlaps = model.overlaps;
    default_plan();
    random_masks(20);
    pend_start[0] = '{valid: 1'b1, token: 1'b0, epoch: model.cur + epoch_t'(3)};
    pend_start[NUM_PORTS-1] = '{valid: 1'b1, token: 1'b1, epoch: next_epoch()};
    cycles(2);
    check(model.active && model.starts == starts + 1, "token beside a stale start: no start");
    check(model.stales == stales, "token beside a stale start: stale start counted");
    pend_start[0] = '{valid: 1'b1, token: 1'b0, epoch: model.cur};
    pend_start[1] = '{valid: 1'b1, token: 1'b1, epoch: model.target()};
    cycles(2);
    check(model.overlaps == overlaps + 1, "token beside an overlap while ACTIVE: not one overlap");
    wait_idle("token beside a stale start");
  endtask

  // Dependent inputs down before the start, and one going down while ACTIVE with its header
  // still on the way (processed only after the drain)
  task automatic test_link_down();
    default_plan();
    fill_masks(1'b1);
    env.down_idle[1] = 1'b1;
    env.drain[1] = 3;
    cycles(6);
    start_by_register("link down before");
    wait_idle("link down before");
    env.down_idle[1] = 1'b0;
    cycles(3);

    default_plan();
    fill_masks(1'b1);
    for (int c = 0; c < NUM_CH; c++) begin
      env.proc_delay[c] = (port_of(c) == NUM_PORTS - 1) ? 30 : 2;
    end
    env.down_at[NUM_PORTS-1] = 3;
    env.drain[NUM_PORTS-1] = 8;
    start_by_register("link down during");
    cycles(8);
    check(model.lost[NUM_PORTS-1], "link down during: port not lost");
    check(tok_req == '0, "link down during: token asked before the drained input is processed");
    wait_idle("link down during");
  endtask

  // A port whose tokens are asked for goes down before tx takes them
  task automatic test_down_with_request();
    int port = 2 % NUM_PORTS;
    default_plan();
    fill_masks(1'b0);
    tok_block[port] = 1'b1;
    start_by_register("down with request");
    cycles(8);
    check(tok_req[port] != '0, "down with request: no request pending");
    env.down_at[port] = int'(model.cycle - model.start_cycle);
    cycles(2);
    check(tok_req[port] == '0, "down with request: request kept on a dead port");
    tok_block[port] = 1'b0;
    wait_idle("down with request");
  endtask

  // A held port whose link comes back while ACTIVE stays held and counts as sent
  task automatic test_link_up_active();
    int port = 3 % NUM_PORTS;
    default_plan();
    random_masks(20);
    env.down_idle[port] = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      env.proc_delay[c] = 20;
    end
    env.up_at[port] = 4;
    cycles(4);
    start_by_register("link up while ACTIVE");
    cycles(8);
    check(link_up[port] && port_hold[port], "link up while ACTIVE: port not held");
    check(gate[port*NUM_VLS+:NUM_VLS] == '1, "link up while ACTIVE: held port gated");
    wait_idle("link up while ACTIVE");
    env.down_idle[port] = 1'b0;
    cycles(3);
  endtask

  // BANK_SWAP while IDLE swaps at once, while ACTIVE it is ignored
  task automatic test_bank_swap();
    logic bank = state.cur_bank;
    int swaps = model.bank_swaps;
    pend_csr_swap = 1'b1;
    cycles(2);
    check(state.cur_bank == !bank && model.bank_swaps == swaps + 1, "bank swap while IDLE");
    default_plan();
    random_masks(20);
    for (int c = 0; c < NUM_CH; c++) begin
      env.proc_delay[c] = 12;
    end
    start_by_register("bank swap");
    cycles(2);
    pend_csr_swap = 1'b1;
    cycles(2);
    check(state.cur_bank == !bank && model.bank_swaps == swaps + 1, "bank swap while ACTIVE");
    wait_idle("bank swap");
    check(state.cur_bank == bank, "bank swap: completion did not swap");
  endtask

  // EPOCH writes while IDLE, alone and meeting a start
  task automatic test_epoch_set();
    epoch_t value = 8'h40;
    pend_epoch_set = '{valid: 1'b1, token: 1'b0, epoch: value};
    cycles(2);
    check(state.cur_epoch == value, "epoch set: not loaded");
    default_plan();
    random_masks(10);
    pend_epoch_set = '{valid: 1'b1, token: 1'b0, epoch: 8'h80};
    pend_start[0] = '{valid: 1'b1, token: 1'b0, epoch: value + epoch_t'(1)};
    cycles(2);
    check(model.active && state.target_epoch == value + epoch_t'(1),
          "epoch set: a start meeting the write did not win");
    wait_idle("epoch set");
    pend_epoch_set = '{valid: 1'b1, token: 1'b0, epoch: 8'hff};
    pend_start[1] = '{valid: 1'b1, token: 1'b0, epoch: 8'h10};
    cycles(2);
    check(!model.active && state.cur_epoch == 8'hff, "epoch set: not loaded beside a stale start");
    // Epoch 255 wraps to 0 as the target
    start_by_register("epoch wrap");
    wait_idle("epoch wrap");
    check(state.cur_epoch == 8'h00, "epoch set: no wrap to 0");
  endtask

  // Watchdog with one input stuck, then a reconfiguration that ends before the limit
  task automatic test_watchdog();
    int fired = model.watchdogs;
    default_plan();
    random_masks(20);
    env.wdog_limit = 25;
    env.stalled[0] = 1'b1;
    start_by_register("watchdog");
    cycles(40);
    check(model.watchdogs == fired + 1, "watchdog: no event");
    check(stuck_in[0], "watchdog: stuck input not shown");
    env.stalled[0] = 1'b0;
    wait_idle("watchdog");
    default_plan();
    random_masks(20);
    env.wdog_limit = 200;
    start_by_register("watchdog quiet");
    wait_idle("watchdog quiet");
    check(model.watchdogs == fired + 1, "watchdog: event on a short reconfiguration");
    env.wdog_limit = 0;
  endtask

  // A second reconfiguration started in the cycle after the first one swaps
  task automatic test_back_to_back();
    int done = model.completions;
    default_plan();
    fill_masks(1'b1);
    start_by_register("back to back");
    while (model.completions == done) begin
      cycles(1);
    end
    pend_csr_start = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
    cycles(1);
    check(model.active, "back to back: second start missing");
    wait_idle("back to back");
    check(model.completions == done + 2, "back to back: second completion missing");
  endtask

  // Reset while ACTIVE, then a start in the first cycle after it
  task automatic test_reset();
    default_plan();
    random_masks(20);
    for (int c = 0; c < NUM_CH; c++) begin
      env.proc_delay[c] = 30;
    end
    start_by_register("reset");
    cycles(5);
    model_checks += model.checks;
    model_errors += model.errors;
    rst_n = 1'b0;
    #1;
    check(!state.active && state.cur_epoch == '0 && state.cur_bank == 1'b0 && start_req == '0 &&
          tok_req == '0 && gate == '1 && port_hold == '0 && !swap, "reset: outputs not cleared");
    cycles(3);
    model = new();
    env = new();
    default_plan();
    pend_start[0] = '{valid: 1'b1, token: 1'b0, epoch: 8'h01};
    rst_n = 1'b1;
    cycles(1);
    check(model.starts == 1, "reset: start in the first cycle after reset missing");
    wait_idle("after reset");
  endtask

  // Random reconfigurations, with duplicates, overlaps, stale starts and bank swaps thrown in
  task automatic test_random(int count);
    for (int k = 0; k < count; k++) begin
      int waited = 0;
      int source;
      check(settings.randomize() == 1, "random: settings not randomized");
      default_plan();
      env.plan(settings);
      random_masks(int'(settings.mask_density));
      env.wdog_limit = ($urandom_range(3) == 0) ? int'($urandom_range(120, 20)) : 0;
      cycles(int'($urandom_range(4, 1)));
      if ($urandom_range(4) == 0) begin
        pend_start[$urandom_range(NUM_PORTS - 1)] = '{valid: 1'b1, token: 1'b0, epoch: model.cur + epoch_t'(3)};
        cycles(1);
      end
      source = int'(settings.start_source);
      case (source)
        0: pend_csr_start = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
        1: begin
          pend_start[$urandom_range(NUM_PORTS - 1)] = '{valid: 1'b1, token: 1'($urandom_range(1)),
                                                        epoch: next_epoch()};
        end
        default: begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if ($urandom_range(1) == 1) begin
              pend_start[p] = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
            end
          end
          pend_start[$urandom_range(NUM_PORTS - 1)] = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
          if (source == 3) begin
            pend_csr_start = '{valid: 1'b1, token: 1'b0, epoch: next_epoch()};
          end
        end
      endcase
      cycles(1);
      while (model.active && waited < IDLE_LIMIT) begin
        case ($urandom_range(40))
          0: pend_start[$urandom_range(NUM_PORTS - 1)] = '{valid: 1'b1, token: 1'b0, epoch: model.target()};
          1: pend_csr_start = '{valid: 1'b1, token: 1'b0, epoch: epoch_t'($urandom)};
          2: pend_csr_swap = 1'b1;
          default: ;
        endcase
        cycles(1);
        waited++;
      end
      check(!model.active, $sformatf("random %0d: no completion", k));
      cycles(int'($urandom_range(3)));
      if ($urandom_range(5) == 0) begin
        pend_csr_swap = 1'b1;
        cycles(1);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    model = new();
    env = new();
    settings = new();
    model.trace = $test$plusargs("trace");
    checks = 0;
    errors = 0;
    model_checks = 0;
    model_errors = 0;
    total_cycles = 0;
    cfg = '0;
    cfg.active_vls = VLCNT_W'(NUM_VLS);
    fill_masks(1'b0);
    start = '0;
    csr_start = '0;
    csr_swap = 1'b0;
    epoch_set = '0;
    processed = '0;
    link_up = '1;
    tok_sent = '0;
    start_sent = '0;
    pend_start = '0;
    pend_csr_start = '0;
    pend_csr_swap = 1'b0;
    pend_epoch_set = '0;
    pend_mask_clear = 1'b0;
    tx_block = '0;
    tok_block = '0;
    stim.start = '0;
    stim.csr_start = '0;
    stim.csr_swap = 1'b0;
    stim.epoch_set = '0;
    stim.processed = '0;
    stim.link_up = '1;
    stim.tok_sent = '0;
    stim.start_sent = '0;
    stim.dep_mask = dep_mask;
    stim.active_vls = NUM_VLS;
    stim.wdog_limit = 0;
    default_plan();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycles(3);

    test_basic();
    test_empty_mask();
    test_mask_last_idle();
    test_two_ports();
    test_overlap();
    test_stale();
    test_meet();
    test_token_idle();
    test_token_beside_stale();
    test_link_down();
    test_down_with_request();
    test_link_up_active();
    test_bank_swap();
    test_epoch_set();
    test_watchdog();
    test_back_to_back();
    test_reset();
    test_random(NUM_PORTS > 8 ? 60 : 150);

    model_checks += model.checks;
    model_errors += model.errors;
    $display("reconf: token request at most %0d cycles after it was allowed, %0d requests",
             model.max_req_latency, model.requests);
    if (errors == 0 && model_errors == 0) begin
      $display("reconf: %0d checks passed", checks + model_checks);
    end else begin
      $display("reconf: FAILED, %0d of %0d checks", errors + model_errors, checks + model_checks);
    end
    $finish;
  end

endmodule
