// Register offsets and fields used by the firmware model

localparam logic [15:0] REG_ID = 16'h0000;
localparam logic [15:0] REG_STATUS = 16'h0004;
localparam logic [15:0] REG_PORT_EN = 16'h0010;
localparam logic [15:0] REG_MTU = 16'h0020;
localparam logic [15:0] REG_ACTIVE_VLS = 16'h0024;
localparam logic [15:0] REG_RESERVE = 16'h0028;
localparam logic [15:0] REG_VL_CAP = 16'h002c;
localparam logic [15:0] REG_RECONF_START = 16'h0040;
localparam logic [15:0] REG_BANK_SWAP = 16'h0044;
localparam logic [15:0] REG_IRQ_STATUS = 16'h0050;
localparam logic [15:0] REG_IRQ_ENABLE = 16'h0054;
localparam logic [15:0] REG_TBL_INDEX = 16'h0060;
localparam logic [15:0] REG_TBL_DATA = 16'h0064;
localparam logic [15:0] REG_TBL_CMD = 16'h0068;

localparam int unsigned STATUS_INIT_DONE = 0;
localparam int unsigned IRQ_RECONF_DONE = 0;
localparam logic [31:0] IRQ_ALL = 32'h1;

function automatic logic [31:0] tbl_cmd(tbl_e which, bit write, bit shadow);
  return {28'd0, shadow, write, 2'(which)};
endfunction

function automatic logic [15:0] dep_mask_addr(int unsigned channel, int unsigned word);
  return 16'h1000 + 16'(channel * 16 + word * 4);
endfunction

function automatic logic [15:0] cause_addr(int unsigned port, cause_e cause);
  return 16'h2000 + 16'(port * 64 + int'(cause) * 4);
endfunction
