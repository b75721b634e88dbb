// Types shared by the allocator's stages

package gd_alloc_pkg;

  import gd_pkg::*;

  // Credit seen by the request stage, in cells and clamped at four MTU packets. At most two
  // debits are taken off the clamped figure and at most two packets are compared against it, so
  // the clamp never fails a compare that the true credit passes. Every charge is whole cells, so
  // the low bits of a figure in units never change a compare.
  localparam int unsigned CELL_SHIFT = $clog2(CELL_UNITS);
  localparam int unsigned SEEN_W = $clog2(4 * MTU_PKT_UNITS + 1) - $clog2(CELL_UNITS);
  localparam int unsigned SEEN_MAX = (1 << SEEN_W) - 1;

  // Every value a vl_t can take, so that lookups by VL never leave their array
  localparam int unsigned VL_SPAN = 1 << $bits(vl_t);
  localparam int unsigned VL_IDX_W = (NUM_VLS > 1) ? $clog2(NUM_VLS) : 1;

  // Multicast wait before a head may reserve its outputs
  localparam int unsigned MC_WAIT_CYCLES = 16;
  localparam int unsigned MC_WAIT_W = $clog2(MC_WAIT_CYCLES + 1);
  localparam int unsigned NUM_MCQ_ALL = NUM_PORTS * NUM_VLS;

  // Credit from tx in cells, saturated where the debit in flight can no longer bring it under
  // SEEN_MAX. A debit is one packet, so stage C registers the same figure from it as from the
  // full count.
  localparam int unsigned AVAIL_MAX = SEEN_MAX + ((1 << FLITS_W) - 1);
  localparam int unsigned AVAIL_W = $clog2(AVAIL_MAX + 1);

  // Multicast queues of the whole switch, as the reservation numbers them
  localparam int unsigned SLOT_W = (NUM_MCQ_ALL > 1) ? $clog2(NUM_MCQ_ALL) : 1;

  typedef logic [SEEN_W-1:0] seen_t;
  typedef logic [AVAIL_W-1:0] avail_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef seen_t [NUM_PORTS-1:0][VL_SPAN-1:0] seen_map_t;

  typedef logic [VL_IDX_W-1:0] vl_idx_t;

  // One queue entry judged against its output
  typedef struct packed {
    logic   ready;      // valid, not for discard, past the token gate
    logic   fit;        // whole packet fits the credit seen now, behind the head for a next entry
    logic   fit_after;  // still fits once one more cell is debited
    vl_t    outvl;
    flits_t cells;      // the entry's own charge
    logic   bank;
  } uc_eval_t;

  typedef struct packed {
    logic                ready;  // as above, on every output of the mask, links up
    pmask_t              mask;
    vl_t [NUM_PORTS-1:0] outvl;
    flits_t              cells;
    logic                bank;
  } mc_eval_t;

  // Registered request of one input toward one output. An entry on the output's chosen VL has
  // priority, and one on another VL is granted only when the output has no such request. mc names
  // multicast queue vl, whose split head asks for its copy on this output, and such a request has
  // no next entry. Whether the next entry is on the chosen VL is found in alloc, from the choice
  // that the request stage saw.
  typedef struct packed {
    logic head;
    logic head_chosen;
    logic head_fit_after;
    vl_t head_outvl;
    logic next;
    logic mc;
    vl_t next_outvl;
    vl_t vl;
    logic starving;  // a starving head picked for an output that this input holds
    flits_t head_cells;
    flits_t next_cells;
    logic head_bank;
    logic next_bank;
  } uc_req_t;

  typedef struct packed {
    logic                valid;
    vl_t                 vl;
    pmask_t              mask;
    vl_t [NUM_PORTS-1:0] outvl;
    flits_t              cells;
    logic                bank;
  } mc_req_t;

  // Multicast request as it leaves voq. Every copy is on its output's chosen VL, so alloc restores
  // the copy VLs from its own chosen_vl_q.
  typedef struct packed {
    logic   valid;
    vl_t    vl;
    pmask_t mask;
    flits_t cells;
    logic   bank;
  } mc_ask_t;

  // Reservation candidate of one input: its lowest waiting queue at or past the reservation
  // pointer (past set), or else its lowest waiting queue. keep tells whether the queue that this
  // input holds the reservation with is still ready and not dequeued. ready is the candidate
  // queue's readiness one cycle newer than the rest. pend marks a queue that waits only because
  // other inputs' credit holds bar channels of its copy set, offered when the input has no other
  // candidate, for the pending record. pend_keep tells whether the copy that the record names is
  // still ready apart from the hold it waits for.
  typedef struct packed {
    logic                valid;
    logic                past;
    logic                keep;
    logic                pend;
    logic                pend_keep;
    logic                ready;
    vl_t                 vl;
    pmask_t              mask;
    vl_t [NUM_PORTS-1:0] outvl;
  } mc_cand_t;

  // Grant of alloc to one input. The read engine takes the descriptor from the input's own voq.
  typedef struct packed {
    logic   valid;
    logic   discard;
    pmask_t mask;
  } alloc_grant_t;

  typedef struct packed {
    logic  valid;
    qidx_t q;
  } disc_req_t;

  // Pending record: the multicast head that R passed over for a credit hold on output out, whose
  // copy there takes the next claim of out
  typedef struct packed {
    logic  valid;
    port_t port;
    vl_t   vl;
    port_t out;
  } mc_pend_t;

  // Reservation held by the one waiting multicast head
  typedef struct packed {
    logic valid;
    port_t port;
    vl_t vl;
    pmask_t mask;
  } mc_res_t;

  // Claim of one output for an input with starving heads on it. credit makes it a credit hold
  // on VL vl, which bars that channel to every other head, and room has tx send the other VLs
  // only their room. A bar without room keeps the channel while the holder's other heads are
  // judged against tx's plain figures.
  typedef struct packed {
    logic  valid;
    port_t port;
    logic  credit;
    logic  room;
    vl_t   vl;
  } uc_hold_t;

  // Report of a holder's request stage: its flagged heads for the output it holds are short of
  // credit, or the claim is a credit hold that one of them still needs, on VL vl. room clear asks
  // for the bar alone.
  typedef struct packed {
    logic valid;
    logic room;
    vl_t  vl;
  } uc_short_t;

  // Matching result of one input
  typedef enum logic [1:0] {
    ACC_NONE = 2'd0,
    ACC_UC   = 2'd1,
    ACC_MC   = 2'd2,
    ACC_DISC = 2'd3
  } acc_e;

  typedef struct packed {
    acc_e   kind;
    pmask_t mask;
    qidx_t  q;
  } accept_t;

  function automatic qidx_t uc_queue(int unsigned port, vl_t vl);
    return qidx_t'(port * NUM_VLS) + qidx_t'(vl);
  endfunction

  // Queue that a request toward output port names
  function automatic qidx_t req_queue(int unsigned port, logic mc, vl_t vl);
    return mc ? qidx_t'(MCQ_BASE) + qidx_t'(vl) : uc_queue(port, vl);
  endfunction

  function automatic avail_t avail_clamp(units_t amount);
    units_t cells;
    cells = amount >> CELL_SHIFT;
    return (cells > units_t'(AVAIL_MAX)) ? avail_t'(AVAIL_MAX) : avail_t'(cells);
  endfunction

  function automatic vl_t next_vl(vl_t vl);
    return (32'(vl) >= NUM_VLS - 1) ? vl_t'(0) : vl + vl_t'(1);
  endfunction

  // Credit in cells left once a debit in flight is taken off, never below zero
  function automatic avail_t less_debit(avail_t amount, logic valid, units_t charge);
    avail_t cells;
    cells = avail_t'(charge >> CELL_SHIFT);
    if (!valid) return amount;
    return (amount > cells) ? amount - cells : '0;
  endfunction

endpackage
