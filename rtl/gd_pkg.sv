// Shared parameters, header format and inter-unit types

`ifndef GD_NUM_PORTS
`define GD_NUM_PORTS 16
`endif
`ifndef GD_FLIT_BYTES
`define GD_FLIT_BYTES 128
`endif
`ifndef GD_CELLS
`define GD_CELLS 512
`endif
`ifndef GD_NUM_VLS
`define GD_NUM_VLS 8
`endif
`ifndef GD_UC_ENTRIES
`define GD_UC_ENTRIES 4096
`endif
`ifndef GD_MC_GROUPS
`define GD_MC_GROUPS 1024
`endif
`ifndef GD_ALLOC_ITERS
`define GD_ALLOC_ITERS 2
`endif

package gd_pkg;

  // Build sizes
  localparam int unsigned NUM_PORTS = `GD_NUM_PORTS;
  localparam int unsigned FLIT_BYTES = `GD_FLIT_BYTES;
  localparam int unsigned CELLS = `GD_CELLS;
  localparam int unsigned NUM_VLS = `GD_NUM_VLS;
  localparam int unsigned UC_ENTRIES = `GD_UC_ENTRIES;
  localparam int unsigned MC_GROUPS = `GD_MC_GROUPS;
  localparam int unsigned ALLOC_ITERS = `GD_ALLOC_ITERS;

  // Derived sizes
  localparam int unsigned FLIT_W = FLIT_BYTES * 8;
  localparam int unsigned FLIT_SHIFT = $clog2(FLIT_BYTES);
  localparam int unsigned NUM_CH = NUM_PORTS * NUM_VLS;
  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned CH_W = $clog2(NUM_CH);
  localparam int unsigned CELL_W = $clog2(CELLS);
  localparam int unsigned UC_IDX_W = $clog2(UC_ENTRIES);
  localparam int unsigned MC_IDX_W = $clog2(MC_GROUPS);
  localparam int unsigned NUM_SLS = 16;
  localparam int unsigned VLCNT_W = 4;

  // Queues per input: unicast (output, input VL), multicast (input VL), discard
  localparam int unsigned NUM_UCQ = NUM_CH;
  localparam int unsigned MCQ_BASE = NUM_UCQ;
  localparam int unsigned DISCQ = NUM_UCQ + NUM_VLS;
  localparam int unsigned NUM_Q = NUM_UCQ + NUM_VLS + 1;
  localparam int unsigned Q_W = $clog2(NUM_Q);

  // Packet format
  localparam int unsigned HDR_BYTES = 16;
  localparam int unsigned HDR_W = HDR_BYTES * 8;
  localparam int unsigned CRC_BYTES = 4;
  localparam int unsigned LEN_W = 13;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned NODE_W = 12;
  localparam int unsigned MTU_MIN = 256;
  localparam int unsigned MTU_MAX = 4096;
  localparam int unsigned MIN_PKT_BYTES = HDR_BYTES + CRC_BYTES;
  localparam int unsigned MAX_PKT_BYTES = MTU_MAX + MIN_PKT_BYTES;
  localparam int unsigned MAX_PKT_FLITS = (MAX_PKT_BYTES + FLIT_BYTES - 1) / FLIT_BYTES;
  localparam int unsigned FLITS_W = $clog2(MAX_PKT_FLITS + 1);
  localparam int unsigned BYTES_W = $clog2(FLIT_BYTES + 1);

  // Credits, in 64-byte units; a cell is CELL_UNITS units
  localparam int unsigned CREDIT_BYTES = 64;
  localparam int unsigned CELL_UNITS = FLIT_BYTES / CREDIT_BYTES;
  localparam int unsigned BUF_UNITS = CELLS * CELL_UNITS;
  localparam int unsigned UNITS_W = 16;
  localparam int unsigned RESERVE_MIN_UNITS = 1024 / CREDIT_BYTES;
  localparam int unsigned MTU_PKT_UNITS = MAX_PKT_FLITS * CELL_UNITS;
  localparam int unsigned RESERVE_MTU =
      (MTU_PKT_UNITS > RESERVE_MIN_UNITS) ? MTU_PKT_UNITS : RESERVE_MIN_UNITS;
  // Reduced builds cannot reserve an MTU packet on every VL, so they fall back to 1 KB each
  localparam int unsigned RESERVE_DEFAULT =
      (NUM_VLS * RESERVE_MTU * 4 <= BUF_UNITS * 3) ? RESERVE_MTU : RESERVE_MIN_UNITS;
  localparam int unsigned LOOP_CELLS = 188;
  localparam int unsigned VL_CAP_DEFAULT = RESERVE_DEFAULT + LOOP_CELLS * CELL_UNITS;
  // Cycles from a credit hold in the allocator's claim to tx's figures formed under it. Requests
  // judged before the bar commit up to two cycles after the claim turns, and their debits must
  // still meet the plain figures.
  localparam int unsigned HELD_LAG = 2;

  // Output backlog cap defaults: whichever limit is reached first
  localparam int unsigned BACKLOG_FLITS_DEFAULT = 10;
  localparam int unsigned BACKLOG_BYTES_DEFAULT = 768;

  // Scalar types
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [2:0] vl_t;
  typedef logic [3:0] sl_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [NODE_W-1:0] node_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [NUM_PORTS-1:0] pmask_t;
  typedef logic [NUM_VLS-1:0] vmask_t;
  typedef logic [CH_W-1:0] ch_t;
  typedef logic [NUM_CH-1:0] chmask_t;
  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [FLITS_W-1:0] flits_t;
  typedef logic [BYTES_W-1:0] fbytes_t;
  typedef logic [UNITS_W-1:0] units_t;
  typedef logic [Q_W-1:0] qidx_t;
  typedef logic [FLIT_W-1:0] flit_data_t;

  // Header, in bytes 0 to 15 of the first flit (bits 127:0)
  typedef enum logic [1:0] {
    KIND_UC    = 2'd0,
    KIND_MC    = 2'd1,
    KIND_START = 2'd2,
    KIND_TOKEN = 2'd3
  } kind_e;

  typedef struct packed {
    logic [55:0] rsvd3;
    epoch_t      epoch;
    logic [2:0]  rsvd2;
    len_t        length;
    logic [3:0]  rsvd1;
    node_t       src_id;
    logic [3:0]  rsvd0;
    node_t       dst_id;
    logic [6:0]  flags;
    sl_t         sl;
    vl_t         vl;
    kind_e       kind;
  } hdr_t;

  // Link flit, both directions
  typedef struct packed {
    logic       valid;
    logic       sop;
    logic       eop;
    flit_data_t data;
  } flit_t;

  // Credit message, both directions
  typedef enum logic [1:0] {
    CR_RETURN  = 2'd0,
    CR_RESERVE = 2'd1,
    CR_POOL    = 2'd2,
    CR_RSVD    = 2'd3
  } cr_op_e;

  typedef struct packed {
    logic   valid;
    cr_op_e op;
    vl_t    vl;
    units_t num_units;
    logic   token;
  } credit_t;

  // Unicast table entry and its register image. Port fields keep the register's four bits at
  // every build, so a port past NUM_PORTS reads back as written.
  localparam int unsigned TBL_PORT_W = 4;

  typedef logic [TBL_PORT_W-1:0] tbl_port_t;

  typedef struct packed {
    tbl_port_t [3:0] group;
    logic [1:0]      group_size_m1;
    tbl_port_t       port;
    logic            valid;
  } uc_entry_t;

  localparam int unsigned UC_ENTRY_W = $bits(uc_entry_t);

  // Indirect table access from csr, broadcast to every route replica
  typedef enum logic [1:0] {
    TBL_UC    = 2'd0,
    TBL_MC    = 2'd1,
    TBL_SL2VL = 2'd2,
    TBL_RSVD  = 2'd3
  } tbl_e;

  typedef struct packed {
    logic        valid;
    logic        write;
    tbl_e        table_sel;
    logic        shadow;
    logic [11:0] index;
    logic [31:0] data;
  } tbl_req_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] data;
  } tbl_rsp_t;

  // Reconfiguration state seen by every unit
  typedef struct packed {
    logic   active;
    logic   cur_bank;
    epoch_t cur_epoch;
    epoch_t target_epoch;
  } rc_state_t;

  // Copies of the current bank register, one for the route, voq and drop of each input port and
  // one each for alloc and csr
  localparam int unsigned BANK_ALLOC = NUM_PORTS;
  localparam int unsigned BANK_CSR = NUM_PORTS + 1;
  localparam int unsigned BANK_COPIES = NUM_PORTS + 2;

  // Start request; token marks a reconfiguration token of the next epoch
  typedef struct packed {
    logic   valid;
    logic   token;
    epoch_t epoch;
  } start_t;

  // Configuration registers broadcast by csr
  typedef struct packed {
    pmask_t                  port_en;
    pmask_t                  faulty;
    len_t                    mtu;
    logic [VLCNT_W-1:0]      active_vls;
    vmask_t                  adaptive_vls;
    units_t                  reserve;
    units_t                  vl_cap;
    logic [3:0]              backlog_flits;
    logic [10:0]             backlog_bytes;
    logic [15:0]             hoq_limit;
    logic [31:0]             wdog_limit;
    vmask_t                  vl_high;
    logic [NUM_VLS-1:0][7:0] vl_weight;
    logic [7:0]              high_limit;
  } cfg_t;

  typedef vl_t [1:0][NUM_PORTS-1:0][NUM_SLS-1:0] sl2vl_t;

  // Registered flags of the units that can hold a packet, set while they hold none
  typedef struct packed {
    pmask_t rx;
    pmask_t ibuf;
    pmask_t voq;
    logic   xbar;
    pmask_t tx;
  } empty_t;

  // rx to ibuf
  typedef struct packed {
    logic       valid;
    logic       sop;
    logic       eop;
    logic       close;
    vl_t        vl;
    flit_data_t data;
  } wr_t;

  typedef struct packed {
    logic   valid;
    vl_t    vl;
    units_t num_units;
  } ret_t;

  // Header path: rx to route
  typedef enum logic [1:0] {
    HP_PKT       = 2'd0,
    HP_TOKEN     = 2'd1,
    HP_LINK_DOWN = 2'd2,
    HP_LINK_UP   = 2'd3
  } hp_e;

  typedef struct packed {
    logic   valid;
    hp_e    what;
    logic   mc;
    vl_t    vl;
    sl_t    sl;
    node_t  dst_id;
    len_t   length;
    epoch_t epoch;
  } hp_t;

  // Route result: route to drop to voq
  typedef struct packed {
    logic   valid;
    hp_e    what;
    logic   mc;
    vl_t    vl;
    sl_t    sl;
    len_t   length;
    epoch_t epoch;
    logic   bank;
    logic   hit;
    logic   discard;
    pmask_t mask;
    vl_t    outvl;
  } rt_t;

  typedef struct packed {
    logic  valid;
    cell_t idx;
  } hcell_t;

  // Packet descriptor and queue head. outvl is the output VL of a unicast packet, from the
  // SL-to-VL map of the bank it was routed with. A multicast packet leaves it zero.
  typedef struct packed {
    cell_t  hcell;
    len_t   length;
    vl_t    vl;
    sl_t    sl;
    logic   bank;
    logic   mc;
    logic   discard;
    pmask_t mask;
    vl_t    outvl;
  } desc_t;

  typedef struct packed {
    logic  valid;
    desc_t desc;
  } qhead_t;

  // Output VL of every copy of a multicast head, read from the SL-to-VL map when it becomes head
  typedef vl_t [NUM_PORTS-1:0] copy_vl_t;

  // A dequeue with discard set leaves the switch without a data grant
  typedef struct packed {
    logic  valid;
    logic  discard;
    qidx_t q;
  } deq_t;

  // Allocator grant to the read engine. keep reads a copy of a split multicast head that is not its
  // last, which leaves the cells, the credit and the departure to the last copy's read.
  typedef struct packed {
    logic   valid;
    logic   discard;
    logic   keep;
    cell_t  hcell;
    len_t   length;
    vl_t    vl;
    logic   bank;
    pmask_t mask;
  } grant_t;

  typedef struct packed {
    logic valid;
    vl_t  vl;
    logic bank;
  } depart_t;

  // Read engine to crossbar, crossbar to tx
  typedef struct packed {
    logic       valid;
    logic       sop;
    logic       eop;
    logic       bank;
    pmask_t     mask;
    flit_data_t data;
  } rd_flit_t;

  typedef struct packed {
    logic    valid;
    logic    sop;
    pmask_t  mask;
    fbytes_t bytes;
  } rd_issue_t;

  typedef struct packed {
    logic       valid;
    logic       sop;
    logic       eop;
    logic       bank;
    flit_data_t data;
  } xb_flit_t;

  typedef struct packed {
    logic    valid;
    logic    sop;
    fbytes_t bytes;
  } xb_issue_t;

  typedef struct packed {
    logic   valid;
    vl_t    vl;
    units_t num_units;
  } debit_t;

  // Counter events
  typedef struct packed {
    logic   valid;
    vl_t    vl;
    units_t num_units;
  } cnt_evt_t;

  typedef enum int unsigned {
    CAUSE_MTU            = 0,
    CAUSE_EARLY_EOP      = 1,
    CAUSE_LATE_EOP       = 2,
    CAUSE_LINK_TRUNC     = 3,
    CAUSE_NO_ROUTE       = 4,
    CAUSE_FAULTY         = 5,
    CAUSE_DEAD_OUT       = 6,
    CAUSE_HOQ            = 7,
    CAUSE_TOKEN_EPOCH    = 8,
    CAUSE_LATE_OLD       = 9,
    CAUSE_EPOCH_MISMATCH = 10,
    CAUSE_OVERRUN        = 11,
    CAUSE_DEAD_LINK      = 12
  } cause_e;

  localparam int unsigned NUM_CAUSES = 13;
  typedef logic [NUM_CAUSES-1:0] cause_vec_t;

  // Switch-level reconfiguration events
  typedef struct packed {
    logic done;
    logic watchdog;
    logic start_overlap;
    logic start_stale;
    logic start_dup;
  } rc_evt_t;

  // Helpers
  function automatic flits_t pkt_flits(len_t length);
    logic [LEN_W:0] rounded;
    rounded = {1'b0, length} + (LEN_W + 1)'(FLIT_BYTES - 1);
    return flits_t'(rounded >> FLIT_SHIFT);
  endfunction

  function automatic units_t pkt_units(len_t length);
    return units_t'(pkt_flits(length)) * units_t'(CELL_UNITS);
  endfunction

  function automatic ch_t ch_index(port_t port, vl_t vl);
    return ch_t'(port) * ch_t'(NUM_VLS) + ch_t'(vl);
  endfunction

endpackage
