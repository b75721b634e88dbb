// Register file of the csr block: identification, status, reconfiguration control, the
// configuration broadcast to every unit, the dependency masks and the watchdog's stuck vectors.
// A write is decoded and applied in the cycle it arrives from the AXI slave, and its outcome
// (hit, refused) is returned in that cycle. A bank swap reaches reconf a cycle later. A read is answered one cycle after its request from
// the state of the request cycle.

`include "gd_assert.svh"

module gd_csr_regs
  import gd_pkg::*;
  import gd_csr_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  reg_wreq_t              wreq_i,
    output logic                   wr_hit_o,
    output logic                   wr_error_o,
    input  reg_rreq_t              rreq_i,
    output logic                   rd_hit_o,
    output logic      [      31:0] rd_data_o,
    input  logic                   init_done_i,
    input  empty_t                 empty_i,
    input  pmask_t                 link_up_i,
    input  rc_state_t              rc_i,
    input  chmask_t                stuck_in_i,
    input  chmask_t                stuck_out_i,
    input  logic                   tbl_busy_i,
    input  logic                   irq_i,
    output cfg_t                   cfg_o,
    output chmask_t   [NUM_CH-1:0] dep_mask_o,
    output start_t                 start_o,
    output start_t                 epoch_set_o,
    output logic                   swap_o
);

  localparam int unsigned VL_W = (NUM_VLS > 1) ? $clog2(NUM_VLS) : 1;
  localparam int unsigned CH_FIELD_W = 8;
  localparam int unsigned ROW_W = CH_WORDS * 32;
  localparam int unsigned CH_SHIFT = $clog2(DEP_MASK_CH_STRIDE);
  localparam int unsigned DEP_WORD_SHIFT = $clog2(DEP_MASK_WORD_STRIDE);
  localparam int unsigned STUCK_SHIFT = $clog2(STUCK_STRIDE);
  localparam int unsigned WEIGHT_SHIFT = $clog2(VL_WEIGHT_STRIDE);

  typedef logic [ROW_W-1:0] row_t;

  cfg_t cfg_d;
  cfg_t cfg_q;
  chmask_t [NUM_CH-1:0] dep_d;
  chmask_t [NUM_CH-1:0] dep_q;

  logic write_valid;
  reg_addr_t write_addr;
  logic [31:0] write_data;
  logic write_hit;
  logic write_error;

  logic read_hit_d;
  logic [31:0] read_data_d;
  logic read_hit_q;
  logic [31:0] read_data_q;

  // Switch empty, from every unit's registered flag
  logic empty;

  assign empty = &empty_i;

  // Bank swap, handed to reconf from a register
  logic swap_d;
  logic swap_q;

  // Array address decode
  function automatic logic is_dep_mask(reg_addr_t addr);
    return (addr[15:12] == REG_DEP_MASK[15:12]) && (32'(addr[CH_SHIFT+:CH_FIELD_W]) < NUM_CH) &&
        (32'(addr[DEP_WORD_SHIFT+:2]) < CH_WORDS) && (addr[1:0] == 2'b00);
  endfunction

  function automatic logic is_stuck_in(reg_addr_t addr);
    return (addr[15:7] == REG_STUCK_IN[15:7]) && (32'(addr[STUCK_SHIFT+:5]) < CH_WORDS) &&
        (addr[1:0] == 2'b00);
  endfunction

  function automatic logic is_stuck_out(reg_addr_t addr);
    return (addr[15:7] == REG_STUCK_OUT[15:7]) && (32'(addr[STUCK_SHIFT+:5]) < CH_WORDS) &&
        (addr[1:0] == 2'b00);
  endfunction

  function automatic logic is_vl_weight(reg_addr_t addr);
    return (addr[15:5] == REG_VL_WEIGHT[15:5]) && (32'(addr[WEIGHT_SHIFT+:3]) < NUM_VLS) &&
        (addr[1:0] == 2'b00);
  endfunction

  function automatic logic [31:0] word_of(row_t row, logic [CH_WORDS_W-1:0] word);
    logic [31:0] result;
    result = '0;
    for (int unsigned index = 0; index < CH_WORDS; index++) begin
      if (32'(word) == index) begin
        result = row[32*index+:32];
      end
    end
    return result;
  endfunction

  // Write decode and apply
  assign write_valid = wreq_i.valid;
  assign write_addr  = wreq_i.addr;
  assign write_data  = wreq_i.data;

  always_comb begin
    cfg_d = cfg_q;
    dep_d = dep_q;
    write_hit = 1'b1;
    write_error = 1'b0;
    start_o = '0;
    epoch_set_o = '0;
    swap_d = 1'b0;

    case (write_addr)
      REG_ID, REG_VERSION, REG_BUILD, REG_BUILD_TABLES, REG_STATUS, REG_LINK_UP: begin
        write_error = 1'b1;
      end
      REG_EPOCH: begin
        // Neighbours judge our tokens by the epoch, so it may change only with every port off
        write_error = rc_i.active || (cfg_q.port_en != '0);
        epoch_set_o.valid = write_valid && !write_error;
        epoch_set_o.epoch = write_data[EPOCH_CUR_LSB+:EPOCH_CUR_WIDTH];
      end
      REG_RECONF_START: begin
        start_o.valid = write_valid;
        start_o.epoch = write_data[RECONF_START_EPOCH_LSB+:RECONF_START_EPOCH_WIDTH];
      end
      REG_BANK_SWAP: begin
        // Swap only with every port off and the switch empty, because a queued packet takes its
        // output VL and its old or new class from the bank it was routed with. The flags show the
        // units a cycle back and the banks move two cycles after the write, so a flit that
        // reached rx since the flags were taken is looked up after the swap, with the new bank.
        write_error = rc_i.active || tbl_busy_i || (cfg_q.port_en != '0) || !empty;
        swap_d = write_valid && !write_error;
      end
      REG_PORT_EN: cfg_d.port_en = write_data[NUM_PORTS-1:0];
      REG_FAULTY: cfg_d.faulty = write_data[NUM_PORTS-1:0];
      REG_MTU: begin
        write_error = (write_data < MTU_MIN) || (write_data > MTU_MAX);
        cfg_d.mtu   = write_data[LEN_W-1:0];
      end
      REG_ACTIVE_VLS: begin
        write_error = (write_data == 0) || (write_data > NUM_VLS);
        cfg_d.active_vls = write_data[VLCNT_W-1:0];
      end
      REG_ADAPTIVE_VLS: cfg_d.adaptive_vls = write_data[NUM_VLS-1:0];
      REG_RESERVE: cfg_d.reserve = write_data[UNITS_W-1:0];
      REG_VL_CAP: cfg_d.vl_cap = write_data[UNITS_W-1:0];
      REG_BACKLOG: begin
        cfg_d.backlog_flits = write_data[BACKLOG_FLITS_LSB+:BACKLOG_FLITS_WIDTH];
        cfg_d.backlog_bytes = write_data[BACKLOG_BYTES_LSB+:BACKLOG_BYTES_WIDTH];
      end
      REG_HOQ_LIMIT: cfg_d.hoq_limit = write_data[15:0];
      REG_WDOG_LIMIT: cfg_d.wdog_limit = write_data;
      REG_VL_HIGH: cfg_d.vl_high = write_data[NUM_VLS-1:0];
      REG_HIGH_LIMIT: cfg_d.high_limit = write_data[7:0];
      default: begin
        if (is_vl_weight(write_addr)) begin
          cfg_d.vl_weight[write_addr[WEIGHT_SHIFT+:VL_W]] = write_data[7:0];
        end else if (is_stuck_in(write_addr) || is_stuck_out(write_addr)) begin
          write_error = 1'b1;
        end else if (is_dep_mask(write_addr)) begin
          // The shadow function is in use while ACTIVE, so its masks are frozen
          write_error = rc_i.active;
          for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
            for (int unsigned bit_index = 0; bit_index < NUM_CH; bit_index++) begin
              if (32'(write_addr[CH_SHIFT+:CH_FIELD_W]) == ch &&
                  32'(write_addr[DEP_WORD_SHIFT+:2]) == bit_index / 32) begin
                dep_d[ch][bit_index] = write_data[bit_index%32];
              end
            end
          end
        end else begin
          write_hit = 1'b0;
        end
      end
    endcase

    if (!write_valid || !write_hit || write_error) begin
      cfg_d = cfg_q;
      dep_d = dep_q;
    end
  end

  assign wr_hit_o   = write_hit;
  assign wr_error_o = write_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.port_en <= '0;
      cfg_q.faulty <= '0;
      cfg_q.mtu <= LEN_W'(MTU_MAX);
      cfg_q.active_vls <= VLCNT_W'(NUM_VLS);
      cfg_q.adaptive_vls <= '0;
      cfg_q.reserve <= UNITS_W'(RESERVE_DEFAULT);
      cfg_q.vl_cap <= UNITS_W'(VL_CAP_DEFAULT);
      cfg_q.backlog_flits <= BACKLOG_FLITS_WIDTH'(BACKLOG_FLITS_DEFAULT);
      cfg_q.backlog_bytes <= BACKLOG_BYTES_WIDTH'(BACKLOG_BYTES_DEFAULT);
      cfg_q.hoq_limit <= '0;
      cfg_q.wdog_limit <= '0;
      cfg_q.vl_high <= '0;
      for (int unsigned vl = 0; vl < NUM_VLS; vl++) begin
        cfg_q.vl_weight[vl] <= 8'd1;
      end
      cfg_q.high_limit <= '0;
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        dep_q[ch] <= '0;
      end
    end else begin
      cfg_q <= cfg_d;
      dep_q <= dep_d;
    end
  end

  assign cfg_o = cfg_q;
  assign dep_mask_o = dep_q;

  // Read decode
  always_comb begin
    read_hit_d  = 1'b1;
    read_data_d = '0;

    case (rreq_i.addr)
      REG_ID: read_data_d = ID_VALUE;
      REG_VERSION: read_data_d = VERSION_VALUE;
      REG_BUILD: begin
        read_data_d[BUILD_PORTS_LSB+:BUILD_PORTS_WIDTH] = BUILD_PORTS_WIDTH'(NUM_PORTS);
        read_data_d[BUILD_VLS_LSB+:BUILD_VLS_WIDTH] = BUILD_VLS_WIDTH'(NUM_VLS);
        read_data_d[BUILD_FLIT_BYTES_LSB+:BUILD_FLIT_BYTES_WIDTH] =
            BUILD_FLIT_BYTES_WIDTH'(FLIT_BYTES);
        read_data_d[BUILD_CELLS_DIV16_LSB+:BUILD_CELLS_DIV16_WIDTH] =
            BUILD_CELLS_DIV16_WIDTH'(CELLS / 16);
      end
      REG_BUILD_TABLES: begin
        read_data_d[BUILD_TABLES_UC_LSB+:BUILD_TABLES_UC_WIDTH] =
            BUILD_TABLES_UC_WIDTH'(UC_ENTRIES);
        read_data_d[BUILD_TABLES_MC_LSB+:BUILD_TABLES_MC_WIDTH] = BUILD_TABLES_MC_WIDTH'(MC_GROUPS);
      end
      REG_STATUS: begin
        read_data_d[STATUS_INIT_DONE_LSB+:STATUS_INIT_DONE_WIDTH] = init_done_i;
        read_data_d[STATUS_ACTIVE_LSB+:STATUS_ACTIVE_WIDTH] = rc_i.active;
        read_data_d[STATUS_CUR_BANK_LSB+:STATUS_CUR_BANK_WIDTH] = rc_i.cur_bank;
        read_data_d[STATUS_TBL_BUSY_LSB+:STATUS_TBL_BUSY_WIDTH] = tbl_busy_i;
        read_data_d[STATUS_IRQ_LSB+:STATUS_IRQ_WIDTH] = irq_i;
        read_data_d[STATUS_EMPTY_LSB+:STATUS_EMPTY_WIDTH] = empty;
      end
      REG_LINK_UP: read_data_d[NUM_PORTS-1:0] = link_up_i;
      REG_EPOCH: begin
        read_data_d[EPOCH_CUR_LSB+:EPOCH_CUR_WIDTH] = rc_i.cur_epoch;
        read_data_d[EPOCH_TARGET_LSB+:EPOCH_TARGET_WIDTH] = rc_i.target_epoch;
      end
      REG_RECONF_START, REG_BANK_SWAP: read_data_d = '0;
      REG_PORT_EN: read_data_d[NUM_PORTS-1:0] = cfg_q.port_en;
      REG_FAULTY: read_data_d[NUM_PORTS-1:0] = cfg_q.faulty;
      REG_MTU: read_data_d[LEN_W-1:0] = cfg_q.mtu;
      REG_ACTIVE_VLS: read_data_d[VLCNT_W-1:0] = cfg_q.active_vls;
      REG_ADAPTIVE_VLS: read_data_d[NUM_VLS-1:0] = cfg_q.adaptive_vls;
      REG_RESERVE: read_data_d[UNITS_W-1:0] = cfg_q.reserve;
      REG_VL_CAP: read_data_d[UNITS_W-1:0] = cfg_q.vl_cap;
      REG_BACKLOG: begin
        read_data_d[BACKLOG_FLITS_LSB+:BACKLOG_FLITS_WIDTH] = cfg_q.backlog_flits;
        read_data_d[BACKLOG_BYTES_LSB+:BACKLOG_BYTES_WIDTH] = cfg_q.backlog_bytes;
      end
      REG_HOQ_LIMIT: read_data_d[15:0] = cfg_q.hoq_limit;
      REG_WDOG_LIMIT: read_data_d = cfg_q.wdog_limit;
      REG_VL_HIGH: read_data_d[NUM_VLS-1:0] = cfg_q.vl_high;
      REG_HIGH_LIMIT: read_data_d[7:0] = cfg_q.high_limit;
      default: begin
        if (is_vl_weight(rreq_i.addr)) begin
          read_data_d[7:0] = cfg_q.vl_weight[rreq_i.addr[WEIGHT_SHIFT+:VL_W]];
        end else if (is_stuck_in(rreq_i.addr)) begin
          read_data_d = word_of(row_t'(stuck_in_i), rreq_i.addr[STUCK_SHIFT+:CH_WORDS_W]);
        end else if (is_stuck_out(rreq_i.addr)) begin
          read_data_d = word_of(row_t'(stuck_out_i), rreq_i.addr[STUCK_SHIFT+:CH_WORDS_W]);
        end else if (is_dep_mask(rreq_i.addr)) begin
          for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
            if (32'(rreq_i.addr[CH_SHIFT+:CH_FIELD_W]) == ch) begin
              read_data_d = word_of(row_t'(dep_q[ch]), rreq_i.addr[DEP_WORD_SHIFT+:CH_WORDS_W]);
            end
          end
        end else begin
          read_hit_d = 1'b0;
        end
      end
    endcase

    if (!rreq_i.valid) begin
      read_hit_d  = 1'b0;
      read_data_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hit_q  <= 1'b0;
      read_data_q <= '0;
      swap_q      <= 1'b0;
    end else begin
      read_hit_q  <= read_hit_d;
      read_data_q <= read_data_d;
      swap_q      <= swap_d;
    end
  end

  assign swap_o = swap_q;

  assign rd_hit_o = read_hit_q;
  assign rd_data_o = read_data_q;

  `GD_ASSERT(a_mtu_in_range, (cfg_q.mtu >= LEN_W'(MTU_MIN)) && (cfg_q.mtu <= LEN_W'(MTU_MAX)))
  `GD_ASSERT(a_active_vls_in_range,
             (cfg_q.active_vls != '0) && (cfg_q.active_vls <= VLCNT_W'(NUM_VLS)))
  `GD_ASSERT(a_swap_only_idle, swap_d |-> !rc_i.active && cfg_q.port_en == '0 && empty)
  `GD_ASSERT(a_epoch_set_only_idle, epoch_set_o.valid |-> !rc_i.active && cfg_q.port_en == '0)
  `GD_ASSERT(a_masks_frozen_active, rc_i.active |=> $stable(dep_q))

endmodule
