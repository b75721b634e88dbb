// AXI4-Lite requests and the firmware model that drives the register map

class gd_axi_req;
  bit          write;
  logic [15:0] addr;
  logic [31:0] data;
  logic [ 1:0] resp;
endclass

class gd_firmware;
  mailbox #(gd_axi_req) requests;
  mailbox #(gd_axi_req) responses;
  gd_model              model;
  gd_scoreboard         sb;
  event                 tick;
  bit                   irq;
  int unsigned          cur_epoch;
  bit                   cur_bank;
  int unsigned          accesses;

  function new(gd_model model_i, gd_scoreboard sb_i);
    requests = new();
    responses = new();
    model = model_i;
    sb = sb_i;
    cur_epoch = 0;
    cur_bank = 0;
    accesses = 0;
  endfunction

  task wait_cycles(int unsigned n);
    repeat (n) @(tick);
  endtask

  task access(bit write, logic [15:0] addr, inout logic [31:0] data, output logic [1:0] resp);
    gd_axi_req r;
    r = new();
    r.write = write;
    r.addr = addr;
    r.data = data;
    requests.put(r);
    responses.get(r);
    data = r.data;
    resp = r.resp;
    accesses++;
  endtask

  task write(logic [15:0] addr, logic [31:0] data, logic [1:0] want = 2'b00);
    logic [1:0] resp;
    access(1, addr, data, resp);
    gd_log::check(resp == want, $sformatf("write %h = %h answered %0d, expected %0d", addr, data,
                                          resp, want));
  endtask

  task read(logic [15:0] addr, output logic [31:0] data, input logic [1:0] want = 2'b00);
    logic [1:0] resp;
    data = '0;
    access(0, addr, data, resp);
    gd_log::check(resp == want, $sformatf("read %h answered %0d, expected %0d", addr, resp,
                                          want));
  endtask

  // Table port: image into TBL_DATA, then TBL_CTRL with GO
  task table_write(tbl_e which, int unsigned index, logic [31:0] data,
                   logic [1:0] want = 2'b00);
    write(REG_TBL_DATA, data);
    write(REG_TBL_CTRL, tbl_ctrl(which, index, 1'b1, 1'b1), want);
  endtask

  task table_read(tbl_e which, bit shadow, int unsigned index, output logic [31:0] data);
    logic [31:0] ctrl;
    int unsigned polls;
    write(REG_TBL_CTRL, tbl_ctrl(which, index, 1'b0, shadow));
    polls = 0;
    do begin
      read(REG_TBL_CTRL, ctrl);
      polls++;
    end while (ctrl[TBL_CTRL_GO] && polls < 1000);
    gd_log::check(!ctrl[TBL_CTRL_GO], "table read never finished");
    read(REG_TBL_DATA, data);
  endtask

  task wait_init();
    logic [31:0] s;
    int unsigned polls;
    polls = 0;
    do begin
      read(REG_STATUS, s);
      polls++;
    end while (!s[STATUS_INIT_DONE] && polls < 100000);
    gd_log::check(s[STATUS_INIT_DONE], "initialization sweep never ended");
  endtask

  // Load function fn into the shadow bank: unicast, multicast, SL-to-VL
  task load_function(int unsigned fn);
    gd_route_fn f;
    f = model.fns[fn];
    for (int d = 0; d < f.num_dst; d++) table_write(TBL_UC, d, f.uc_image(d));
    for (int g = 0; g < f.num_groups; g++) table_write(TBL_MC, g, 32'(f.mc_mask[g]));
    for (int o = 0; o < NUM_PORTS; o++)
      for (int s = 0; s < NUM_SLS; s++) table_write(TBL_SL2VL, o * NUM_SLS + s, f.sl2vl[o][s]);
  endtask

  task load_masks(int unsigned fn);
    chmask_t masks[NUM_CH];
    model.dep_masks(fn, masks);
    for (int c = 0; c < NUM_CH; c++)
      for (int w = 0; w < (NUM_CH + 31) / 32; w++)
        write(dep_mask_addr(c, w), 32'(masks[c] >> (32 * w)));
  endtask

  task set_config(int unsigned mtu, int unsigned active_vls, int unsigned reserve,
                  int unsigned vl_cap);
    write(REG_MTU, mtu);
    write(REG_ACTIVE_VLS, active_vls);
    write(REG_RESERVE, reserve);
    write(REG_VL_CAP, vl_cap);
    model.mtu = mtu;
    model.active_vls = active_vls;
  endtask

  // Bring-up: wait for the sweep, load function 0, swap it in, enable the ports
  task bring_up(pmask_t ports);
    wait_init();
    write(REG_IRQ_ENABLE, IRQ_ALL);
    load_function(0);
    write(REG_BANK_SWAP, 1);
    cur_bank = ~cur_bank;
    check_state();
    write(REG_PORT_EN, 32'(ports));
  endtask

  task enable_ports(pmask_t ports);
    write(REG_PORT_EN, 32'(ports));
  endtask

  // Reconfiguration to the next function: tables and masks, then the start
  task prepare_reconf();
    load_function(cur_epoch + 1);
    load_masks(cur_epoch);
  endtask

  task start_reconf();
    write(REG_RECONF_START, cur_epoch + 1);
  endtask

  // Wait for RECONF_DONE, clear it, and follow the epoch
  task wait_done(int unsigned limit, output bit done);
    logic [31:0] s;
    int unsigned n;
    done = 0;
    n = 0;
    while (!done && n < limit) begin
      if (irq) begin
        read(REG_IRQ_STATUS, s);
        gd_log::check(s[IRQ_WATCHDOG] == 0 && s[IRQ_RECONF_REJECT] == 0, $sformatf(
                      "unexpected interrupt events %h", s));
        if (s[IRQ_RECONF_DONE]) begin
          write(REG_IRQ_STATUS, 32'(1) << IRQ_RECONF_DONE);
          done = 1;
        end else if (s != 0) begin
          write(REG_IRQ_STATUS, s);
        end
      end
      @(tick);
      n++;
    end
    if (done) begin
      cur_epoch++;
      cur_bank = ~cur_bank;
      check_state();
    end
  endtask

  // STATUS and EPOCH agree with the model while IDLE
  task check_state();
    logic [31:0] s;
    logic [31:0] e;
    read(REG_STATUS, s);
    read(REG_EPOCH, e);
    gd_log::check(!s[STATUS_ACTIVE] && s[STATUS_CUR_BANK] == cur_bank, $sformatf(
                  "STATUS %h, expected IDLE with bank %0d", s, cur_bank));
    gd_log::check(e[7:0] == cur_epoch[7:0], $sformatf("EPOCH %h, expected current %0d", e,
                                                      cur_epoch));
  endtask

  task read_cause(int unsigned port, cause_e cause, output logic [31:0] count);
    read(cause_addr(port, cause), count);
  endtask
endclass
