// Register offsets and fields of the register map, as the firmware model uses them

localparam logic [15:0] REG_ID = 16'h0000;
localparam logic [15:0] REG_VERSION = 16'h0004;
localparam logic [15:0] REG_BUILD = 16'h0008;
localparam logic [15:0] REG_BUILD_TABLES = 16'h000C;
localparam logic [15:0] REG_STATUS = 16'h0010;
localparam logic [15:0] REG_LINK_UP = 16'h0014;
localparam logic [15:0] REG_EPOCH = 16'h0018;
localparam logic [15:0] REG_RECONF_START = 16'h0020;
localparam logic [15:0] REG_BANK_SWAP = 16'h0024;
localparam logic [15:0] REG_PORT_EN = 16'h0100;
localparam logic [15:0] REG_FAULTY = 16'h0104;
localparam logic [15:0] REG_MTU = 16'h0108;
localparam logic [15:0] REG_ACTIVE_VLS = 16'h010C;
localparam logic [15:0] REG_ADAPTIVE_VLS = 16'h0110;
localparam logic [15:0] REG_RESERVE = 16'h0114;
localparam logic [15:0] REG_VL_CAP = 16'h0118;
localparam logic [15:0] REG_BACKLOG = 16'h011C;
localparam logic [15:0] REG_HOQ_LIMIT = 16'h0120;
localparam logic [15:0] REG_WDOG_LIMIT = 16'h0124;
localparam logic [15:0] REG_IRQ_STATUS = 16'h0200;
localparam logic [15:0] REG_IRQ_ENABLE = 16'h0204;
localparam logic [15:0] REG_TBL_CTRL = 16'h0300;
localparam logic [15:0] REG_TBL_DATA = 16'h0304;
localparam logic [15:0] REG_CNT_RECONF_DONE = 16'h0400;
localparam logic [15:0] REG_CNT_START_OVERLAP = 16'h0408;
localparam logic [15:0] REG_CNT_START_STALE = 16'h040C;
localparam logic [15:0] REG_CNT_START_DUP = 16'h0410;

localparam logic [31:0] ID_VALUE = 32'h4744_5357;

localparam int unsigned STATUS_INIT_DONE = 0;
localparam int unsigned STATUS_ACTIVE = 1;
localparam int unsigned STATUS_CUR_BANK = 2;

localparam int unsigned IRQ_RECONF_DONE = 0;
localparam int unsigned IRQ_WATCHDOG = 1;
localparam int unsigned IRQ_RECONF_REJECT = 2;
localparam logic [31:0] IRQ_ALL = 32'h7;

localparam int unsigned TBL_CTRL_GO = 31;

// BACKLOG fields and their reset values
localparam int unsigned BACKLOG_FLITS_RESET = 10;
localparam int unsigned BACKLOG_BYTES_RESET = 768;

function automatic logic [31:0] backlog_caps(int unsigned flits, int unsigned bytes);
  logic [31:0] w;
  w = '0;
  w[3:0] = 4'(flits);
  w[26:16] = 11'(bytes);
  return w;
endfunction

function automatic logic [31:0] tbl_ctrl(tbl_e which, int unsigned index, bit write, bit shadow);
  logic [31:0] w;
  w = '0;
  w[11:0] = 12'(index);
  w[17:16] = 2'(which);
  w[20] = shadow;
  w[24] = write;
  w[TBL_CTRL_GO] = 1'b1;
  return w;
endfunction

function automatic logic [15:0] dep_mask_addr(int unsigned channel, int unsigned word);
  return 16'h1000 + 16'(channel * 16 + word * 4);
endfunction

function automatic logic [15:0] cause_addr(int unsigned port, cause_e cause);
  return 16'h6000 + 16'(port * 64 + int'(cause) * 4);
endfunction

function automatic logic [15:0] traffic_addr(int unsigned port, int unsigned vl, int unsigned which);
  return 16'h4000 + 16'(port * 256 + vl * 16 + which * 4);
endfunction
