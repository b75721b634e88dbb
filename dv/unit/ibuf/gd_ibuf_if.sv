// Signals of one input buffer under test

interface gd_ibuf_if (
    input logic clk
);
  import gd_pkg::*;

  logic       rst_n;
  cfg_t       cfg;
  logic       link_up;
  wr_t        wr;
  ret_t       ret;
  vmask_t     tok_take;
  vmask_t     tok_ret;
  hcell_t     hcell;
  grant_t     grant;
  pmask_t     [NUM_PORTS-1:0] peer_serv;
  logic       [NUM_PORTS-1:0] peer_done;
  pmask_t     serv;
  pmask_t     room;
  rd_flit_t   rd;
  rd_issue_t  issue;
  logic       done;
  depart_t    depart;
  credit_t    credit;
  cause_vec_t cause;
  logic       init_done;

  // The read engine's take, checked against the allocator stand-in's
  logic       read_take;

  // Internal events, read for coverage only
  logic       skid_busy;
  logic       read_blocked;
endinterface
