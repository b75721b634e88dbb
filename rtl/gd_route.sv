// Routing lookup of one input port. Each header is looked up in three cycles in the unicast or
// multicast table of the bank its channel currently uses: the current bank until the channel's
// token marker has passed, the shadow bank after it, and the current bank again once the banks
// swap roles. Table accesses from csr take the RAM in cycles the lookups leave free, and after
// reset a sweep writes both banks invalid before the port can carry traffic.

`include "gd_assert.svh"

module gd_route
  import gd_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Broadcast structs, of which only a few fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                           cfg_i,
    input  rc_state_t                      rc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           swap_i,
    input  logic      [NUM_PORTS-1:0][1:0] occupancy_i,
    input  pmask_t                         up_i,
    input  sl2vl_t                         sl2vl_i,
    input  tbl_req_t                       tbl_i,
    output tbl_rsp_t                       tbl_o,
    // The destination ID's bits above the table index are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  hp_t                            hp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rt_t                            rt_o,
    output logic                           init_done_o
);

  localparam int unsigned SWEEP_ENTRIES = (UC_ENTRIES > MC_GROUPS) ? UC_ENTRIES : MC_GROUPS;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_ENTRIES);
  localparam int unsigned VL_IDX_W = $clog2(NUM_VLS);

  typedef logic [UC_IDX_W-1:0] uc_idx_t;
  typedef logic [MC_IDX_W-1:0] mc_idx_t;
  typedef logic [SWEEP_W-1:0] sweep_t;

  // Rank of a group slot: the occupancy figure of a usable member, then a member that is dead or
  // faulty for the packet, a port this build lacks, and a slot past GROUP_SIZE
  typedef logic [2:0] rank_t;

  localparam rank_t RANK_UNFIT = rank_t'(4);
  localparam rank_t RANK_NO_PORT = rank_t'(6);
  localparam rank_t RANK_UNUSED = rank_t'(7);

  function automatic logic port_real(tbl_port_t port);
    return 32'(port) < NUM_PORTS;
  endfunction

  // Register images of the table entries, stored as written
  function automatic uc_entry_t uc_from_image(logic [31:0] image);
    uc_entry_t entry;

    entry.valid         = image[0];
    entry.port          = image[7:4];
    entry.group_size_m1 = image[9:8];
    for (int k = 0; k < 4; k++) begin
      entry.group[k] = image[12+4*k+:TBL_PORT_W];
    end
    return entry;
  endfunction

  function automatic logic [31:0] uc_to_image(uc_entry_t entry);
    logic [31:0] image;

    image      = '0;
    image[0]   = entry.valid;
    image[7:4] = entry.port;
    image[9:8] = entry.group_size_m1;
    for (int k = 0; k < 4; k++) begin
      image[12+4*k+:TBL_PORT_W] = entry.group[k];
    end
    return image;
  endfunction

  // Init sweep
  sweep_t sweep_q;
  logic   init_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= '0;
      init_busy_q <= 1'b1;
    end else if (init_busy_q) begin
      sweep_q <= sweep_q + sweep_t'(1);
      if (sweep_q == sweep_t'(SWEEP_ENTRIES - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q;

  // Bank select per input channel
  vmask_t flipped_q;
  logic   bank_seen_q;
  vmask_t flip_now;
  logic   bank_moved;

  // The flips are dropped as soon as the current bank moves, whether swap_i comes in the same
  // cycle or not, so no lookup in between uses the old function.
  assign bank_moved = (rc_i.cur_bank != bank_seen_q);
  assign flip_now   = bank_moved ? '0 : flipped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flipped_q   <= '0;
      bank_seen_q <= 1'b0;
    end else begin
      bank_seen_q <= rc_i.cur_bank;
      if (swap_i || bank_moved) begin
        flipped_q <= '0;
      end
      if (hp_i.valid && hp_i.what == HP_TOKEN) begin
        flipped_q[hp_i.vl[VL_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  // Lookup request
  logic    lookup;
  logic    lookup_uc;
  logic    lookup_mc;
  logic    lookup_bank;
  uc_idx_t lookup_uc_idx;
  mc_idx_t lookup_mc_idx;

  assign lookup = hp_i.valid && hp_i.what == HP_PKT;
  assign lookup_uc = lookup && !hp_i.mc;
  assign lookup_mc = lookup && hp_i.mc;
  assign lookup_bank = rc_i.cur_bank ^ flip_now[hp_i.vl[VL_IDX_W-1:0]];
  assign lookup_uc_idx = hp_i.dst_id[UC_IDX_W-1:0];
  assign lookup_mc_idx = hp_i.dst_id[MC_IDX_W-1:0];

  // Table access slot
  logic     slot_valid_q;
  tbl_req_t slot_req_q;
  logic     slot_bank_q;
  /* verilator lint_off UNUSEDSIGNAL */
  tbl_req_t access;  // its shadow bit is resolved to a bank at arrival
  /* verilator lint_on UNUSEDSIGNAL */
  logic     access_bank;
  logic     access_uc;
  logic     access_mc;
  logic     access_blocked;
  logic     access_go;

  // Writes always land in the shadow bank, so a table being loaded is never the one in force
  always_comb begin
    if (slot_valid_q) begin
      access      = slot_req_q;
      access_bank = slot_bank_q;
    end else begin
      access      = tbl_i;
      access_bank = (tbl_i.write || tbl_i.shadow) ? !rc_i.cur_bank : rc_i.cur_bank;
    end
  end

  assign access_uc = access.valid && access.table_sel == TBL_UC;
  assign access_mc = access.valid && access.table_sel == TBL_MC;
  assign access_blocked = init_busy_q ||
      (access_uc && lookup_uc && lookup_bank == access_bank) ||
      (access_mc && lookup_mc && lookup_bank == access_bank);
  assign access_go = (access_uc || access_mc) && !access_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_req_q   <= '0;
      slot_bank_q  <= 1'b0;
    end else begin
      slot_valid_q <= (access_uc || access_mc) && access_blocked;
      if (!slot_valid_q && tbl_i.valid) begin
        slot_req_q  <= tbl_i;
        slot_bank_q <= access_bank;
      end
    end
  end

  // Table RAMs, two banks each
  logic      [1:0] uc_req;
  logic      [1:0] uc_we;
  uc_idx_t   [1:0] uc_addr;
  uc_entry_t       uc_wdata;
  uc_entry_t [1:0] uc_rdata;
  logic      [1:0] mc_req;
  logic      [1:0] mc_we;
  mc_idx_t   [1:0] mc_addr;
  pmask_t          mc_wdata;
  pmask_t    [1:0] mc_rdata;

  assign uc_wdata = init_busy_q ? '0 : uc_from_image(access.data);
  assign mc_wdata = init_busy_q ? '0 : access.data[NUM_PORTS-1:0];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    localparam logic BANK = (b == 1);

    always_comb begin
      uc_req[b]  = 1'b0;
      uc_we[b]   = 1'b0;
      uc_addr[b] = lookup_uc_idx;
      mc_req[b]  = 1'b0;
      mc_we[b]   = 1'b0;
      mc_addr[b] = lookup_mc_idx;

      if (init_busy_q) begin
        uc_req[b]  = ({1'b0, sweep_q} < (SWEEP_W + 1)'(UC_ENTRIES));
        uc_we[b]   = 1'b1;
        uc_addr[b] = uc_idx_t'(sweep_q);
        mc_req[b]  = ({1'b0, sweep_q} < (SWEEP_W + 1)'(MC_GROUPS));
        mc_we[b]   = 1'b1;
        mc_addr[b] = mc_idx_t'(sweep_q);
      end else begin
        if (lookup_uc && lookup_bank == BANK) begin
          uc_req[b] = 1'b1;
        end else if (access_go && access_uc && access_bank == BANK) begin
          uc_req[b]  = 1'b1;
          uc_we[b]   = access.write;
          uc_addr[b] = access.index[UC_IDX_W-1:0];
        end
        if (lookup_mc && lookup_bank == BANK) begin
          mc_req[b] = 1'b1;
        end else if (access_go && access_mc && access_bank == BANK) begin
          mc_req[b]  = 1'b1;
          mc_we[b]   = access.write;
          mc_addr[b] = access.index[MC_IDX_W-1:0];
        end
      end
    end

    gd_ram_sp #(
        .DEPTH(UC_ENTRIES),
        .WIDTH(UC_ENTRY_W)
    ) u_uc (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (uc_req[b]),
        .we_i   (uc_we[b]),
        .addr_i (uc_addr[b]),
        .wdata_i(uc_wdata),
        .rdata_o(uc_rdata[b])
    );

    gd_ram_sp #(
        .DEPTH(MC_GROUPS),
        .WIDTH(NUM_PORTS)
    ) u_mc (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (mc_req[b]),
        .we_i   (mc_we[b]),
        .addr_i (mc_addr[b]),
        .wdata_i(mc_wdata),
        .rdata_o(mc_rdata[b])
    );
  end

  // Stage 1: RAM read in flight
  hp_t  s1_hp_q;
  logic s1_bank_q;
  logic read_valid_q;
  logic read_mc_q;
  logic read_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_hp_q      <= '0;
      s1_bank_q    <= 1'b0;
      read_valid_q <= 1'b0;
      read_mc_q    <= 1'b0;
      read_bank_q  <= 1'b0;
    end else begin
      s1_hp_q      <= hp_i;
      s1_bank_q    <= lookup_bank;
      read_valid_q <= access_go && !access.write;
      read_mc_q    <= access_mc;
      read_bank_q  <= access_bank;
    end
  end

  // Stage 2: entry captured
  /* verilator lint_off UNUSEDSIGNAL */
  hp_t       s2_hp_q;  // the destination ID is spent by now
  /* verilator lint_on UNUSEDSIGNAL */
  logic      s2_bank_q;
  uc_entry_t s2_entry_q;
  pmask_t    s2_mc_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_hp_q   <= '0;
      s2_bank_q <= 1'b0;
      tbl_o     <= '0;
    end else begin
      s2_hp_q     <= s1_hp_q;
      s2_bank_q   <= s1_bank_q;
      tbl_o.valid <= read_valid_q;
      if (read_valid_q) begin
        tbl_o.data <= read_mc_q ? 32'(mc_rdata[read_bank_q]) : uc_to_image(uc_rdata[read_bank_q]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_hp_q.valid && s1_hp_q.what == HP_PKT) begin
      s2_entry_q   <= uc_rdata[s1_bank_q];
      s2_mc_mask_q <= mc_rdata[s1_bank_q];
    end
  end

  // Stage 3: adaptive choice and output mask

  // A faulty member is unfit only for an old packet. The mask is copied here a cycle late to
  // keep csr's FAULTY register off the choice path, because it already fans out into every drop.
  pmask_t faulty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      faulty_q <= '0;
    end else begin
      faulty_q <= cfg_i.faulty;
    end
  end

  rank_t     [3:0] group_rank;
  logic      [1:0] pick_low;
  logic      [1:0] pick_high;
  logic      [1:0] pick;
  rank_t           rank_low;
  rank_t           rank_high;
  logic            old;
  tbl_port_t       out_port;
  port_t           out_index;
  pmask_t          uc_mask;
  pmask_t          mc_mask;
  logic            adaptive;
  vl_t             outvl;
  rt_t             rt_d;

  assign old = (s2_bank_q == rc_i.cur_bank);

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      if (k > int'(s2_entry_q.group_size_m1)) begin
        group_rank[k] = RANK_UNUSED;
      end else if (!port_real(s2_entry_q.group[k])) begin
        group_rank[k] = RANK_NO_PORT;
      end else if (!up_i[port_t'(s2_entry_q.group[k])] ||
                   (old && faulty_q[port_t'(s2_entry_q.group[k])])) begin
        group_rank[k] = RANK_UNFIT;
      end else begin
        group_rank[k] = rank_t'(occupancy_i[port_t'(s2_entry_q.group[k])]);
      end
    end
  end

  // Lowest rank, lowest slot on a tie
  assign pick_low = (group_rank[1] < group_rank[0]) ? 2'd1 : 2'd0;
  assign rank_low = group_rank[pick_low];
  assign pick_high = (group_rank[3] < group_rank[2]) ? 2'd3 : 2'd2;
  assign rank_high = group_rank[pick_high];
  assign pick = (rank_high < rank_low) ? pick_high : pick_low;

  assign adaptive = cfg_i.adaptive_vls[s2_hp_q.vl[VL_IDX_W-1:0]];
  assign out_port = adaptive ? s2_entry_q.group[pick] : s2_entry_q.port;
  assign out_index = port_t'(out_port);
  assign uc_mask = (s2_entry_q.valid && port_real(out_port)) ? (pmask_t'(1) << out_index) : '0;
  assign mc_mask = s2_mc_mask_q & ~(pmask_t'(1) << PORT_INDEX);

  // Output VL of a unicast packet, from the map of the bank it was routed with
  assign outvl = sl2vl_i[s2_bank_q][out_index][s2_hp_q.sl];

  always_comb begin
    rt_d       = '0;
    rt_d.valid = s2_hp_q.valid;
    rt_d.what  = s2_hp_q.what;
    rt_d.vl    = s2_hp_q.vl;
    if (s2_hp_q.what == HP_PKT) begin
      rt_d.mc     = s2_hp_q.mc;
      rt_d.sl     = s2_hp_q.sl;
      rt_d.length = s2_hp_q.length;
      rt_d.epoch  = s2_hp_q.epoch;
      rt_d.bank   = s2_bank_q;
      rt_d.mask   = s2_hp_q.mc ? mc_mask : uc_mask;
      rt_d.outvl  = s2_hp_q.mc ? '0 : outvl;
      rt_d.hit    = (rt_d.mask != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_o <= '0;
    end else begin
      rt_o <= rt_d;
    end
  end

  `GD_ASSERT(a_fixed_latency, rt_o.valid == $past(hp_i.valid, 3))
  `GD_ASSERT(a_order_kept, rt_o.valid |-> (rt_o.what == $past(hp_i.what, 3)))
  `GD_ASSERT(a_vl_kept, rt_o.valid |-> (rt_o.vl == $past(hp_i.vl, 3)))
  `GD_ASSERT(a_vl_in_range, hp_i.valid |-> ({29'd0, hp_i.vl} < NUM_VLS))
  `GD_ASSERT(a_uc_onehot, (rt_o.valid && rt_o.what == HP_PKT && !rt_o.mc && rt_o.hit) |-> $onehot
                          (rt_o.mask))
  `GD_ASSERT(a_mc_not_back, (rt_o.valid && rt_o.mc) |-> !rt_o.mask[PORT_INDEX])
  `GD_ASSERT(a_no_lookup_in_init, hp_i.valid |-> init_done_o)
  `GD_ASSERT(a_tbl_slot_free, tbl_i.valid |-> !slot_valid_q)
  `GD_ASSERT(a_lookup_gets_uc, lookup_uc |-> (uc_req[lookup_bank] && !uc_we[lookup_bank]))
  `GD_ASSERT(a_lookup_gets_mc, lookup_mc |-> (mc_req[lookup_bank] && !mc_we[lookup_bank]))
  `GD_ASSERT_KNOWN(a_rt_valid_known, rt_o.valid)
  `GD_ASSERT_KNOWN(a_tbl_valid_known, tbl_o.valid)
  `GD_COVER(c_adaptive_pick, s2_hp_q.valid && adaptive && pick != 2'd0)
  `GD_COVER(c_access_blocked, access_blocked && !init_busy_q)

endmodule
