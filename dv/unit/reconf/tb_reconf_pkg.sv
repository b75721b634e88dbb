// Reference model of the reconfiguration unit and the stimulus environment of its testbench

package tb_reconf_pkg;

  import gd_pkg::*;

  // Largest number of cycles the unit may take from the cycle in which the specification allows a
  // token request (every masked input processed and the start token gone) to the request, and
  // from the cycle in which every channel is done to the swap.
  localparam longint REQ_LATENCY_MAX = 3;
  localparam longint DONE_LATENCY_MAX = 2;

  typedef struct {
    start_t [NUM_PORTS-1:0] start;
    start_t                 csr_start;
    logic                   csr_swap;
    start_t                 epoch_set;
    chmask_t                processed;
    pmask_t                 link_up;
    chmask_t                tok_sent;
    pmask_t                 start_sent;
    chmask_t [NUM_CH-1:0]   dep_mask;
    int                     active_vls;
    int                     wdog_limit;
  } stim_t;

  typedef struct {
    rc_state_t state;
    logic      swap;
    chmask_t   tok_req;
    pmask_t    start_req;
    chmask_t   gate;
    pmask_t    port_hold;
    rc_evt_t   evt;
    chmask_t   stuck_in;
    chmask_t   stuck_out;
  } answer_t;

  typedef enum int {
    OUT_NONE,
    OUT_START,
    OUT_DUP,
    OUT_STALE,
    OUT_OVERLAP
  } outcome_e;

  function automatic int port_of(int ch);
    return ch / NUM_VLS;
  endfunction

  function automatic int vl_of(int ch);
    return ch % NUM_VLS;
  endfunction

  // Model of the unit, written from the Reconfiguration section of the specification. It checks
  // the outputs of one cycle against its state and that cycle's inputs, then takes the inputs.
  class reconf_model;
    int unsigned checks;
    int unsigned errors;
    longint cycle;
    bit trace;

    // Switch state
    bit active;
    bit bank;
    epoch_t cur;

    // Reconfiguration in progress
    longint start_cycle;
    bit mask_taken;
    chmask_t processed_at_start;
    chmask_t [NUM_CH-1:0] mask;
    longint ready_at[NUM_CH];
    longint sent_at[NUM_CH];
    longint rise_at[NUM_CH];
    longint start_sent_at[NUM_PORTS];
    bit start_req[NUM_PORTS];
    bit lost[NUM_PORTS];
    chmask_t inactive_last;
    chmask_t tok_req_last;
    longint done_at;
    bit watchdog_seen;
    chmask_t processed_hist[3];
    chmask_t open_hist[3];
    outcome_e last_outcome;

    // Statistics
    int unsigned starts;
    int unsigned completions;
    int unsigned dups;
    int unsigned stales;
    int unsigned overlaps;
    int unsigned watchdogs;
    int unsigned requests;
    int unsigned bank_swaps;
    int max_req_latency;

    function new();
      checks = 0;
      errors = 0;
      cycle = 0;
      trace = 0;
      active = 0;
      start_cycle = 0;
      mask_taken = 0;
      processed_at_start = '0;
      bank = 0;
      cur = '0;
      inactive_last = '0;
      tok_req_last = '0;
      last_outcome = OUT_NONE;
      starts = 0;
      completions = 0;
      dups = 0;
      stales = 0;
      overlaps = 0;
      watchdogs = 0;
      requests = 0;
      bank_swaps = 0;
      max_req_latency = 0;
      done_at = -1;
      watchdog_seen = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        mask[c] = '0;
        ready_at[c] = -1;
        sent_at[c] = -1;
        rise_at[c] = -1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        start_sent_at[p] = -1;
        start_req[p] = 0;
        lost[p] = 0;
      end
      for (int k = 0; k < 3; k++) begin
        processed_hist[k] = '0;
        open_hist[k] = '0;
      end
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        $error("reconf model, cycle %0d: %s", cycle, what);
      end
    endfunction

    function epoch_t target();
      return cur + epoch_t'(1);
    endfunction

    function bit sent_before(int c, longint n);
      return sent_at[c] >= 0 && sent_at[c] < n;
    endfunction

    // Earliest cycle after which the specification allows the token request of channel c
    function longint allowed_from(int c);
      longint port_ready;
      if (ready_at[c] < 0 || start_sent_at[port_of(c)] < 0) begin
        return -1;
      end
      port_ready = start_sent_at[port_of(c)];
      return (ready_at[c] > port_ready) ? ready_at[c] : port_ready;
    endfunction

    function chmask_t inactive_now(stim_t s);
      chmask_t result;
      for (int c = 0; c < NUM_CH; c++) begin
        int p = port_of(c);
        result[c] = !s.link_up[p] || (active && lost[p]) || (vl_of(c) >= s.active_vls);
      end
      return result;
    endfunction

    // Outputs of this cycle
    function void check_answer(stim_t s, answer_t a);
      longint n = cycle;
      bit csr_swap_ok;
      bit done_may;
      bit done_must;

      // State
      check(a.state.active == active, $sformatf("active %0b, expected %0b", a.state.active, active));
      check(a.state.cur_bank == bank, $sformatf("bank %0b, expected %0b", a.state.cur_bank, bank));
      check(a.state.cur_epoch == cur, $sformatf("epoch %0d, expected %0d", a.state.cur_epoch, cur));
      check(a.state.target_epoch == target(), $sformatf("target %0d, expected %0d",
                                                         a.state.target_epoch, target()));

      // Ports
      for (int p = 0; p < NUM_PORTS; p++) begin
        check(a.start_req[p] == start_req[p], $sformatf("start_req[%0d] %0b, expected %0b", p,
                                                         a.start_req[p], start_req[p]));
        check(a.port_hold[p] == (active && lost[p]), $sformatf(
              "port_hold[%0d] %0b, expected %0b", p, a.port_hold[p], active && lost[p]));
      end

      // Output channels
      for (int c = 0; c < NUM_CH; c++) begin
        longint from = allowed_from(c);
        bit expect_gate = !active || sent_before(c, n) || inactive_last[c];
        check(a.gate[c] == expect_gate, $sformatf("gate[%0d] %0b, expected %0b", c, a.gate[c],
                                                  expect_gate));
        if (a.tok_req[c]) begin
          check(active, $sformatf("tok_req[%0d] while IDLE", c));
          check(from >= 0 && n > from, $sformatf(
                "tok_req[%0d] before its inputs were processed or its start token sent", c));
          check(!sent_before(c, n), $sformatf("tok_req[%0d] after its token was sent", c));
          check(!inactive_last[c], $sformatf("tok_req[%0d] on an inactive channel", c));
          if (!tok_req_last[c] && from >= 0) begin
            rise_at[c] = n;
            requests++;
            if (n - from > longint'(max_req_latency)) begin
              max_req_latency = int'(n - from);
            end
          end
        end else if (active && !sent_before(c, n) && !inactive_last[c]) begin
          check(!tok_req_last[c] || sent_at[c] == n - 1, $sformatf(
                "tok_req[%0d] dropped before its token was sent", c));
          check(from < 0 || n < from + REQ_LATENCY_MAX, $sformatf(
                "tok_req[%0d] missing %0d cycles after it was allowed", c, n - from));
        end
      end

      // Swap and completion
      csr_swap_ok = s.csr_swap && !active;
      done_may = active && done_at >= 0 && n > done_at && n <= done_at + DONE_LATENCY_MAX;
      done_must = active && done_at >= 0 && n == done_at + DONE_LATENCY_MAX;
      if (a.swap) begin
        check(csr_swap_ok || done_may, "swap without a completion or an IDLE bank swap");
      end else begin
        check(!csr_swap_ok, "bank swap while IDLE not taken");
        check(!done_must, $sformatf("completion missing %0d cycles after every channel was done",
                                    n - done_at));
      end
      check(a.evt.done == (a.swap && active), "done event does not match the completion");

      // Start events of the previous cycle
      check(a.evt.start_dup == (last_outcome == OUT_DUP), "start_dup event");
      check(a.evt.start_stale == (last_outcome == OUT_STALE), "start_stale event");
      check(a.evt.start_overlap == (last_outcome == OUT_OVERLAP), "start_overlap event");

      // Watchdog
      begin
        bit expect_wd = active && s.wdog_limit != 0 && n == start_cycle + longint'(s.wdog_limit) + 1;
        check(a.evt.watchdog == expect_wd, $sformatf("watchdog event %0b, expected %0b",
                                                     a.evt.watchdog, expect_wd));
        if (a.evt.watchdog) begin
          watchdog_seen = 1;
          watchdogs++;
        end
      end
      if (active && n > start_cycle) begin
        if (watchdog_seen) begin
          chmask_t open_now = ~s.processed;
          chmask_t out_open_now;
          for (int c = 0; c < NUM_CH; c++) begin
            out_open_now[c] = !(sent_at[c] >= 0 && sent_at[c] <= n) && !inactive_now(s)[c];
          end
          check((open_now & ~a.stuck_in) == '0, "stuck_in misses an open input channel");
          check((a.stuck_in & ~processed_hist_open(1)) == '0,
                "stuck_in shows a channel processed two cycles before");
          check((out_open_now & ~a.stuck_out) == '0, "stuck_out misses an open output channel");
          check((a.stuck_out & ~open_hist[1]) == '0,
                "stuck_out shows a channel sent two cycles before");
        end else begin
          check(a.stuck_in == '0 && a.stuck_out == '0, "stuck vectors set before the watchdog");
        end
      end
    endfunction

    // Input channels not processed k+1 cycles ago
    function chmask_t processed_hist_open(int k);
      return ~processed_hist[k];
    endfunction

    // Inputs of this cycle, and the swap the unit made in it
    function void take(stim_t s, answer_t a);
      longint n = cycle;
      chmask_t inactive;
      start_t first;
      bit token_start;
      outcome_e outcome;

      inactive = inactive_now(s);

      // Progress of the reconfiguration
      if (active) begin
        if (!mask_taken) begin
          mask = s.dep_mask;
          mask_taken = 1;
          for (int c = 0; c < NUM_CH; c++) begin
            if ((mask[c] & ~processed_at_start) == '0) begin
              ready_at[c] = start_cycle;
            end
          end
        end
        for (int c = 0; c < NUM_CH; c++) begin
          if (ready_at[c] < 0 && (mask[c] & ~s.processed) == '0) begin
            ready_at[c] = n;
          end
          if (s.tok_sent[c]) begin
            check(a.tok_req[c] && sent_at[c] < 0, $sformatf("token %0d sent without request", c));
            if (sent_at[c] < 0) begin
              sent_at[c] = n;
            end
          end
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (s.start_sent[p] && start_sent_at[p] < 0) begin
            start_sent_at[p] = n;
          end
          start_req[p] = start_req[p] && !s.start_sent[p] && s.link_up[p];
          if (!s.link_up[p]) begin
            lost[p] = 1;
          end
        end
        if (done_at < 0 && s.processed == '1) begin
          bit all_sent = 1;
          for (int c = 0; c < NUM_CH; c++) begin
            if (!(sent_at[c] >= 0 || inactive[c])) begin
              all_sent = 0;
            end
          end
          if (all_sent) begin
            done_at = n;
          end
        end
      end
      inactive_last = inactive;
      tok_req_last = a.tok_req;
      for (int k = 2; k > 0; k--) begin
        processed_hist[k] = processed_hist[k-1];
        open_hist[k] = open_hist[k-1];
      end
      processed_hist[0] = s.processed;
      for (int c = 0; c < NUM_CH; c++) begin
        open_hist[0][c] = !(sent_at[c] >= 0) && !inactive[c];
      end

      // Start table, first port in order and the register last, except that a reconfiguration
      // token of the next epoch starts an IDLE switch whatever else comes
      first = s.csr_start;
      for (int p = NUM_PORTS - 1; p >= 0; p--) begin
        if (s.start[p].valid) begin
          first = s.start[p];
        end
      end
      token_start = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s.start[p].valid && s.start[p].token && s.start[p].epoch == target()) begin
          token_start = 1;
        end
      end
      outcome = OUT_NONE;
      if (token_start && !active) begin
        outcome = OUT_START;
      end else if (first.valid) begin
        if (active) begin
          outcome = (first.epoch == target()) ? OUT_DUP : OUT_OVERLAP;
        end else if (first.epoch == target()) begin
          outcome = OUT_START;
        end else begin
          outcome = (first.epoch == cur) ? OUT_DUP : OUT_STALE;
        end
      end
      case (outcome)
        OUT_DUP: dups++;
        OUT_STALE: stales++;
        OUT_OVERLAP: overlaps++;
        default: ;
      endcase
      last_outcome = outcome;

      // Swap
      if (a.swap) begin
        bank = !bank;
        if (active) begin
          active = 0;
          cur = target();
          completions++;
          for (int p = 0; p < NUM_PORTS; p++) begin
            start_req[p] = 0;
            lost[p] = 0;
          end
          if (trace) begin
            $display("[%0d] model: completion, epoch %0d", n, cur);
          end
        end else begin
          bank_swaps++;
        end
      end

      // Start, or an epoch write while IDLE
      if (outcome == OUT_START) begin
        active = 1;
        starts++;
        start_cycle = n;
        mask_taken = 0;
        processed_at_start = s.processed;
        done_at = -1;
        watchdog_seen = 0;
        for (int c = 0; c < NUM_CH; c++) begin
          ready_at[c] = -1;
          sent_at[c] = -1;
          rise_at[c] = -1;
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          start_sent_at[p] = -1;
          start_req[p] = s.link_up[p];
          lost[p] = !s.link_up[p];
        end
        if (trace) begin
          $display("[%0d] model: start of epoch %0d", n, target());
        end
      end else if (s.epoch_set.valid && !active) begin
        cur = s.epoch_set.epoch;
      end
      cycle++;
    endfunction

  endclass

  // Settings of one random reconfiguration; randomized once per reconfiguration
  class reconf_settings;
    rand int unsigned active_vls;
    rand int unsigned mask_density;
    rand int unsigned send_percent;
    rand int unsigned proc_spread;
    rand int unsigned down_before_percent;
    rand int unsigned down_during_percent;
    rand int unsigned start_source;

    constraint c_ranges {
      active_vls inside {[1 : NUM_VLS]};
      mask_density inside {[0 : 100]};
      send_percent inside {[20 : 100]};
      proc_spread inside {[1 : 60]};
      down_before_percent inside {[0 : 30]};
      down_during_percent inside {[0 : 30]};
      start_source inside {[0 : 3]};
    }

    constraint c_shape {
      mask_density dist {
        0 :/ 1,
        [1 : 10] :/ 3,
        [11 : 100] :/ 2
      };
    }
  endclass

  // Stimulus: processed inputs, link state and the tx side. Input channels become processed at
  // planned times after the start, or once their link has been down for a drain time, and fall
  // again when the switch is IDLE, as voq does after a swap.
  class reconf_env;
    int active_vls;
    int wdog_limit;
    int send_percent;
    int proc_delay[NUM_CH];
    bit stalled[NUM_CH];
    int down_at[NUM_PORTS];
    int up_at[NUM_PORTS];
    int drain[NUM_PORTS];
    bit down_idle[NUM_PORTS];
    longint down_since[NUM_PORTS];
    bit seen_down[NUM_PORTS];
    longint start_seen;
    bit was_active;
    chmask_t processed_last;

    function new();
      active_vls = NUM_VLS;
      wdog_limit = 0;
      send_percent = 100;
      start_seen = -1;
      was_active = 0;
      processed_last = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        proc_delay[c] = 1;
        stalled[c] = 0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        down_at[p] = -1;
        up_at[p] = -1;
        drain[p] = 0;
        down_idle[p] = 0;
        down_since[p] = -1;
        seen_down[p] = 0;
      end
    endfunction

    function void plan(reconf_settings rs);
      active_vls = int'(rs.active_vls);
      send_percent = int'(rs.send_percent);
      for (int c = 0; c < NUM_CH; c++) begin
        proc_delay[c] = 1 + int'($urandom_range(rs.proc_spread));
        stalled[c] = 0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        down_idle[p] = $urandom_range(99) < rs.down_before_percent;
        down_at[p] = ($urandom_range(99) < rs.down_during_percent) ?
            int'($urandom_range(rs.proc_spread + 4)) : -1;
        up_at[p] = -1;
        drain[p] = int'($urandom_range(6));
      end
    endfunction

    // Link state, processed vector and tx answers of one cycle, from the registered outputs of
    // the unit already visible in that cycle
    function void drive(longint n, rc_state_t state, chmask_t tok_req, pmask_t start_req,
                        ref stim_t s);
      bit active = state.active;
      if (active && !was_active) begin
        start_seen = n - 1;
      end
      was_active = active;

      for (int p = 0; p < NUM_PORTS; p++) begin
        bit up;
        if (active) begin
          up = !down_idle[p] && !(down_at[p] >= 0 && n - start_seen >= longint'(down_at[p]));
          if (seen_down[p] && up_at[p] >= 0 && n - start_seen >= longint'(up_at[p])) begin
            up = 1;
          end
        end else begin
          up = !down_idle[p];
        end
        if (!up && !seen_down[p]) begin
          seen_down[p] = 1;
          down_since[p] = n;
        end
        if (!active && up) begin
          seen_down[p] = 0;
        end
        s.link_up[p] = up;
      end

      for (int c = 0; c < NUM_CH; c++) begin
        int p = port_of(c);
        bit value;
        if (vl_of(c) >= active_vls) begin
          value = 1;
        end else if (seen_down[p]) begin
          value = n - down_since[p] >= longint'(drain[p]);
        end else if (!active) begin
          value = 0;
        end else begin
          value = !stalled[c] && (n - start_seen >= longint'(proc_delay[c]));
        end
        // A channel that is processed stays so until IDLE, whatever its link does
        if (active && processed_last[c]) begin
          value = 1;
        end
        s.processed[c] = value;
      end
      processed_last = s.processed;

      // tx serves one token per port and cycle, the start token first
      s.start_sent = '0;
      s.tok_sent = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!s.link_up[p] || $urandom_range(99) >= send_percent) begin
          continue;
        end
        if (start_req[p]) begin
          s.start_sent[p] = 1;
        end else begin
          for (int v = 0; v < NUM_VLS; v++) begin
            if (tok_req[p*NUM_VLS+v]) begin
              s.tok_sent[p*NUM_VLS+v] = 1;
              break;
            end
          end
        end
      end
      s.active_vls = active_vls;
      s.wdog_limit = wdog_limit;
    endfunction
  endclass

endpackage
