Mutant testing
==============

We check that the tests catch real faults by planting one-line faults (mutants) in a copy of the
RTL and running one test against each. The rows of ``dv/mutants/mutants.tsv`` are deliberate test
bugs. Each names its file, line, the old and the new text and the test that must catch it. A row is
only ever applied to a scratch copy of the tree, never to the RTL in the repository.

Drawing the rows
----------------

``dv/mutants/draw.py`` reads the ``rtl/gd_*.sv`` files of the committed tree, leaving out the
packages and the RAM, clock and reset wrappers. It keeps the lines of logic on which one of the
operators below applies, and skips declarations, loop headers, instance connections, assertions
and the reset branch of data registers. A line counts as control when it is a condition or a case
item, or when it writes a state, counter, handshake or credit register, and as data otherwise. The
candidates of each kind are shuffled from a fixed pseudo-random stream and taken one unit at a
time, so that the rows spread over every unit. The first draw took 15 control and 15 data lines,
and ``--add N --files ...`` draws more rows from chosen files.

The fault is the first operator of this list that applies to the line:

#. ``==`` and ``!=`` swapped
#. ``&&`` and ``||`` swapped
#. ``<=`` (as a comparison), ``<``, ``>=`` and ``>`` moved by one
#. binary ``+`` and ``-`` swapped
#. bitwise or reduction ``&`` and ``|`` swapped
#. ``1'b1``, ``1'b0``, ``'1`` and ``'0`` inverted
#. a ``!`` or ``~`` dropped
#. an ``if`` condition inverted
#. a decimal constant or index bound raised by one

A drawn row gets the small-build unit test of its unit where there is one (alloc, csr, ibuf,
reconf, and voq and its request stage file by file), ``top_mtu_violation_small`` in drop and
``top_uc_random_small`` elsewhere. A row that survives its drawn test names a test that kills it
instead, often one written for that fault, so the table gives the test each row runs now. Rows are
committed before they are run. A row leaves the table only when its line no longer exists or the
mutant does not build (``draw.py --drop-gone``), and new rows take numbers after the highest one
left, so the numbering has gaps.

Running
-------

``make mutants`` runs ``dv/mutants/run.sh``. It takes a snapshot of the committed tree and first
runs every test named in the table on the unchanged snapshot, because a row whose test already
fails proves nothing. Each row then gets its own copy under ``build/mutants/rows/``. The old text
is looked up at its line, or at the nearest line with exactly that text when the file has moved,
and a row whose text is gone is reported as gone. The changed copy is built once without running,
so that a build error is reported as such, and the test then runs under a wall-clock limit.

A row is killed when its test fails, including by the testbench's own cycle watchdog, and survives
when the test passes. A wall-clock time-out, a build error or a test that fails on the unchanged
tree is reported apart and never counted as a kill. The results go to
``build/mutants/results.tsv``. A survivor can be listed in ``dv/mutants/equivalent.tsv`` (id,
status, reason) as proved equivalent, as waived, or as open, and an open row is also a known
issue. The target fails while an unlisted row survives, while a row could not be run, or when more
than two rows are waived.

Equivalent rows
---------------

``dv/mutants/equiv.sh ID MODULE`` checks a surviving row with a SymbiYosys miter. The committed
module and the mutant both start in their reset state, their outputs are compared in every cycle,
and ``abc pdr`` searches for an unbounded proof. With ``ENGINE=dprove`` the same miter goes to
ABC's ``dprove``, which merges matching registers by k-step induction first. Only "Networks are
equivalent" passes, and an undecided run counts as a failure. Registers without a reset start at
zero in both copies, which is narrower than any common start value, so a pass is a proof for that
start only. Both engines fail on rows whose tests kill them (m07, m23 and, for ``dprove``, m53),
which shows that the check can fail.

eqy is not used for these rows. It matches registers by name and compares the logic between them,
so a reset-value fault is outside what it checks, and it passed a register whose reset value was
changed from 0 to 1.

====== ======== ========================================================================
row    status   reason
====== ======== ========================================================================
m09    proved   ``equiv.sh`` on ``gd_rx`` at the small build. ``flit_eop_q`` is reloaded in
                every cycle and read only while ``take`` is high, which needs
                ``link_prev_q``, and that stays low for two cycles after reset.
