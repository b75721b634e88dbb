// Unit testbench of the csr block, driven through its AXI4-Lite port


module tb_csr;
  import gd_pkg::*;

  // Register map as the register documentation gives it
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] VERSION = 16'h0004;
  localparam logic [15:0] BUILD = 16'h0008;
  localparam logic [15:0] BUILD_TABLES = 16'h000C;
  localparam logic [15:0] STATUS = 16'h0010;
  localparam logic [15:0] LINK_UP = 16'h0014;
  localparam logic [15:0] EPOCH = 16'h0018;
  localparam logic [15:0] RECONF_START = 16'h0020;
  localparam logic [15:0] BANK_SWAP = 16'h0024;
  localparam logic [15:0] PORT_EN = 16'h0100;
  localparam logic [15:0] FAULTY = 16'h0104;
  localparam logic [15:0] MTU = 16'h0108;
  localparam logic [15:0] ACTIVE_VLS = 16'h010C;
  localparam logic [15:0] ADAPTIVE_VLS = 16'h0110;
  localparam logic [15:0] RESERVE = 16'h0114;
  localparam logic [15:0] VL_CAP = 16'h0118;
  localparam logic [15:0] BACKLOG = 16'h011C;
  localparam logic [15:0] HOQ_LIMIT = 16'h0120;
  localparam logic [15:0] WDOG_LIMIT = 16'h0124;
  localparam logic [15:0] VL_HIGH = 16'h0128;
  localparam logic [15:0] HIGH_LIMIT = 16'h012C;
  localparam logic [15:0] VL_WEIGHT = 16'h0140;
  localparam logic [15:0] IRQ_STATUS = 16'h0200;
  localparam logic [15:0] IRQ_ENABLE = 16'h0204;
  localparam logic [15:0] TBL_CTRL = 16'h0300;
  localparam logic [15:0] TBL_DATA = 16'h0304;
  localparam logic [15:0] CNT_RECONF_DONE = 16'h0400;
  localparam logic [15:0] CNT_WATCHDOG = 16'h0404;
  localparam logic [15:0] CNT_START_OVERLAP = 16'h0408;
  localparam logic [15:0] CNT_START_STALE = 16'h040C;
  localparam logic [15:0] CNT_START_DUP = 16'h0410;
  localparam logic [15:0] STUCK_IN = 16'h0800;
  localparam logic [15:0] STUCK_OUT = 16'h0880;
  localparam logic [15:0] DEP_MASK = 16'h1000;
  localparam logic [15:0] CNT_TRAFFIC = 16'h4000;
  localparam logic [15:0] CNT_CAUSE = 16'h6000;

  localparam logic [31:0] TBL_GO = 32'h8000_0000;
  localparam logic [31:0] TBL_WRITE = 32'h0100_0000;
  localparam logic [31:0] TBL_SHADOW = 32'h0010_0000;
  localparam int unsigned TBL_TABLE_SHIFT = 16;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Expected reset values, worked out from the build sizes
  localparam int unsigned PKT_FLITS = (4096 + 20 + FLIT_BYTES - 1) / FLIT_BYTES;
  localparam int unsigned MTU_UNITS = PKT_FLITS * FLIT_BYTES / 64;
  localparam int unsigned MTU_RESERVE = (MTU_UNITS > 16) ? MTU_UNITS : 16;
  localparam int unsigned BUFFER_UNITS = CELLS * FLIT_BYTES / 64;
  localparam int unsigned EXP_RESERVE =
      (NUM_VLS * MTU_RESERVE * 4 <= BUFFER_UNITS * 3) ? MTU_RESERVE : 16;
  localparam int unsigned EXP_VL_CAP = EXP_RESERVE + 188 * FLIT_BYTES / 64;
  localparam int unsigned CHANNEL_WORDS = (NUM_CH + 31) / 32;
  localparam int unsigned MAX_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic awvalid = 1'b0;
  logic awready;
  logic [15:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [15:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  logic init_done = 1'b0;
  empty_t empty = '1;
  pmask_t link_up = '0;
  cfg_t cfg;
  sl2vl_t sl2vl;
  chmask_t [NUM_CH-1:0] dep_mask;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp = '0;
  start_t start;
  start_t epoch_set;
  logic swap;
  rc_state_t rc = '0;
  rc_evt_t rc_evt = '0;
  chmask_t stuck_in = '0;
  chmask_t stuck_out = '0;
  cnt_evt_t [NUM_PORTS-1:0] cnt_in = '0;
  cnt_evt_t [NUM_PORTS-1:0] cnt_out = '0;
  cause_vec_t [NUM_PORTS-1:0] cause = '0;
  pmask_t [NUM_PORTS-1:0] dead = '0;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  gd_csr #(
      .AXI_ADDR_W(16)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awprot_i (3'b000),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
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
      .irq_o          (irq),
      .init_done_i    (init_done),
      .empty_i        (empty),
      .link_up_i      (link_up),
      .cfg_o          (cfg),
      .sl2vl_o        (sl2vl),
      .dep_mask_o     (dep_mask),
      .tbl_o          (tbl_req),
      .tbl_i          (tbl_rsp),
      .start_o        (start),
      .epoch_set_o    (epoch_set),
      .swap_o         (swap),
      .rc_i           (rc),
      .rc_evt_i       (rc_evt),
      .stuck_in_i     (stuck_in),
      .stuck_out_i    (stuck_out),
      .cnt_in_i       (cnt_in),
      .cnt_out_i      (cnt_out),
      .cause_i        (cause),
      .dead_i         (dead)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "csr: cycle limit reached");
    end
  end

  task automatic check(input logic condition, input string what);
    if (condition) begin
      checks++;
    end else begin
      errors++;
      $error("csr: %s", what);
    end
  endtask

  // Route replica model: one table image per table and bank
  logic [31:0] route_mem[4][2][4096];
  int route_delay = 3;
  bit route_stall = 0;
  int unsigned tbl_requests = 0;
  tbl_req_t last_tbl;
  bit tbl_in_sweep = 0;
  bit tbl_write_active = 0;

  initial begin
    for (int t = 0; t < 4; t++) begin
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < 4096; i++) begin
          route_mem[t][b][i] = '0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && tbl_req.valid) begin
      tbl_requests++;
      last_tbl = tbl_req;
      if (!init_done) tbl_in_sweep = 1;
      if (tbl_req.write && rc.active) tbl_write_active = 1;
      if (tbl_req.write) begin
        route_mem[tbl_req.table_sel][!rc.cur_bank][tbl_req.index] = tbl_req.data;
      end else begin
        fork
          begin
            automatic tbl_req_t request = tbl_req;
            automatic logic bank = rc.cur_bank ^ tbl_req.shadow;
            repeat (route_delay) @(posedge clk);
            while (route_stall) @(posedge clk);
            @(negedge clk);
            tbl_rsp.valid = 1'b1;
            tbl_rsp.data  = route_mem[request.table_sel][bank][request.index];
            @(negedge clk);
            tbl_rsp = '0;
          end
        join_none
      end
    end
  end

  // Pulse monitors
  int unsigned start_pulses = 0;
  logic [7:0] start_epoch;
  int unsigned swap_pulses = 0;
  int unsigned epoch_set_pulses = 0;
  logic [7:0] epoch_set_value;

  always @(posedge clk) begin
    if (rst_n && start.valid) begin
      start_pulses++;
      start_epoch = start.epoch;
    end
    if (rst_n && swap) begin
      swap_pulses++;
    end
    if (rst_n && epoch_set.valid) begin
      epoch_set_pulses++;
      epoch_set_value = epoch_set.epoch;
    end
  end

  // No handshake and no response while in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!awready && !wready && !arready && !bvalid && !rvalid,
            "handshake or response in reset");
    end
  end

  // AXI master
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    int unsigned wait_cycles;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strb;
    do begin
      @(posedge clk);
    end while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    wait_cycles = $urandom_range(0, 2);
    repeat (wait_cycles) @(negedge clk);
    bready = 1'b1;
    do begin
      @(posedge clk);
    end while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int unsigned wait_cycles;
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do begin
      @(posedge clk);
    end while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    wait_cycles = $urandom_range(0, 2);
    repeat (wait_cycles) @(negedge clk);
    rready = 1'b1;
    do begin
      @(posedge clk);
    end while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] expected, input string what);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    check(resp == expected, $sformatf(
          "%s: write 0x%04h response %0d, expected %0d", what, addr, resp, expected));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == expected_resp && data == expected, $sformatf(
          "%s: read 0x%04h gave 0x%08h/%0d, expected 0x%08h/%0d",
          what,
          addr,
          data,
          resp,
          expected,
          expected_resp
          ));
  endtask

  task automatic wait_table_idle();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned polls = 0;
    do begin
      axi_read(TBL_CTRL, data, resp);
      polls++;
    end while (data[31] && polls < 100);
    check(!data[31], "table read finished");
  endtask

  function automatic bit all_masks_zero();
    for (int ch = 0; ch < NUM_CH; ch++) if (dep_mask[ch] != '0) return 0;
    return 1;
  endfunction

  function automatic logic [31:0] port_mask();
    return 32'((64'd1 << NUM_PORTS) - 1);
  endfunction

  function automatic logic [31:0] vl_mask();
    return 32'((64'd1 << NUM_VLS) - 1);
  endfunction

  // Reset with requests already waiting, then an access in the first cycle after reset
  task automatic test_reset(input logic [31:0] port_en_value);
    int write_accepted = -1;
    int read_accepted = -1;
    bit write_answered = 0;
    bit read_answered = 0;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = PORT_EN;
    wvalid  = 1'b1;
    wdata   = port_en_value;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = ID;
    repeat (5) @(negedge clk);
    rst_n  = 1'b1;
    bready = 1'b1;
    rready = 1'b1;
    for (int n = 0; n < 12; n++) begin
      @(posedge clk);
      if (awvalid && awready && wready) write_accepted = n;
      if (arvalid && arready) read_accepted = n;
      if (bvalid) begin
        check(!write_answered && bresp == OKAY, "first write after reset is answered OKAY once");
        write_answered = 1;
      end
      if (rvalid) begin
        check(!read_answered && rresp == OKAY && rdata == 32'h4744_5357,
              "first read after reset returns ID once");
        read_answered = 1;
      end
      @(negedge clk);
      if (write_accepted >= 0) begin
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
      if (read_accepted >= 0) arvalid = 1'b0;
    end
    bready = 1'b0;
    rready = 1'b0;
    check(write_accepted == 1 && read_accepted == 1, $sformatf(
          "requests taken at the second edge after reset (write %0d, read %0d)",
          write_accepted,
          read_accepted
          ));
    check(write_answered && read_answered, "both answered");
    read_expect(PORT_EN, port_en_value & port_mask(), OKAY, "PORT_EN written in first cycle");
    check(cfg.port_en == pmask_t'(port_en_value), "cfg_o.port_en after first write");
  endtask

  task automatic test_reset_values();
    read_expect(ID, 32'h4744_5357, OKAY, "ID");
    read_expect(VERSION, 32'h0001_0000, OKAY, "VERSION");
    read_expect(BUILD, {8'(CELLS / 16), 8'(FLIT_BYTES), 8'(NUM_VLS), 8'(NUM_PORTS)}, OKAY, "BUILD");
    read_expect(BUILD_TABLES, {16'(MC_GROUPS), 16'(UC_ENTRIES)}, OKAY, "BUILD_TABLES");
    read_expect(FAULTY, 0, OKAY, "FAULTY reset");
    read_expect(MTU, 4096, OKAY, "MTU reset");
    read_expect(ACTIVE_VLS, NUM_VLS, OKAY, "ACTIVE_VLS reset");
    read_expect(ADAPTIVE_VLS, 0, OKAY, "ADAPTIVE_VLS reset");
    read_expect(RESERVE, EXP_RESERVE, OKAY, "RESERVE reset");
    read_expect(VL_CAP, EXP_VL_CAP, OKAY, "VL_CAP reset");
    read_expect(BACKLOG, (768 << 16) | 10, OKAY, "BACKLOG reset");
    read_expect(HOQ_LIMIT, 0, OKAY, "HOQ_LIMIT reset");
    read_expect(WDOG_LIMIT, 0, OKAY, "WDOG_LIMIT reset");
    read_expect(VL_HIGH, 0, OKAY, "VL_HIGH reset");
    read_expect(HIGH_LIMIT, 0, OKAY, "HIGH_LIMIT reset");
    for (int vl = 0; vl < NUM_VLS; vl++) begin
      read_expect(VL_WEIGHT + 16'(4 * vl), 1, OKAY, "VL_WEIGHT reset");
    end
    read_expect(IRQ_STATUS, 0, OKAY, "IRQ_STATUS reset");
    read_expect(IRQ_ENABLE, 0, OKAY, "IRQ_ENABLE reset");
    read_expect(TBL_CTRL, 0, OKAY, "TBL_CTRL reset");
    read_expect(TBL_DATA, 0, OKAY, "TBL_DATA reset");
    read_expect(DEP_MASK, 0, OKAY, "DEP_MASK reset");
    read_expect(CNT_TRAFFIC, 0, OKAY, "traffic counter reset");
    read_expect(CNT_CAUSE, 0, OKAY, "cause counter reset");
    read_expect(CNT_START_DUP, 0, OKAY, "switch counter reset");
    check(
        32'(cfg.mtu) == 4096 && 32'(cfg.active_vls) == NUM_VLS && cfg.backlog_flits == 4'd10 &&
          cfg.backlog_bytes == 11'd768 && cfg.vl_weight[0] == 8'd1 &&
          32'(cfg.reserve) == EXP_RESERVE && 32'(cfg.vl_cap) == EXP_VL_CAP,
        "cfg_o reset values");
    check(sl2vl == '0 && all_masks_zero(), "SL-to-VL maps and masks reset to zero");
    check(!irq, "irq low after reset");
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    value = $urandom();
    write_expect(PORT_EN, value, OKAY, "PORT_EN");
    read_expect(PORT_EN, value & port_mask(), OKAY, "PORT_EN");
    check(cfg.port_en == pmask_t'(value), "cfg_o.port_en");
    value = $urandom();
    write_expect(FAULTY, value, OKAY, "FAULTY");
    read_expect(FAULTY, value & port_mask(), OKAY, "FAULTY");
    check(cfg.faulty == pmask_t'(value), "cfg_o.faulty");
    write_expect(MTU, 1500, OKAY, "MTU");
    read_expect(MTU, 1500, OKAY, "MTU");
    check(cfg.mtu == 1500, "cfg_o.mtu");
    write_expect(MTU, 4096, OKAY, "MTU at the top of its range");
    write_expect(MTU, 256, OKAY, "MTU at the bottom of its range");
    write_expect(MTU, 1500, OKAY, "MTU");
    write_expect(ACTIVE_VLS, NUM_VLS, OKAY, "ACTIVE_VLS at NUM_VLS");
    write_expect(MTU, 255, SLVERR, "MTU below range");
    write_expect(MTU, 4097, SLVERR, "MTU above range");
    read_expect(MTU, 1500, OKAY, "MTU kept after refusal");
    write_expect(ACTIVE_VLS, 1, OKAY, "ACTIVE_VLS");
    read_expect(ACTIVE_VLS, 1, OKAY, "ACTIVE_VLS");
    write_expect(ACTIVE_VLS, 0, SLVERR, "ACTIVE_VLS zero");
    write_expect(ACTIVE_VLS, NUM_VLS + 1, SLVERR, "ACTIVE_VLS above NUM_VLS");
    read_expect(ACTIVE_VLS, 1, OKAY, "ACTIVE_VLS kept");
    check(cfg.active_vls == 1, "cfg_o.active_vls");
    value = $urandom();
    write_expect(ADAPTIVE_VLS, value, OKAY, "ADAPTIVE_VLS");
    read_expect(ADAPTIVE_VLS, value & vl_mask(), OKAY, "ADAPTIVE_VLS");
    write_expect(RESERVE, 32'h0001_0020, OKAY, "RESERVE");
    read_expect(RESERVE, 32'h0000_0020, OKAY, "RESERVE");
    write_expect(VL_CAP, 300, OKAY, "VL_CAP");
    read_expect(VL_CAP, 300, OKAY, "VL_CAP");
    check(cfg.reserve == 16'h20 && cfg.vl_cap == 300, "cfg_o reserve and cap");
    write_expect(BACKLOG, 32'hFFFF_FFFF, OKAY, "BACKLOG");
    read_expect(BACKLOG, (32'h7FF << 16) | 32'hF, OKAY, "BACKLOG field widths");
    write_expect(BACKLOG, (320 << 16) | 5, OKAY, "BACKLOG");
    check(cfg.backlog_flits == 5 && cfg.backlog_bytes == 320, "cfg_o backlog");
    write_expect(HOQ_LIMIT, 32'h0003_1234, OKAY, "HOQ_LIMIT");
    read_expect(HOQ_LIMIT, 32'h1234, OKAY, "HOQ_LIMIT");
    write_expect(WDOG_LIMIT, 32'hDEAD_BEEF, OKAY, "WDOG_LIMIT");
    read_expect(WDOG_LIMIT, 32'hDEAD_BEEF, OKAY, "WDOG_LIMIT");
    check(cfg.wdog_limit == 32'hDEAD_BEEF, "cfg_o.wdog_limit");
    value = $urandom();
    write_expect(VL_HIGH, value, OKAY, "VL_HIGH");
    read_expect(VL_HIGH, value & vl_mask(), OKAY, "VL_HIGH");
    write_expect(HIGH_LIMIT, 32'h1_2345, OKAY, "HIGH_LIMIT");
    read_expect(HIGH_LIMIT, 32'h45, OKAY, "HIGH_LIMIT");
    for (int vl = 0; vl < NUM_VLS; vl++) begin
      write_expect(VL_WEIGHT + 16'(4 * vl), 32'h100 + 32'(vl * 7 + 2), OKAY, "VL_WEIGHT");
    end
    for (int vl = 0; vl < NUM_VLS; vl++) begin
      read_expect(VL_WEIGHT + 16'(4 * vl), 32'(vl * 7 + 2), OKAY, "VL_WEIGHT");
      check(cfg.vl_weight[vl] == 8'(vl * 7 + 2), "cfg_o.vl_weight");
    end
    write_expect(VL_WEIGHT + 16'(4 * NUM_VLS), 1, SLVERR, "VL_WEIGHT past NUM_VLS");
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic [ 1:0] resp;
    read_expect(16'h0030, 0, SLVERR, "unmapped read");
    read_expect(16'hFFFC, 0, SLVERR, "unmapped read at the top");
    write_expect(16'h0030, 1, SLVERR, "unmapped write");
    read_expect(PORT_EN + 2, 0, SLVERR, "unaligned read");
    write_expect(PORT_EN, 32'h5, OKAY, "PORT_EN");
    write_expect(PORT_EN + 1, 32'hA, SLVERR, "unaligned write");
    axi_write(PORT_EN, 32'hA, 4'h3, resp);
    check(resp == SLVERR, "partial strobe write is refused");
    axi_write(PORT_EN, 32'hA, 4'h0, resp);
    check(resp == SLVERR, "empty strobe write is refused");
    read_expect(PORT_EN, 32'h5, OKAY, "PORT_EN unchanged by refused writes");
    write_expect(ID, 1, SLVERR, "ID is read-only");
    write_expect(STATUS, 1, SLVERR, "STATUS is read-only");
    write_expect(EPOCH, 1, SLVERR, "EPOCH write with ports enabled");
    write_expect(STUCK_IN, 1, SLVERR, "STUCK_IN is read-only");
    write_expect(CNT_TRAFFIC, 1, SLVERR, "counters are read-only");
    write_expect(CNT_RECONF_DONE, 1, SLVERR, "counters are read-only");
    read_expect(CNT_TRAFFIC + 16'(256 * NUM_PORTS), 0, SLVERR, "counter of a port past NUM_PORTS");
    read_expect(CNT_CAUSE + 16'(4 * NUM_CAUSES), 0, SLVERR, "cause past NUM_CAUSES");
    read_expect(DEP_MASK + 16'(16 * NUM_CH), 0, SLVERR, "mask row past NUM_CH");
    read_expect(RECONF_START, 0, OKAY, "write-only register reads zero");
    axi_read(16'h0300 + 16'h8, data, resp);
    check(resp == SLVERR && data == 0, "gap in the table block");
  endtask

  task automatic test_status();
    rc.active = 1'b1;
    rc.cur_bank = 1'b1;
    rc.cur_epoch = 8'h3C;
    rc.target_epoch = 8'h3D;
    init_done = 1'b1;
    link_up = pmask_t'($urandom());
    read_expect(STATUS, 32'h27, OKAY, "STATUS");
    read_expect(EPOCH, 32'h3D3C, OKAY, "EPOCH");
    read_expect(LINK_UP, 32'(link_up), OKAY, "LINK_UP");
    rc = '0;
    init_done = 1'b0;
    read_expect(STATUS, 32'h20, OKAY, "STATUS idle");
  endtask

  task automatic test_start_swap();
    int unsigned earlier;
    earlier = start_pulses;
    write_expect(RECONF_START, 32'h1234_565A, OKAY, "RECONF_START");
    repeat (2) @(posedge clk);
    check(start_pulses == earlier + 1 && start_epoch == 8'h5A, "one start pulse with the epoch");

    // Bank swap only while IDLE with every port off
    earlier = swap_pulses;
    for (int p = 0; p < NUM_PORTS; p++) begin
      write_expect(PORT_EN, 32'(1) << p, OKAY, "one port on");
      write_expect(BANK_SWAP, 1, SLVERR, $sformatf("BANK_SWAP with port %0d enabled", p));
    end
    write_expect(PORT_EN, port_mask(), OKAY, "every port on");
    write_expect(BANK_SWAP, 1, SLVERR, "BANK_SWAP with every port enabled");
    repeat (2) @(posedge clk);
    check(swap_pulses == earlier, "no swap pulse with a port enabled");
    read_expect(PORT_EN, port_mask(), OKAY, "PORT_EN kept by the refused swaps");
    write_expect(PORT_EN, 0, OKAY, "ports off");

    // Any one unit that still holds a packet keeps the switch from being empty
    for (int b = 0; b < $bits(empty_t); b++) begin
      empty = '1;
      empty[b] = 1'b0;
      repeat (2) @(posedge clk);
      read_expect(STATUS, 32'h0, OKAY, $sformatf("STATUS with empty flag %0d clear", b));
      write_expect(BANK_SWAP, 1, SLVERR, $sformatf("BANK_SWAP with empty flag %0d clear", b));
    end
    repeat (2) @(posedge clk);
    check(swap_pulses == earlier, "no swap pulse while the switch is not empty");

    empty = '1;
    repeat (2) @(posedge clk);
    read_expect(STATUS, 32'h20, OKAY, "STATUS.EMPTY");
    write_expect(BANK_SWAP, 32'hDEAD_BEEF, OKAY, "BANK_SWAP while IDLE and empty with every port off");
    repeat (2) @(posedge clk);
    check(swap_pulses == earlier + 1, "one swap pulse");
    if (NUM_PORTS < 32) begin
      write_expect(PORT_EN, ~port_mask(), OKAY, "PORT_EN bits past the ports only");
      write_expect(BANK_SWAP, 1, OKAY, "BANK_SWAP with only unused PORT_EN bits written");
      repeat (2) @(posedge clk);
      check(swap_pulses == earlier + 2, "swap pulse with only unused PORT_EN bits written");
      earlier++;
    end
    rc.active = 1'b1;
    write_expect(BANK_SWAP, 1, SLVERR, "BANK_SWAP while ACTIVE with every port off");
    repeat (2) @(posedge clk);
    check(swap_pulses == earlier + 1, "no swap pulse while ACTIVE");
    earlier = start_pulses;
    write_expect(RECONF_START, 32'h7, OKAY, "RECONF_START while ACTIVE goes to reconf");
    repeat (2) @(posedge clk);
    check(start_pulses == earlier + 1 && start_epoch == 8'h7, "start pulse while ACTIVE");
    rc.active = 1'b0;
  endtask

  task automatic test_epoch_set();
    int unsigned earlier;
    write_expect(PORT_EN, 0, OKAY, "ports off");
    earlier = epoch_set_pulses;
    write_expect(EPOCH, 32'h1234_56A7, OKAY, "EPOCH write while IDLE with ports off");
    repeat (2) @(posedge clk);
    check(epoch_set_pulses == earlier + 1 && epoch_set_value == 8'hA7,
          "one epoch-set pulse with the low byte");
    rc.active = 1'b1;
    write_expect(EPOCH, 32'h5, SLVERR, "EPOCH write while ACTIVE");
    rc.active = 1'b0;
    write_expect(PORT_EN, 32'h2 & port_mask(), OKAY, "one port on");
    write_expect(EPOCH, 32'h6, SLVERR, "EPOCH write with a port enabled");
    repeat (2) @(posedge clk);
    check(epoch_set_pulses == earlier + 1, "no epoch-set pulse when refused");
    write_expect(PORT_EN, 0, OKAY, "ports off");
  endtask

  task automatic test_dep_masks();
    chmask_t [NUM_CH-1:0] expected;
    logic [31:0] word;
    int ch;
    expected = dep_mask;
    for (int n = 0; n < 24; n++) begin
      ch = (n < 2) ? ((n == 0) ? 0 : NUM_CH - 1) : int'($urandom_range(0, NUM_CH - 1));
      for (int w = 0; w < CHANNEL_WORDS; w++) begin
        word = $urandom();
        write_expect(DEP_MASK + 16'(16 * ch + 4 * w), word, OKAY, "DEP_MASK write");
        for (int b = 0; b < 32; b++) begin
          if (32 * w + b < NUM_CH) expected[ch][32*w+b] = word[b];
        end
      end
    end
    check(dep_mask == expected, "dep_mask_o follows the writes");
    for (int c = 0; c < NUM_CH; c += 3) begin
      for (int w = 0; w < CHANNEL_WORDS; w++) begin
        word = '0;
        for (int b = 0; b < 32; b++) begin
          if (32 * w + b < NUM_CH) word[b] = expected[c][32*w+b];
        end
        read_expect(DEP_MASK + 16'(16 * c + 4 * w), word, OKAY, "DEP_MASK read back");
      end
    end
    if (CHANNEL_WORDS < 4) begin
      write_expect(DEP_MASK + 16'(4 * CHANNEL_WORDS), 1, SLVERR, "DEP_MASK word past NUM_CH");
    end
    rc.active = 1'b1;
    write_expect(DEP_MASK, 32'hFFFF_FFFF, SLVERR, "DEP_MASK write while ACTIVE");
    read_expect(DEP_MASK, 32'(expected[0]), OKAY, "DEP_MASK read while ACTIVE");
    check(dep_mask == expected, "masks unchanged by a write while ACTIVE");
    rc.active = 1'b0;
  endtask

  task automatic test_stuck();
    chmask_t value;
    logic [31:0] word;
    for (int n = 0; n < NUM_CH; n++) value[n] = 1'($urandom());
    stuck_in  = value;
    stuck_out = ~value;
    for (int w = 0; w < CHANNEL_WORDS; w++) begin
      word = '0;
      for (int b = 0; b < 32; b++) if (32 * w + b < NUM_CH) word[b] = value[32*w+b];
      read_expect(STUCK_IN + 16'(4 * w), word, OKAY, "STUCK_IN");
      word = '0;
      for (int b = 0; b < 32; b++) if (32 * w + b < NUM_CH) word[b] = !value[32*w+b];
      read_expect(STUCK_OUT + 16'(4 * w), word, OKAY, "STUCK_OUT");
    end
  endtask

  task automatic pulse_event(input rc_evt_t value);
    @(negedge clk);
    rc_evt = value;
    @(negedge clk);
    rc_evt = '0;
  endtask

  task automatic test_irq();
    logic [1:0] resp;
    rc_evt_t value;
    value = '0;
    value.done = 1'b1;
    pulse_event(value);
    read_expect(IRQ_STATUS, 32'h1, OKAY, "RECONF_DONE sets its bit");
    check(!irq, "irq low while disabled");
    write_expect(IRQ_ENABLE, 32'hFFFF_FFFF, OKAY, "IRQ_ENABLE");
    read_expect(IRQ_ENABLE, 32'h7, OKAY, "IRQ_ENABLE width");
    check(irq, "irq high when enabled");
    read_expect(STATUS, 32'h30, OKAY, "STATUS.IRQ");
    value = '0;
    value.watchdog = 1'b1;
    pulse_event(value);
    value = '0;
    value.start_stale = 1'b1;
    pulse_event(value);
    read_expect(IRQ_STATUS, 32'h7, OKAY, "watchdog and reject bits");
    write_expect(IRQ_STATUS, 32'h3, OKAY, "W1C two bits");
    read_expect(IRQ_STATUS, 32'h4, OKAY, "W1C clears only ones");
    value = '0;
    value.start_dup = 1'b1;
    pulse_event(value);
    read_expect(IRQ_STATUS, 32'h4, OKAY, "duplicate start raises nothing");
    write_expect(IRQ_STATUS, 32'h4, OKAY, "W1C reject bit");
    check(!irq, "irq low after clear");
    value = '0;
    value.start_overlap = 1'b1;
    pulse_event(value);
    read_expect(IRQ_STATUS, 32'h4, OKAY, "overlap raises the reject bit");
    write_expect(IRQ_STATUS, 32'h4, OKAY, "W1C reject bit");

    // An event in the handshake cycle of the clear must survive it
    value = '0;
    value.done = 1'b1;
    pulse_event(value);
    read_expect(IRQ_STATUS, 32'h1, OKAY, "done set earlier the race");
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = IRQ_STATUS;
    wvalid  = 1'b1;
    wdata   = 32'h1;
    wstrb   = 4'hF;
    rc_evt  = value;
    @(posedge clk);
    check(awready && wready, "clear accepted in the event cycle");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    rc_evt  = '0;
    bready  = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
    check(resp == OKAY, "racing clear answered OKAY");
    read_expect(IRQ_STATUS, 32'h1, OKAY, "new event wins over the clear");
    check(irq, "irq stays high after the race");

    // An event one cycle earlier the handshake is cleared by it
    @(negedge clk);
    rc_evt = value;
    @(negedge clk);
    rc_evt  = '0;
    awvalid = 1'b1;
    awaddr  = IRQ_STATUS;
    wvalid  = 1'b1;
    wdata   = 32'h1;
    wstrb   = 4'hF;
    @(posedge clk);
    check(awready && wready, "clear accepted the cycle after the event");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    do @(posedge clk); while (!bvalid);
    @(negedge clk);
    bready = 1'b0;
    read_expect(IRQ_STATUS, 32'h0, OKAY, "earlier event cleared");
    check(!irq, "irq low");
    write_expect(IRQ_ENABLE, 0, OKAY, "IRQ_ENABLE off");
  endtask

  // Counter model, fed from the event inputs at every edge out of reset
  longint unsigned exp_traffic[NUM_PORTS][NUM_VLS][4];
  longint unsigned exp_cause[NUM_PORTS][NUM_CAUSES];
  longint unsigned exp_switch[5];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VLS; v++) for (int k = 0; k < 4; k++) exp_traffic[p][v][k] = 0;
        for (int c = 0; c < NUM_CAUSES; c++) exp_cause[p][c] = 0;
      end
      for (int n = 0; n < 5; n++) exp_switch[n] = 0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (cnt_in[p].valid) begin
          exp_traffic[p][int'(cnt_in[p].vl)][0] += 1;
          exp_traffic[p][int'(cnt_in[p].vl)][1] += 64'(cnt_in[p].num_units);
        end
        if (cnt_out[p].valid) begin
          exp_traffic[p][int'(cnt_out[p].vl)][2] += 1;
          exp_traffic[p][int'(cnt_out[p].vl)][3] += 64'(cnt_out[p].num_units);
        end
        for (int c = 0; c < NUM_CAUSES; c++) exp_cause[p][c] += cause[p][c];
        for (int o = 0; o < NUM_PORTS; o++) exp_cause[o][CAUSE_DEAD_LINK] += dead[p][o];
      end
      exp_switch[0] += rc_evt.done;
      exp_switch[1] += rc_evt.watchdog;
      exp_switch[2] += rc_evt.start_overlap;
      exp_switch[3] += rc_evt.start_stale;
      exp_switch[4] += rc_evt.start_dup;
    end
  end

  task automatic test_counters();
    logic [31:0] data;
    logic [1:0] resp;
    logic [15:0] addr;
    int unsigned vl;
    longint unsigned old_count;
    // Every port and several causes in the same cycles, and copies left out by many inputs at one
    // output
    for (int n = 0; n < 400; n++) begin
      @(negedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        cnt_in[p]  = '0;
        cnt_out[p] = '0;
        if ($urandom_range(0, 3) != 0) begin
          vl = $urandom_range(0, NUM_VLS - 1);
          cnt_in[p].valid = 1'b1;
          cnt_in[p].vl = vl_t'(vl);
          cnt_in[p].num_units = units_t'($urandom_range(1, 65535));
        end
        if ($urandom_range(0, 3) != 0) begin
          vl = $urandom_range(0, NUM_VLS - 1);
          cnt_out[p].valid = 1'b1;
          cnt_out[p].vl = vl_t'(vl);
          cnt_out[p].num_units = units_t'($urandom_range(1, 65535));
        end
        cause[p] = cause_vec_t'($urandom()) & cause_vec_t'($urandom());
        dead[p]  = pmask_t'($urandom()) | pmask_t'($urandom());
      end
      rc_evt = rc_evt_t'($urandom());
    end
    @(negedge clk);
    cnt_in  = '0;
    cnt_out = '0;
    cause   = '0;
    dead    = '0;
    rc_evt  = '0;

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VLS; v++) begin
        for (int k = 0; k < 4; k++) begin
          addr = CNT_TRAFFIC + 16'(256 * p + 16 * v + 4 * k);
          read_expect(addr, 32'(exp_traffic[p][v][k]), OKAY, "traffic counter");
        end
      end
      for (int c = 0; c < NUM_CAUSES; c++) begin
        read_expect(CNT_CAUSE + 16'(64 * p + 4 * c), 32'(exp_cause[p][c]), OKAY, "cause counter");
      end
    end
    for (int s = 0; s < 5; s++) begin
      read_expect(CNT_RECONF_DONE + 16'(4 * s), 32'(exp_switch[s]), OKAY, "switch counter");
    end

    // A read accepted in the cycle of an increment returns the value earlier it
    addr = CNT_TRAFFIC + 16'(256 * (NUM_PORTS - 1) + 16 * (NUM_VLS - 1));
    old_count = exp_traffic[NUM_PORTS-1][NUM_VLS-1][0];
    @(negedge clk);
    arvalid = 1'b1;
    araddr = addr;
    cnt_in[NUM_PORTS-1].valid = 1'b1;
    cnt_in[NUM_PORTS-1].vl = vl_t'(NUM_VLS - 1);
    cnt_in[NUM_PORTS-1].num_units = 16'd3;
    @(posedge clk);
    check(arready, "counter read accepted in the increment cycle");
    @(negedge clk);
    arvalid = 1'b0;
    cnt_in  = '0;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
    check(resp == OKAY && data == 32'(old_count), $sformatf(
          "read in the increment cycle returns the old count (0x%08h)", data));
    check(exp_traffic[NUM_PORTS-1][NUM_VLS-1][0] == old_count + 1, "model took the increment");
    read_expect(addr, 32'(exp_traffic[NUM_PORTS-1][NUM_VLS-1][0]), OKAY, "count after the race");
    read_expect(addr + 4, 32'(exp_traffic[NUM_PORTS-1][NUM_VLS-1][1]), OKAY, "units after race");
  endtask

  task automatic test_counter_wrap();
    logic [15:0] addr;
    // Drive the units counter of port 0, VL 0 past 2^32
    for (int n = 0; n < 65540; n++) begin
      @(negedge clk);
      cnt_in[0].valid = 1'b1;
      cnt_in[0].vl = '0;
      cnt_in[0].num_units = 16'hFFFF;
    end
    @(negedge clk);
    cnt_in = '0;
    addr   = CNT_TRAFFIC + 16'd4;
    check(exp_traffic[0][0][1] > 64'hFFFF_FFFF, "units total passed 2^32");
    read_expect(addr, 32'(exp_traffic[0][0][1]), OKAY, "units counter wraps modulo 2^32");
  endtask

  // Random accesses to the configuration block against a model of its registers
  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    int unsigned low;
    int unsigned high;
  } rw_reg_t;

  task automatic test_random_access(input int unsigned operations);
    rw_reg_t regs[$];
    logic [31:0] model[logic [15:0]];
    rw_reg_t target;
    logic [15:0] addr;
    logic [31:0] value;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] resp;
    logic [1:0] expected;
    int unsigned pick;

    regs.push_back('{PORT_EN, port_mask(), 0, 32'hFFFF_FFFF});
    regs.push_back('{FAULTY, port_mask(), 0, 32'hFFFF_FFFF});
    regs.push_back('{MTU, 32'h1FFF, 256, 4096});
    regs.push_back('{ACTIVE_VLS, 32'hF, 1, NUM_VLS});
    regs.push_back('{ADAPTIVE_VLS, vl_mask(), 0, 32'hFFFF_FFFF});
    regs.push_back('{RESERVE, 32'hFFFF, 0, 32'hFFFF_FFFF});
    regs.push_back('{VL_CAP, 32'hFFFF, 0, 32'hFFFF_FFFF});
    regs.push_back('{BACKLOG, 32'h07FF_000F, 0, 32'hFFFF_FFFF});
    regs.push_back('{HOQ_LIMIT, 32'hFFFF, 0, 32'hFFFF_FFFF});
    regs.push_back('{WDOG_LIMIT, 32'hFFFF_FFFF, 0, 32'hFFFF_FFFF});
    regs.push_back('{VL_HIGH, vl_mask(), 0, 32'hFFFF_FFFF});
    regs.push_back('{HIGH_LIMIT, 32'hFF, 0, 32'hFFFF_FFFF});
    regs.push_back('{IRQ_ENABLE, 32'h7, 0, 32'hFFFF_FFFF});
    for (int vl = 0; vl < NUM_VLS; vl++) begin
      regs.push_back('{VL_WEIGHT + 16'(4 * vl), 32'hFF, 0, 32'hFFFF_FFFF});
    end

    foreach (regs[n]) begin
      value = (regs[n].low > 0) ? regs[n].low : 0;
      write_expect(regs[n].addr, value, OKAY, "random test start value");
      model[regs[n].addr] = value;
    end

    for (int n = 0; n < operations; n++) begin
      target = regs[$urandom_range(0, regs.size()-1)];
      pick   = $urandom_range(0, 9);
      addr   = target.addr;
      if (pick == 0) addr = target.addr + 16'($urandom_range(1, 3));
      if (pick == 1) addr = 16'h2000 + 16'($urandom_range(0, 255) * 4);
      value = $urandom();
      if ($urandom_range(0, 1) == 0 && target.high != 32'hFFFF_FFFF) begin
        value = value % (target.high + 1);
      end
      strb = ($urandom_range(0, 7) == 0) ? 4'($urandom()) : 4'hF;

      if ($urandom_range(0, 1) == 0) begin
        axi_write(addr, value, strb, resp);
        expected = OKAY;
        if (addr != target.addr || strb != 4'hF) expected = SLVERR;
        else if (value < target.low || value > target.high) expected = SLVERR;
        check(resp == expected, $sformatf(
              "random write 0x%04h=0x%08h strb %h: resp %0d, expected %0d",
              addr,
              value,
              strb,
              resp,
              expected
              ));
        if (expected == OKAY) model[addr] = value & target.mask;
      end else begin
        axi_read(addr, data, resp);
        if (addr == target.addr) begin
          check(resp == OKAY && data == model[addr], $sformatf(
                "random read 0x%04h: 0x%08h, expected 0x%08h", addr, data, model[addr]));
        end else begin
          check(resp == SLVERR && data == 0, $sformatf("random read 0x%04h refused", addr));
        end
      end
    end

    check(
        32'(cfg.port_en) == model[PORT_EN] && 32'(cfg.mtu) == model[MTU] &&
          32'(cfg.active_vls) == model[ACTIVE_VLS] && cfg.wdog_limit == model[WDOG_LIMIT],
        "cfg_o agrees with the model after the random accesses");
    write_expect(IRQ_ENABLE, 0, OKAY, "interrupts off");
  endtask

  // A second request waits while the first response is held back
  task automatic test_back_to_back();
    int unsigned stalled = 0;
    logic [31:0] data;
    bit read_taken;
    bit write_taken;
    write_expect(HIGH_LIMIT, 32'h21, OKAY, "HIGH_LIMIT");
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = ID;
    @(posedge clk);
    check(arready, "first read taken");
    @(negedge clk);
    araddr  = HIGH_LIMIT;
    awvalid = 1'b1;
    awaddr  = HIGH_LIMIT;
    wvalid  = 1'b1;
    wdata   = 32'h22;
    wstrb   = 4'hF;
    @(posedge clk);
    check(awready && wready, "first write taken");
    @(negedge clk);
    wdata = 32'h23;
    repeat (6) begin
      @(posedge clk);
      if (arready || awready || wready) stalled++;
    end
    check(stalled == 0, "no second request taken while both responses are held");
    check(rvalid && rdata == 32'h4744_5357 && bvalid && bresp == OKAY, "first responses held");
    @(negedge clk);
    rready = 1'b1;
    bready = 1'b1;
    @(posedge clk);
    @(negedge clk);
    rready = 1'b0;
    bready = 1'b0;
    while (arvalid || awvalid) begin
      @(posedge clk);
      read_taken  = arvalid && arready;
      write_taken = awvalid && awready && wready;
      @(negedge clk);
      if (read_taken) arvalid = 1'b0;
      if (write_taken) begin
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
    end
    rready = 1'b1;
    bready = 1'b1;
    read_taken = 0;
    write_taken = 0;
    while (!(read_taken && write_taken)) begin
      @(posedge clk);
      if (rvalid) begin
        read_taken = 1;
        data = rdata;
      end
      if (bvalid) write_taken = 1;
    end
    check(data == 32'h22, $sformatf("second read sees the first write (0x%08h)", data));
    @(negedge clk);
    rready = 1'b0;
    bready = 1'b0;
    read_expect(HIGH_LIMIT, 32'h23, OKAY, "second write applied once");
  endtask

  // Address and data that arrive in different cycles are taken together once both are valid
  task automatic test_split_write(input bit address_first);
    logic [31:0] value;
    bit early_handshake = 0;
    value = address_first ? 32'h0000_0123 : 32'h0000_0456;
    @(negedge clk);
    if (address_first) begin
      awvalid = 1'b1;
      awaddr  = HOQ_LIMIT;
    end else begin
      wvalid = 1'b1;
      wdata  = value;
      wstrb  = 4'hF;
    end
    repeat (3) begin
      @(posedge clk);
      if (awready || wready) early_handshake = 1;
    end
    check(!early_handshake, "no handshake with only one of address and data");
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = HOQ_LIMIT;
    wvalid  = 1'b1;
    wdata   = value;
    wstrb   = 4'hF;
    @(posedge clk);
    check(awready && wready, "address and data taken together");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == OKAY, "split write answered OKAY");
    @(negedge clk);
    bready = 1'b0;
    read_expect(HOQ_LIMIT, value, OKAY, "split write took effect");
  endtask

  task automatic test_same_cycle_read_write();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    old_value = 32'h0000_0003 & port_mask();
    new_value = 32'h0000_000C & port_mask();
    write_expect(PORT_EN, old_value, OKAY, "PORT_EN earlier the race");
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = PORT_EN;
    wvalid  = 1'b1;
    wdata   = new_value;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = PORT_EN;
    @(posedge clk);
    check(awready && wready && arready, "read and write accepted in one cycle");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    fork
      begin
        do @(posedge clk); while (!bvalid);
        check(bresp == OKAY, "racing write OKAY");
      end
      begin
        do @(posedge clk); while (!rvalid);
        data = rdata;
        check(rresp == OKAY && data == old_value, $sformatf(
              "racing read returns the old value (0x%08h)", data));
      end
    join
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    read_expect(PORT_EN, new_value, OKAY, "later read returns the new value");
  endtask

  task automatic tbl_go(input int table_sel, input int index, input bit write, input bit shadow,
                        input logic [1:0] expected, input string what);
    write_expect(TBL_CTRL,
                 TBL_GO | (write ? TBL_WRITE : 0) | (shadow ? TBL_SHADOW : 0) |
                 (32'(table_sel) << TBL_TABLE_SHIFT) | 32'(index),
                 expected, what);
  endtask

  task automatic test_table();
    logic [1:0] resp;
    int unsigned earlier;
    bit done;

    // Held until the sweep ends
    write_expect(TBL_DATA, 32'h1234_5671, OKAY, "TBL_DATA");
    earlier = tbl_requests;
    done = 0;
    fork
      begin
        tbl_go(0, 5, 1, 0, OKAY, "UC write held in the sweep");
        done = 1;
      end
      begin
        repeat (30) @(posedge clk);
        check(!done && tbl_requests == earlier, "no table access and no response in the sweep");
        read_expect(STATUS, 32'h28, OKAY, "STATUS.TBL_BUSY while held");
        @(negedge clk);
        init_done = 1'b1;
      end
    join
    check(
        tbl_requests == earlier + 1 && last_tbl.write && last_tbl.shadow &&
          last_tbl.table_sel == TBL_UC && last_tbl.index == 5 && last_tbl.data == 32'h1234_5671,
        "UC write issued with its fields");
    check(route_mem[0][1][5] == 32'h1234_5671, "UC write reached the shadow bank");

    // Read back through the shadow bank
    write_expect(TBL_DATA, 0, OKAY, "TBL_DATA cleared");
    tbl_go(0, 5, 0, 1, OKAY, "UC read of the shadow bank");
    wait_table_idle();
    read_expect(TBL_DATA, 32'h1234_5671, OKAY, "UC read data");
    tbl_go(0, 5, 0, 0, OKAY, "UC read of the current bank");
    wait_table_idle();
    read_expect(TBL_DATA, 0, OKAY, "current bank untouched");

    // Refusals while a read is outstanding
    route_stall = 1;
    write_expect(TBL_DATA, 32'h0000_0033, OKAY, "MC data");
    tbl_go(1, 3, 1, 0, OKAY, "MC write");
    tbl_go(1, 3, 0, 1, OKAY, "MC read");
    tbl_go(1, 3, 0, 1, SLVERR, "table access while busy");
    write_expect(TBL_DATA, 1, SLVERR, "TBL_DATA write while busy");
    write_expect(BANK_SWAP, 1, SLVERR, "BANK_SWAP while a table read is busy");
    read_expect(TBL_CTRL, TBL_GO | TBL_SHADOW | (1 << TBL_TABLE_SHIFT) | 3, OKAY,
                "TBL_CTRL shows busy");
    route_stall = 0;
    wait_table_idle();
    read_expect(TBL_DATA, 32'h33, OKAY, "MC read data");

    // Index and table checks
    if (MC_GROUPS < 4096) tbl_go(1, MC_GROUPS, 1, 0, SLVERR, "MC index past MC_GROUPS");
    tbl_go(2, 16 * NUM_PORTS, 1, 0, SLVERR, "SL-to-VL index past the ports");
    tbl_go(3, 0, 0, 0, SLVERR, "reserved table");

    // SL-to-VL maps held here
    write_expect(TBL_DATA, NUM_VLS - 1, OKAY, "SL-to-VL data");
    tbl_go(2, (NUM_PORTS - 1) * 16 + 3, 1, 0, OKAY, "SL-to-VL write");
    check(sl2vl[1][NUM_PORTS-1][3] == vl_t'(NUM_VLS - 1) && sl2vl[0][NUM_PORTS-1][3] == 0,
          "SL-to-VL write to the shadow bank");
    tbl_go(2, (NUM_PORTS - 1) * 16 + 3, 0, 1, OKAY, "SL-to-VL read shadow");
    read_expect(TBL_DATA, NUM_VLS - 1, OKAY, "SL-to-VL shadow data");
    tbl_go(2, (NUM_PORTS - 1) * 16 + 3, 0, 0, OKAY, "SL-to-VL read current");
    read_expect(TBL_DATA, 0, OKAY, "SL-to-VL current data");
    if (NUM_VLS < 8) begin
      write_expect(TBL_DATA, NUM_VLS, OKAY, "SL-to-VL data past NUM_VLS");
      tbl_go(2, 0, 1, 0, SLVERR, "SL-to-VL write of a VL past NUM_VLS");
    end
    earlier = tbl_requests;
    rc.cur_bank = 1'b1;
    write_expect(TBL_DATA, 1, OKAY, "SL-to-VL data");
    tbl_go(2, 2, 1, 0, OKAY, "SL-to-VL write with bank 1 current");
    check(sl2vl[0][0][2] == 1 && sl2vl[1][0][2] == 0, "SL-to-VL write follows the shadow bank");
    check(tbl_requests == earlier, "SL-to-VL accesses stay in csr");
    rc.cur_bank = 1'b0;

    // Writes refused while ACTIVE, reads allowed
    rc.active = 1'b1;
    earlier = tbl_requests;
    write_expect(TBL_DATA, 32'hABC9, OKAY, "TBL_DATA while ACTIVE");
    tbl_go(0, 9, 1, 0, SLVERR, "UC write while ACTIVE");
    tbl_go(2, 0, 1, 0, SLVERR, "SL-to-VL write while ACTIVE");
    check(tbl_requests == earlier && route_mem[0][1][9] == 0, "no write reached route");
    check(sl2vl[1][0][0] == 0, "SL-to-VL unchanged while ACTIVE");
    tbl_go(0, 5, 0, 1, OKAY, "UC read while ACTIVE");
    wait_table_idle();
    read_expect(TBL_DATA, 32'h1234_5671, OKAY, "UC read while ACTIVE");
    rc.active = 1'b0;

    // A held write that finds the switch ACTIVE at the end of the sweep is refused
    init_done = 1'b0;
    earlier   = tbl_requests;
    write_expect(TBL_DATA, 32'h77, OKAY, "TBL_DATA");
    fork
      tbl_go(0, 11, 1, 0, SLVERR, "held write refused when ACTIVE at issue");
      begin
        repeat (10) @(posedge clk);
        @(negedge clk);
        rc.active = 1'b1;
        @(negedge clk);
        init_done = 1'b1;
      end
    join
    check(tbl_requests == earlier && route_mem[0][1][11] == 0, "held write did not reach route");
    rc.active = 1'b0;
    check(!tbl_in_sweep && !tbl_write_active, "no table access in the sweep or write while ACTIVE");
  endtask

  // Reset in mid-operation: a read response and a held table write are pending
  task automatic test_reset_mid_operation();
    @(negedge clk);
    init_done = 1'b0;
    arvalid = 1'b1;
    araddr = ID;
    @(posedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    repeat (4) @(negedge clk);
    check(rvalid, "read response waiting earlier reset");
    rst_n = 1'b0;
    #1;
    check(!rvalid && !awready && !arready, "reset drops the response and the readies at once");
    repeat (3) @(negedge clk);
    test_reset(32'h1);
    read_expect(MTU, 4096, OKAY, "MTU back to its reset value");
    read_expect(IRQ_STATUS, 0, OKAY, "IRQ_STATUS back to zero");
    read_expect(CNT_TRAFFIC + 4, 0, OKAY, "counters back to zero");
    check(sl2vl == '0, "SL-to-VL maps back to zero");
  endtask

  initial begin
    #1 rst_n = 1'b0;
    test_reset(32'h5);
    test_reset_values();
    test_read_write();
    test_errors();
    test_status();
    test_start_swap();
    test_epoch_set();
    test_dep_masks();
    test_stuck();
    test_irq();
    test_counters();
    test_counter_wrap();
    test_random_access(400);
    test_back_to_back();
    test_split_write(1);
    test_split_write(0);
    test_same_cycle_read_write();
    test_table();
    test_reset_mid_operation();
    repeat (5) @(posedge clk);
    if (errors != 0) begin
      $fatal(1, "csr: %0d of %0d checks failed", errors, errors + checks);
    end
    $display("csr: %0d checks passed", checks);
    $finish;
  end

endmodule
