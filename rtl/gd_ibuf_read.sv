// Input buffer read engine: streams one granted packet at a time along its cell chain, or walks
// the chain of a discarded packet and frees the cells without reading them. A packet still being
// written is followed through the writer's own registers, so a read never passes the write. A
// packet whose arrival was cut short after its last flit had left gets an extra zero flit with eop.
// A grant with keep reads a copy of a split multicast packet that is not its last, so it frees no
// cell, returns no credit and reports no departure, and the last copy's read does all three. The
// allocator shows its pending grant until the engine takes it, which the engine does once it is
// free or ends its packet, and no other input's packet holds an output of the grant past this
// cycle. The allocator takes it by the same rule.

`include "gd_assert.svh"

module gd_ibuf_read
  import gd_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  grant_t           grant_i,
    input  pmask_t           out_busy_i,
    input  pmask_t           room_i,
    // cell store
    output logic             rd_intent_o,
    output logic             rd_intent_bank_o,
    input  logic       [1:0] rd_block_i,
    output logic             rd_req_o,
    output cell_t            rd_cell_o,
    input  flit_data_t       rd_data_i,
    output logic             link_re_o,
    output cell_t            link_raddr_o,
    input  cell_t            link_rdata_i,
    output logic             count_re_o,
    output cell_t            count_raddr_o,
    input  flits_t           count_rdata_i,
    output logic             free_o,
    output cell_t            free_cell_o,
    output vl_t              free_vl_o,
    input  logic             wr_open_i,
    input  cell_t            wr_hcell_i,
    input  flits_t           wr_count_i,
    input  cell_t            wr_last_i,
    input  logic             wr_open_next_i,
    input  flits_t           wr_count_next_i,
    // outputs
    output rd_flit_t         rd_o,
    output rd_issue_t        issue_o,
    output logic             done_o,
    output depart_t          depart_o,
    output ret_t             ret_o,
    output logic             busy_o,
    output pmask_t           serv_o
);

  typedef enum logic [1:0] {
    CUR_REG    = 2'd0,
    CUR_LINK   = 2'd1,
    CUR_WRITER = 2'd2
  } cur_sel_e;

  typedef struct packed {
    logic   sop;
    logic   eop;
    logic   bank;
    logic   zero;
    pmask_t mask;
  } stage_t;

  // Packet in service
  logic       active_q;
  logic       discard_q;
  logic       keep_q;
  logic       following_q;
  logic       count_pend_q;
  flits_t     issued_q;
  flits_t     issued_next_q;
  flits_t     written_q;
  cell_t      cur_q;
  cur_sel_e   cur_sel_q;
  vl_t        vl_q;
  logic       bank_q;
  pmask_t     mask_q;
  flits_t     flits_q;
  fbytes_t    last_bytes_q;
  units_t     units_q;
  pmask_t     serv_q;

  // Look-ahead of the next cycle
  logic       active_d;
  logic       following_d;
  logic       count_pend_d;
  flits_t     issued_d;
  flits_t     issued_next_d;
  flits_t     written_hold_d;
  flits_t     flits_d;
  flits_t     written_next;
  logic       closed_next;
  logic       has_cell_q;
  logic       last_cell_q;
  logic       ended_q;
  logic       first_q;
  logic       final_flit_q;

  // Output pipeline
  logic       stage_valid_q;
  stage_t     stage_q;
  logic       rd_valid_q;
  logic       rd_sop_q;
  logic       rd_eop_q;
  logic       rd_bank_q;
  pmask_t     rd_mask_q;
  flit_data_t rd_data_q;

  // Step decision
  flits_t     written;
  logic       closed;
  cell_t      cur;
  logic       cell_ok;
  logic       room_ok;
  logic       reading;
  logic       intent;
  logic       blocked;
  logic       data_issue;
  logic       term_issue;
  logic       walk;
  logic       step;
  logic       has_cell;
  logic       last_cell;
  logic       ended;
  logic       done;
  logic       take;
  logic       link_ahead;
  logic       follow_at_grant;
  flits_t     grant_flits;

  // Flits written so far and whether the packet has ended
  always_comb begin
    if (following_q) begin
      written = wr_count_i;
      closed  = !wr_open_i;
    end else begin
      written = count_pend_q ? count_rdata_i : written_q;
      closed  = 1'b1;
    end
  end

  always_comb begin
    case (cur_sel_q)
      CUR_LINK:   cur = link_rdata_i;
      CUR_WRITER: cur = wr_last_i;
      CUR_REG:    cur = cur_q;
      default:    cur = cur_q;
    endcase
  end

  // The flags that decide done are set a cycle ahead, so done is a few gates after registers and
  // the output room. Only in the cycle after a grant that does not follow the writer do they come
  // from the flit count just read, which is itself a register.
  always_comb begin
    if (count_pend_q) begin
      has_cell  = count_rdata_i != '0;
      last_cell = count_rdata_i == flits_t'(1);
      ended     = count_rdata_i == '0;
    end else begin
      has_cell  = has_cell_q;
      last_cell = last_cell_q;
      ended     = ended_q;
    end
  end

  assign cell_ok = has_cell;
  assign room_ok = &(room_i | ~mask_q);
  assign reading = active_q && !discard_q;

  // Any flit, a one-cell packet's included, slips while the write needs its bank or an output
  // has no room
  assign intent = reading && cell_ok && room_ok;
  assign blocked = rd_block_i[cur[CELL_W-1]];
  assign data_issue = intent && !blocked;
  assign term_issue = reading && ended && room_ok;
  assign walk = cell_ok && discard_q;
  assign step = data_issue || walk;
  assign done = discard_q ? (last_cell || ended) : room_ok && ((last_cell && !blocked) || ended);

  // The link of the current cell is valid once the next flit has been written
  assign link_ahead = issued_q + flits_t'(2) <= written;

  // Only a take starts a packet. A grant that is not taken is shown again in the next cycle.
  assign take = grant_i.valid && (!active_q || done) && ((grant_i.mask & out_busy_i) == '0);

  assign grant_flits = pkt_flits(grant_i.length);
  assign follow_at_grant = wr_open_i && (wr_hcell_i == grant_i.hcell);

  // State of the next cycle, as the registers below take it
  always_comb begin
    active_d       = active_q && !done;
    following_d    = following_q && wr_open_i;
    count_pend_d   = 1'b0;
    issued_d       = step ? issued_next_q : issued_q;
    flits_d        = flits_q;
    written_hold_d = written_q;
    if (count_pend_q) begin
      written_hold_d = count_rdata_i;
    end
    if (following_q && !wr_open_i) begin
      written_hold_d = wr_count_i;
    end
    if (take) begin
      active_d     = 1'b1;
      following_d  = follow_at_grant;
      count_pend_d = !follow_at_grant;
      issued_d     = '0;
      flits_d      = grant_flits;
    end
    issued_next_d = issued_d + flits_t'(1);
    written_next  = following_d ? wr_count_next_i : written_hold_d;
    closed_next   = !following_d || !wr_open_next_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      discard_q     <= 1'b0;
      keep_q        <= 1'b0;
      following_q   <= 1'b0;
      count_pend_q  <= 1'b0;
      issued_q      <= '0;
      issued_next_q <= flits_t'(1);
      written_q     <= '0;
      cur_q         <= '0;
      cur_sel_q     <= CUR_REG;
      vl_q          <= '0;
      bank_q        <= 1'b0;
      mask_q        <= '0;
      flits_q       <= '0;
      last_bytes_q  <= '0;
      units_q       <= '0;
      serv_q        <= '0;
      has_cell_q    <= 1'b0;
      last_cell_q   <= 1'b0;
      ended_q       <= 1'b0;
      first_q       <= 1'b1;
      final_flit_q  <= 1'b0;
    end else begin
      // look-ahead flags, unused while the flit count is pending
      has_cell_q    <= active_d && (written_next != issued_d);
      last_cell_q   <= active_d && closed_next && (written_next == issued_next_d);
      ended_q       <= active_d && closed_next && (written_next == issued_d);
      first_q       <= issued_d == '0;
      final_flit_q  <= issued_next_d == flits_d;

      // packet in service
      active_q      <= active_d;
      following_q   <= following_d;
      count_pend_q  <= count_pend_d;
      issued_q      <= issued_d;
      issued_next_q <= issued_next_d;
      written_q     <= written_hold_d;
      flits_q       <= flits_d;
      if (step) begin
        if (link_ahead) begin
          cur_sel_q <= CUR_LINK;
        end else begin
          cur_sel_q <= CUR_WRITER;
        end
      end else if (cur_sel_q != CUR_WRITER || cell_ok) begin
        cur_q     <= cur;
        cur_sel_q <= CUR_REG;
      end

      // Outputs held by the data packet in service, up to its done
      if (take) begin
        serv_q <= grant_i.discard ? '0 : grant_i.mask;
      end else if (done) begin
        serv_q <= '0;
      end

      // new grant
      if (take) begin
        discard_q <= grant_i.discard;
        keep_q    <= grant_i.keep;
        cur_q     <= grant_i.hcell;
        cur_sel_q <= CUR_REG;
        vl_q      <= grant_i.vl;
        bank_q    <= grant_i.bank;
        mask_q    <= grant_i.mask;
        units_q   <= pkt_units(grant_i.length);
        if (grant_i.length[FLIT_SHIFT-1:0] == '0) begin
          last_bytes_q <= fbytes_t'(FLIT_BYTES);
        end else begin
          last_bytes_q <= fbytes_t'(grant_i.length[FLIT_SHIFT-1:0]);
        end
      end
    end
  end

  // Output pipeline: array read in the issue cycle, data registered one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      rd_valid_q    <= 1'b0;
    end else begin
      stage_valid_q <= data_issue || term_issue;
      rd_valid_q    <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q.sop  <= first_q;
    stage_q.eop  <= done;
    stage_q.bank <= bank_q;
    stage_q.zero <= term_issue;
    stage_q.mask <= mask_q;
    rd_sop_q     <= stage_q.sop;
    rd_eop_q     <= stage_q.eop;
    rd_bank_q    <= stage_q.bank;
    rd_mask_q    <= stage_q.mask;
    rd_data_q    <= stage_q.zero ? '0 : rd_data_i;
  end

  // Cell store
  assign rd_intent_o      = intent;
  assign rd_intent_bank_o = cur[CELL_W-1];
  assign rd_req_o         = data_issue;
  assign rd_cell_o        = cur;
  assign link_re_o        = step && !last_cell && link_ahead;
  assign link_raddr_o     = cur;
  assign count_re_o       = take;
  assign count_raddr_o    = grant_i.hcell;
  assign free_o           = step && !keep_q;
  assign free_cell_o      = cur;
  assign free_vl_o        = vl_q;

  // Outputs
  always_comb begin
    rd_o.valid = rd_valid_q;
    rd_o.sop   = rd_sop_q;
    rd_o.eop   = rd_eop_q;
    rd_o.bank  = rd_bank_q;
    rd_o.mask  = rd_mask_q;
    rd_o.data  = rd_data_q;
  end

  assign issue_o.valid = data_issue || term_issue;
  assign issue_o.sop = first_q;
  assign issue_o.mask = mask_q;
  assign issue_o.bytes = final_flit_q ? last_bytes_q : fbytes_t'(FLIT_BYTES);
  assign done_o = done;
  assign depart_o.valid = done && !keep_q;
  assign depart_o.vl = vl_q;
  assign depart_o.bank = bank_q;
  assign ret_o.valid = done && !keep_q;
  assign ret_o.vl = vl_q;
  assign ret_o.num_units = units_q;
  assign busy_o = active_q;
  assign serv_o = serv_q;

  `GD_ASSERT(a_grant_kept, (grant_i.valid && !take) |=> (grant_i == $past(grant_i)))
  `GD_ASSERT(a_serv_registered, serv_q == ((active_q && !discard_q) ? mask_q : '0))
  `GD_ASSERT(a_issued_bound, active_q |-> issued_q <= written)
  `GD_ASSERT(a_next_count, issued_next_q == issued_q + flits_t'(1))
  `GD_ASSERT(a_pend_active, count_pend_q |-> active_q && !following_q)
  `GD_ASSERT(a_has_cell, has_cell == (active_q && (issued_q != written)))
  `GD_ASSERT(a_last_cell, last_cell == (active_q && closed && (issued_next_q == written)))
  `GD_ASSERT(a_ended, ended == (active_q && closed && (issued_q == written)))
  `GD_ASSERT(a_first, first_q == (issued_q == '0))
  `GD_ASSERT(a_final_flit, final_flit_q == (issued_next_q == flits_q))
  `GD_ASSERT(a_no_overtake, step |-> issued_q < written)
  `GD_ASSERT(a_follow_cell, step && !last_cell && !link_ahead |-> following_q)
  `GD_ASSERT(a_within_length, step |-> issued_q < flits_q)
  `GD_ASSERT(a_term_after_trunc, term_issue |-> written < flits_q)
  `GD_ASSERT(a_discard_silent, discard_q |-> !issue_o.valid)
  `GD_ASSERT(a_keep_is_data, grant_i.valid |-> !(grant_i.keep && grant_i.discard))
  `GD_ASSERT(a_keep_frees_nothing, keep_q |-> (!free_o && !ret_o.valid && !depart_o.valid))
  `GD_ASSERT(a_issue_room, issue_o.valid |-> room_ok)
  `GD_ASSERT(a_slip_reason, reading && cell_ok && !data_issue |-> !room_ok || blocked)
  `GD_ASSERT(a_read_latency, issue_o.valid |-> ##2 rd_o.valid)
  `GD_ASSERT(a_rd_from_issue, rd_o.valid |-> $past(issue_o.valid, 2))
  `GD_ASSERT_KNOWN(a_grant_known, grant_i.valid)
  `GD_ASSERT_KNOWN(a_take_known, take)

endmodule