m49    proved   ``equiv.sh`` with ``dprove`` on ``gd_tx_credit`` at the small build.
                ``head_c_q`` reaches ``spare_q`` and ``exact_q`` only while ``pool_valid_q``
                is set, which cannot happen before the second cycle after reset, and by then
                both copies hold the same value.
m10    waived   The route replicas are identical and leave their initialization sweep in the
                same cycle, so the OR and the AND of their done bits never differ. This is
                reasoned only, because a proof needs the whole switch.
m22    waived   ``pool_q`` is read only while ``pool_valid_q`` is set, and every write that
                sets that bit also loads ``pool_q``. Neither engine decided the row.
====== ======== ========================================================================

Rows
----

The result of each row is the last result of its own run with ``run.sh``. The whole table has not
been run in one ``make mutants`` since m41 to m53 were added.

.. list-table:: Mutant rows
   :header-rows: 1
   :widths: 5 7 34 34 20 10

   * - id
     - unit
     - old
     - new
     - test
     - result
   * - m01
     - ibuf
     - ``assign room_ok = &(room_i | ~mask_q);``
     - ``assign room_ok = |(room_i | ~mask_q);``
     - ibuf_small
     - killed
   * - m02
     - csr
     - ``read_busy_q <= 1'b1;``
     - ``read_busy_q <= 1'b0;``
     - csr_small
     - killed
   * - m03
     - tx
     - ``pool_valid_q <= 1'b0;``
     - ``pool_valid_q <= 1'b1;``
     - tx_credit_small
     - killed
   * - m04
     - route
     - ``if (k <= int'(image[9:8]) && !image_port_ok(image[12+4*k+:IMAGE_PORT_W])) begin``
     - ``if (k <= int'(image[9:8]) || !image_port_ok(image[12+4*k+:IMAGE_PORT_W])) begin``
     - top_uc_random_small
     - killed
   * - m05
     - alloc
     - ``(wait_q[v] == wait_t'(MC_WAIT_CYCLES)) ? wait_q[v] : wait_q[v] + wait_t'(1);``
     - ``(wait_q[v] != wait_t'(MC_WAIT_CYCLES)) ? wait_q[v] : wait_q[v] + wait_t'(1);``
     - alloc_small
     - killed
   * - m06
     - voq
     - ``rt_rd_q  <= '0;``
     - ``rt_rd_q  <= '1;``
     - voq_small
     - killed
   * - m07
     - reconf
     - ``tok_req_q <= '0;``
     - ``tok_req_q <= '1;``
     - reconf_small
     - killed
   * - m08
     - xbar
     - ``if (sel_issue[o][i]) begin``
     - ``if (!(sel_issue[o][i])) begin``
     - top_uc_random_small
     - killed
   * - m09
     - rx
     - ``flit_eop_q   <= 1'b0;``
     - ``flit_eop_q   <= 1'b1;``
     - top_uc_random_small
     - proved
   * - m10
     - switch
     - ``assign init_done = &route_init_done & &ibuf_init_done;``
     - ``assign init_done = |route_init_done & &ibuf_init_done;``
     - top_uc_random_small
     - waived
   * - m11
     - drop
     - ``if (is_pkt) begin``
     - ``if (!(is_pkt)) begin``
     - top_faulty_reconf_small
     - killed
   * - m12
     - ibuf
     - ``credit_q <= '0;``
     - ``credit_q <= '1;``
     - ibuf_small
     - killed
   * - m13
     - csr
     - ``REG_FAULTY: cfg_d.faulty = write_data[NUM_PORTS-1:0];``
     - ``REG_FAULTY: cfg_d.faulty = write_data[NUM_PORTS-2:0];``
     - csr_small
     - killed
   * - m14
     - tx
     - ``cnt_q.valid <= send & head.sop & (head_hdr.kind == KIND_UC || head_hdr.kind == KIND_MC);``
     - ``cnt_q.valid <= send & head.sop & (head_hdr.kind != KIND_UC || head_hdr.kind == KIND_MC);``
     - top_traffic_counters_small
     - killed
   * - m15
     - route
     - ``assign mc_wdata = init_busy_q ? '0 : access.data[NUM_PORTS-1:0];``
     - ``assign mc_wdata = init_busy_q ? '1 : access.data[NUM_PORTS-1:0];``
     - top_table_unwritten_small
     - killed
   * - m16
     - reconf
     - ``stuck_in_d = '0;``
     - ``stuck_in_d = '1;``
     - reconf_small
     - killed
   * - m17
     - route
     - ``uc_addr[b] = access.index[UC_IDX_W-1:0];``
     - ``uc_addr[b] = access.index[UC_IDX_W-2:0];``
     - top_uc_upper_half_small
     - killed
   * - m21
     - csr
     - ``assign read_accept = alive_q && !read_busy_q && s_axi_arvalid_i;``
     - ``assign read_accept = alive_q || !read_busy_q && s_axi_arvalid_i;``
     - csr_small
     - killed
   * - m22
     - tx
     - ``pool_q       <= '0;``
     - ``pool_q       <= '1;``
     - top_uc_random_small
     - waived
   * - m23
     - rx
     - ``cause_d   = '0;``
     - ``cause_d   = '1;``
     - top_uc_random_small
     - killed
   * - m24
     - drop
     - ``cause_d = '0;``
     - ``cause_d = '1;``
     - top_mtu_violation_small
     - killed
   * - m25
     - xbar
     - ``mux_d[o] = '0;``
     - ``mux_d[o] = '1;``
     - top_uc_random_small
     - killed
   * - m26
     - switch
     - ``assign cause[p] = rx_cause[p] | drop_cause[p] | ib_cause[p] |``
     - ``assign cause[p] = rx_cause[p] & drop_cause[p] | ib_cause[p] |``
     - top_mtu_violation_small
     - killed
   * - m27
     - reconf
     - ``is_stale = (first.epoch != target_q) && (first.epoch != cur_q);``
     - ``is_stale = (first.epoch == target_q) && (first.epoch != cur_q);``
     - reconf_small
     - killed
   * - m28
     - route
     - ``mc_we[b]   = 1'b1;``
     - ``mc_we[b]   = 1'b0;``
     - top_table_unwritten_small
     - killed
   * - m30
     - voq
     - ``link_we    = 1'b0;``
     - ``link_we    = 1'b1;``
     - top_uc_random_small
     - killed
   * - m31
     - ibuf
     - ``assign up_o      = state_q == ST_UP;``
     - ``assign up_o      = state_q != ST_UP;``
     - ibuf_small
     - killed
   * - m32
     - route
     - ``entry.group[k] = port_t'(image[12+4*k+:IMAGE_PORT_W]);``
     - ``entry.group[k] = port_t'(image[13+4*k+:IMAGE_PORT_W]);``
     - top_adaptive_spread_small
     - killed
   * - m33
     - reconf
     - ``assign fire = running && !fired_q && (wdog_limit_i != '0) && (count_q >= wdog_limit_i);``
     - ``assign fire = running && !fired_q && (wdog_limit_i == '0) && (count_q >= wdog_limit_i);``
     - reconf_small
     - killed
   * - m34
     - tx
     - ``debited_vl_d[v] = debited_vl_d[v] + 1'b1;``
     - ``debited_vl_d[v] = debited_vl_d[v] - 1'b1;``
     - top_uc_random_small
     - killed
   * - m35
     - alloc
     - ``if (!from_old[i] && commit_o[i].kind == ACC_UC) begin``
     - ``if (!from_old[i] && commit_o[i].kind != ACC_UC) begin``
     - top_mc_gated_net
     - killed
   * - m36
     - voq
     - ``vl_req_wide[o][mc_head[v].outvl[o]] = 1'b1;``
     - ``vl_req_wide[o][mc_head[v].outvl[o]] = 1'b0;``
     - voq_req_small
     - killed
   * - m37
     - alloc
     - ``!(last_deq_i[i].valid && last_deq_i[i].q == qidx_t'(MCQ_BASE) + qidx_t'(mc.vl)) &&``
     - ``!(last_deq_i[i].valid && last_deq_i[i].q != qidx_t'(MCQ_BASE) + qidx_t'(mc.vl)) &&``
     - alloc_mc_after_uc_small
     - killed
   * - m38
     - alloc
     - ``mc_cand[v] = 1'b0;``
     - ``mc_cand[v] = 1'b1;``
     - alloc_small
     - killed
   * - m40
     - alloc
     - ``out_overlap |= (commit_o[i].mask & out_committed) != '0;``
     - ``out_overlap |= (commit_o[i].mask & out_committed) == '0;``
     - alloc_small
     - killed
   * - m41
     - alloc
     - ``assign copies = desc.mask & out_up_i & ((desc.bank == cur_bank_i) ? ~faulty_i : '1);``
     - ``assign copies = desc.mask & out_up_i & ((desc.bank != cur_bank_i) ? ~faulty_i : '1);``
     - alloc_small
     - killed
   * - m42
     - route
     - ``uc_req[b] = 1'b1;``
     - ``uc_req[b] = 1'b0;``
     - top_uc_random_small
     - killed
   * - m43
     - alloc
     - ``counted = 1'b0;``
     - ``counted = 1'b1;``
     - alloc_hold_count_small
     - killed
   * - m44
     - route
     - ``assign bank_moved = (rc_i.cur_bank != bank_seen_q);``
     - ``assign bank_moved = (rc_i.cur_bank == bank_seen_q);``
     - top_reconf_small
     - killed
   * - m45
     - alloc
     - ``assign marked = !popped[Q] && hoq_discard_i[Q];``
     - ``assign marked = !popped[Q] || hoq_discard_i[Q];``
     - alloc_small
     - killed
   * - m46
     - route
     - ``flipped_q <= '0;``
     - ``flipped_q <= '1;``
     - top_uc_random_small
     - killed
   * - m47
     - voq
     - ``uc_flag[q] = starve_i[q] && !(deq_i.valid && 32'(deq_i.q) == q);``
     - ``uc_flag[q] = starve_i[q] && !(deq_i.valid && 32'(deq_i.q) != q);``
     - voq_req_small
     - killed
   * - m48
     - alloc
     - ``count_d[o] = counted ? count_q[o] + count_t'(1) : count_q[o];``
     - ``count_d[o] = counted ? count_q[o] - count_t'(1) : count_q[o];``
     - alloc_credit_hold_small
     - killed
   * - m49
     - tx
     - ``head_c_q    <= '0;``
     - ``head_c_q    <= '1;``
     - top_uc_random_small
     - proved
   * - m50
     - voq
     - ``if (stays) begin``
     - ``if (!(stays)) begin``
     - voq_req_small
     - killed
   * - m51
     - alloc
     - ``fresh_d = 1'b0;``
     - ``fresh_d = 1'b1;``
     - alloc_mcres_small
     - killed
   * - m52
     - voq
     - ``next_barred = held[o] && uc_next[q].outvl == hold_i[o].vl;``
     - ``next_barred = held[o] && uc_next[q].outvl != hold_i[o].vl;``
     - voq_req_credit_small
     - killed
   * - m53
     - tx
     - ``own = own + widen(debit_last) - widen(debit_pool_last);``
     - ``own = own - widen(debit_last) - widen(debit_pool_last);``
     - top_uc_random_small
     - killed

Some kills say less than the others:

====== =====================================================================================
row    what the kill shows
====== =====================================================================================
m03    ``tx_credit_small`` resets ``gd_tx_credit`` while the link stays up, with RESERVE in the
       first cycle after reset and POOL a few cycles later. The mutant's outputs are the same as
       the design's, and only ``a_pool_rule`` fires. Neither ``equiv.sh`` engine nor the flow's
       equivalence checker decided the row.
m06    At the switch level the route result reaches voq after its head cell, so voq's route FIFO
       never holds an entry. Only ``voq_small``, which drives route results and head cells on
       their own schedules, reaches the line, and ``a_we_known`` fires.
m30,   Killed by assertions (``a_waddr_in_range``, ``a_debited_by_vl``, ``a_lookup_gets_uc`` and
m34,   ``a_pool_rule``) rather than by the testbench's own checks.
m42,
m53
m40    The line only feeds ``a_commits_disjoint``, so the kill shows that this assertion fires and
       nothing about the tests' checks.
m48    At the small build the holder still lets go at its second commit, so only
       ``a_hold_count_bound`` sees the fault. At full size the holder lets go after two commits
       instead of eight, which ``alloc_hold_count_full`` catches with its own checks on a copy
       built without the assertion.
====== =====================================================================================
