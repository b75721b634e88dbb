// Register map of the csr block: byte offsets, array strides and field positions

package gd_csr_pkg;

  import gd_pkg::*;

  localparam int unsigned MAP_ADDR_W = 16;

  typedef logic [MAP_ADDR_W-1:0] reg_addr_t;

  // Identification
  localparam logic [31:0] ID_VALUE = 32'h4744_5357;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Global block
  localparam reg_addr_t REG_ID = 16'h0000;
  localparam reg_addr_t REG_VERSION = 16'h0004;
  localparam reg_addr_t REG_BUILD = 16'h0008;
  localparam reg_addr_t REG_BUILD_TABLES = 16'h000C;
  localparam reg_addr_t REG_STATUS = 16'h0010;
  localparam reg_addr_t REG_LINK_UP = 16'h0014;
  localparam reg_addr_t REG_EPOCH = 16'h0018;
  localparam reg_addr_t REG_RECONF_START = 16'h0020;
  localparam reg_addr_t REG_BANK_SWAP = 16'h0024;

  // Configuration block
  localparam reg_addr_t REG_PORT_EN = 16'h0100;
  localparam reg_addr_t REG_FAULTY = 16'h0104;
  localparam reg_addr_t REG_MTU = 16'h0108;
  localparam reg_addr_t REG_ACTIVE_VLS = 16'h010C;
  localparam reg_addr_t REG_ADAPTIVE_VLS = 16'h0110;
  localparam reg_addr_t REG_RESERVE = 16'h0114;
  localparam reg_addr_t REG_VL_CAP = 16'h0118;
  localparam reg_addr_t REG_BACKLOG = 16'h011C;
  localparam reg_addr_t REG_HOQ_LIMIT = 16'h0120;
  localparam reg_addr_t REG_WDOG_LIMIT = 16'h0124;
  localparam reg_addr_t REG_VL_HIGH = 16'h0128;
  localparam reg_addr_t REG_HIGH_LIMIT = 16'h012C;
  localparam reg_addr_t REG_VL_WEIGHT = 16'h0140;
  localparam int unsigned VL_WEIGHT_STRIDE = 4;

  // Interrupt block
  localparam reg_addr_t REG_IRQ_STATUS = 16'h0200;
  localparam reg_addr_t REG_IRQ_ENABLE = 16'h0204;

  // Indirect table port
  localparam reg_addr_t REG_TBL_CTRL = 16'h0300;
  localparam reg_addr_t REG_TBL_DATA = 16'h0304;

  // Switch-level event counters
  localparam reg_addr_t REG_CNT_RECONF_DONE = 16'h0400;
  localparam reg_addr_t REG_CNT_WATCHDOG = 16'h0404;
  localparam reg_addr_t REG_CNT_START_OVERLAP = 16'h0408;
  localparam reg_addr_t REG_CNT_START_STALE = 16'h040C;
  localparam reg_addr_t REG_CNT_START_DUP = 16'h0410;

  // Watchdog stuck vectors, one word per 32 channels
  localparam reg_addr_t REG_STUCK_IN = 16'h0800;
  localparam reg_addr_t REG_STUCK_OUT = 16'h0880;
  localparam int unsigned STUCK_STRIDE = 4;

  // Dependency masks, one row of up to 128 bits per output channel
  localparam reg_addr_t REG_DEP_MASK = 16'h1000;
  localparam int unsigned DEP_MASK_CH_STRIDE = 16;
  localparam int unsigned DEP_MASK_WORD_STRIDE = 4;

  // Traffic counters per port and VL
  localparam reg_addr_t REG_CNT_TRAFFIC = 16'h4000;
  localparam int unsigned CNT_TRAFFIC_PORT_STRIDE = 256;
  localparam int unsigned CNT_TRAFFIC_VL_STRIDE = 16;
  localparam int unsigned CNT_PKTS_IN = 0;
  localparam int unsigned CNT_UNITS_IN = 4;
  localparam int unsigned CNT_PKTS_OUT = 8;
  localparam int unsigned CNT_UNITS_OUT = 12;

  // Drop and error counters per port and cause
  localparam reg_addr_t REG_CNT_CAUSE = 16'h6000;
  localparam int unsigned CNT_CAUSE_PORT_STRIDE = 64;
  localparam int unsigned CNT_CAUSE_STRIDE = 4;

  // STATUS fields
  localparam int unsigned STATUS_INIT_DONE_LSB = 0;
  localparam int unsigned STATUS_INIT_DONE_WIDTH = 1;
  localparam int unsigned STATUS_ACTIVE_LSB = 1;
  localparam int unsigned STATUS_ACTIVE_WIDTH = 1;
  localparam int unsigned STATUS_CUR_BANK_LSB = 2;
  localparam int unsigned STATUS_CUR_BANK_WIDTH = 1;
  localparam int unsigned STATUS_TBL_BUSY_LSB = 3;
  localparam int unsigned STATUS_TBL_BUSY_WIDTH = 1;
  localparam int unsigned STATUS_IRQ_LSB = 4;
  localparam int unsigned STATUS_IRQ_WIDTH = 1;
  localparam int unsigned STATUS_EMPTY_LSB = 5;
  localparam int unsigned STATUS_EMPTY_WIDTH = 1;

  // BUILD fields
  localparam int unsigned BUILD_PORTS_LSB = 0;
  localparam int unsigned BUILD_PORTS_WIDTH = 8;
  localparam int unsigned BUILD_VLS_LSB = 8;
  localparam int unsigned BUILD_VLS_WIDTH = 8;
  localparam int unsigned BUILD_FLIT_BYTES_LSB = 16;
  localparam int unsigned BUILD_FLIT_BYTES_WIDTH = 8;
  localparam int unsigned BUILD_CELLS_DIV16_LSB = 24;
  localparam int unsigned BUILD_CELLS_DIV16_WIDTH = 8;
  localparam int unsigned BUILD_TABLES_UC_LSB = 0;
  localparam int unsigned BUILD_TABLES_UC_WIDTH = 16;
  localparam int unsigned BUILD_TABLES_MC_LSB = 16;
  localparam int unsigned BUILD_TABLES_MC_WIDTH = 16;

  // EPOCH fields
  localparam int unsigned EPOCH_CUR_LSB = 0;
  localparam int unsigned EPOCH_CUR_WIDTH = 8;
  localparam int unsigned EPOCH_TARGET_LSB = 8;
  localparam int unsigned EPOCH_TARGET_WIDTH = 8;

  // RECONF_START fields
  localparam int unsigned RECONF_START_EPOCH_LSB = 0;
  localparam int unsigned RECONF_START_EPOCH_WIDTH = 8;

  // BACKLOG fields
  localparam int unsigned BACKLOG_FLITS_LSB = 0;
  localparam int unsigned BACKLOG_FLITS_WIDTH = 4;
  localparam int unsigned BACKLOG_BYTES_LSB = 16;
  localparam int unsigned BACKLOG_BYTES_WIDTH = 11;

  // Interrupt bits, shared by IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_RECONF_DONE_LSB = 0;
  localparam int unsigned IRQ_RECONF_DONE_WIDTH = 1;
  localparam int unsigned IRQ_WATCHDOG_LSB = 1;
  localparam int unsigned IRQ_WATCHDOG_WIDTH = 1;
  localparam int unsigned IRQ_RECONF_REJECT_LSB = 2;
  localparam int unsigned IRQ_RECONF_REJECT_WIDTH = 1;
  localparam int unsigned NUM_IRQS = 3;

  // TBL_CTRL fields
  localparam int unsigned TBL_CTRL_INDEX_LSB = 0;
  localparam int unsigned TBL_CTRL_INDEX_WIDTH = 12;
  localparam int unsigned TBL_CTRL_TABLE_LSB = 16;
  localparam int unsigned TBL_CTRL_TABLE_WIDTH = 2;
  localparam int unsigned TBL_CTRL_SHADOW_LSB = 20;
  localparam int unsigned TBL_CTRL_SHADOW_WIDTH = 1;
  localparam int unsigned TBL_CTRL_WRITE_LSB = 24;
  localparam int unsigned TBL_CTRL_WRITE_WIDTH = 1;
  localparam int unsigned TBL_CTRL_GO_LSB = 31;
  localparam int unsigned TBL_CTRL_GO_WIDTH = 1;

  // SL-to-VL entries through the table port
  localparam int unsigned SL2VL_INDEX_SL_LSB = 0;
  localparam int unsigned SL2VL_INDEX_SL_WIDTH = 4;
  localparam int unsigned SL2VL_INDEX_PORT_LSB = 4;
  localparam int unsigned SL2VL_INDEX_PORT_WIDTH = 4;
  localparam int unsigned SL2VL_DATA_VL_LSB = 0;
  localparam int unsigned SL2VL_DATA_VL_WIDTH = 3;

  // Sizes of the arrays in the map
  localparam int unsigned CH_WORDS = (NUM_CH + 31) / 32;
  localparam int unsigned CH_WORDS_W = (CH_WORDS > 1) ? $clog2(CH_WORDS) : 1;

  // Write and read requests from the AXI slave to the blocks
  typedef struct packed {
    logic        valid;
    reg_addr_t   addr;
    logic [31:0] data;
  } reg_wreq_t;

  typedef struct packed {
    logic      valid;
    reg_addr_t addr;
  } reg_rreq_t;

  typedef struct packed {
    logic        valid;
    logic        error;
    logic [31:0] data;
  } reg_rrsp_t;

  typedef struct packed {
    logic valid;
    logic error;
  } reg_wrsp_t;

endpackage
