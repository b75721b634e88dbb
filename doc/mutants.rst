Mutant testing
==============

We measure how well the tests catch real faults by planting one-line faults (mutants) in a copy
of the RTL and running one test against each. The first 30 lines were drawn at random, once, and
later draws added rows. All are kept in ``dv/mutants/mutants.tsv`` together with the fault and the
test that should catch it. Every row in
that table is a deliberate test bug. None of them is ever applied to the RTL in the repository.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads the ``rtl/gd_*.sv`` files of the committed tree, leaving out the
packages and the RAM, clock and reset wrappers. It keeps the lines of logic on which one of the
operators below applies, and it skips declarations, loop headers, instance connections, assertions
and the reset branch of data registers. A line counts as control when it is a condition or a case
item, or when it writes a state, counter, handshake or credit register, and as data otherwise.
The candidates of each kind are shuffled with ``shuf`` fed from a fixed pseudo-random stream, then
taken one unit at a time so that the rows spread over every unit. We take 15 control and 15 data
lines.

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

Units with a testbench of their own (alloc, csr, ibuf, reconf) get their small-build unit test.
The drop unit gets ``top_mtu_violation_small`` and every other unit ``top_uc_random_small``.

The table was committed before the first run. A row leaves it only when its line no longer exists
or the mutant does not build, and later draws only add rows (``draw.py --drop-gone`` and
``draw.py --add N --seed S``). Row m20 left because a later change to ``gd_ibuf_store.sv`` removed
its line, and m31 was drawn with a second seed to replace it. Row m19 left in the same way when
the retimed voq no longer had its link write enable line, and m32 (route, an adaptive group port
read one bit off) was drawn in its place with the seed ``gaida-sw mutants draw 2``. Its drawn
test, ``top_uc_random_small``, marks no VL adaptive, so the row names
``top_adaptive_spread_small``, which kills it. The first draw read the working
copy, which then held allocator and tx edits that were not yet committed, so that draw cannot be
repeated from any commit. Since then ``draw.py`` reads only the committed tree. When the
pipelined allocator replaced the one-stage one, the text of m18 had moved from line 39 to line 51
of ``gd_alloc_elig.sv`` and the row was given its new line, and m29 left because its line in
``gd_alloc_match.sv`` was gone. m33 (reconf, a watchdog limit compare inverted) was drawn as a
data row in its place with the seed ``gaida-sw mutants draw 3``.
When the token gate table moved from ``gd_alloc_elig.sv`` into ``gd_alloc.sv``, under the
name ``tok_gate_wide``, the text of m18 was gone, so m18 left the table and m34 (tx, a debit VL
count decremented instead of incremented) was drawn as a data row with the seed
``gaida-sw mutants draw 4``. The 19 rows whose text had moved were given the line where it now
stands, the nearest one where the text occurs twice.

When the request stage moved into voq and the allocator took its claims, six rows (m35 to m40) were
added from the files that hold that logic alone (``draw.py --add 6 --files`` with
``gd_voq_req.sv``, ``gd_alloc_elig.sv``, ``gd_alloc_req.sv``, ``gd_alloc_match.sv``,
``gd_alloc_hold.sv`` and ``gd_alloc_ucres.sv``, seed ``gaida-sw mutants draw 5``). Rows drawn from
``gd_voq_req.sv`` name ``voq_req_small``. route's new logic is one select of the SL-to-VL map, on
which no operator of the list applies, so route got no new row. m40 landed in the logic that only
feeds the assertion ``a_commits_disjoint``, so its kill shows that the assertion fires and says
nothing about the tests' checks. m35 (the accept pointer of an input moved on the wrong kind of
commit) survives its drawn test, ``alloc_small``, and every other allocator unit test, and
``top_mc_gated_net`` and ``top_mc_copy_fall_net`` kill it, so the row names ``top_mc_gated_net``. m37 (a multicast request of an input left out after a
grant of another of its queues) only delays a multicast head by one cycle behind a one-cell
unicast of its input and survived every allocator and multicast test, so the allocator case
``alloc_mc_after_uc`` was written from the allocator design's stage rules, and the row names it.
When the credit hold was built, the per-output flag in ``gd_voq_req.sv`` stopped reading
``uc_fit_q``, so the line of m39 was gone and m39 left the table (``draw.py --drop-gone``). A data
row was drawn in its place from ``gd_voq_req.sv`` with the seed ``gaida-sw mutants draw 6``. It
landed in the report's check for plain figures, which no claim of the main group reaches, and it
survives its drawn test, ``voq_req_small``. ``voq_req_credit_small`` kills it (7 failed checks,
run by hand on a copy of the commit, not by ``make mutants``), so the row names that test. It was
drawn as m41 beside the six rows below, which took the same numbers, so it is m47 in the table.
The registered flags moved m39 to ``starve_d``, the input of the new flag register, but in the
merged request stage that line has no fit term either, so m39 stays out of the table. The rows
whose text moved were given the lines where it now stands.

When tx came to take the credit hold two cycles late (allocator design, Credit hold, Cycle by
cycle), the report's check for plain figures came to read a shift register of the claims instead
of two flops, so the text of m47 was gone and the row left the table (``draw.py --drop-gone``). A
data row was drawn in its place from ``gd_voq_req.sv`` with the seed ``gaida-sw mutants draw 7``.
``draw.py`` numbers a new row after the highest one left, so it is m47 again. It swaps ``==`` for
``!=`` in the match of the dequeued queue that clears a head's starving flag, and its drawn test,
``voq_req_small``, kills it. The rows whose text the reach figure, tx's lag and the merge of the
stress cases moved (m03, m05, m06, m10, m14, m22, m26, m30, m34 and m36) were given their new
lines.

Six more rows (m41 to m46) were drawn from the newer allocator and route files at commit 6506594
(``draw.py --add 6 --files`` with ``gd_alloc_hold.sv``, ``gd_alloc_ucres.sv``,
``gd_alloc_mcres.sv``, ``gd_alloc_elig.sv`` and ``gd_route.sv``, seed ``gaida-sw mutants draw
6``). Two landed in ``gd_alloc_elig.sv``, one in ``gd_alloc_ucres.sv`` and three in route, and
none in ``gd_alloc_hold.sv`` or ``gd_alloc_mcres.sv``. Two of them name another test than the one
they were drawn with.

m44 inverts route's compare of the current bank against the bank it saw last. Its drawn test,
``top_uc_random_small``, never swaps the banks and passes with the mutant. ``top_reconf_small``,
``top_held_across_swap_small`` and ``top_reconf_back_to_back_small`` swap them, and each fails
with a unicast packet leaving on a port outside its output set, so the row names
``top_reconf_small``.

m43 sets ``counted`` to one in the unicast hold stage where the stage clears it. By the allocator
design (Starvation reservation, Holder) the holder of an output lets go once it has made
``NUM_VLS`` data commits on that output in its hold, so its unicast or multicast commits on other
outputs must not count. The mutant survives ``alloc_small``, ``alloc_starve_small``,
``alloc_starve_cells_small``, ``alloc_kept_out_small`` and ``alloc_between_holds_small``, so we
wrote the allocator case ``alloc_hold_count`` from that rule. Input 0 keeps output 2 busy with its
longest packet while input 1 holds the output for one flagged head on every VL. The busy output is
not live in the rounds, so input 1 goes on committing elsewhere, one-cell unicast packets to
output 0 in the first variant and multicast packets to outputs 0 and 3 in the second. A head of input 3 is
flagged once the hold stands. The case checks from its own commit log that input 1's flagged
heads all commit on output 2 before any other input does, and that input 1 really committed
elsewhere (at least ``NUM_VLS`` times) while it held the output. With the mutant, input 3 commits
on output 2 five cycles ahead of input 1's last flagged head in both variants. A copy of the case
without input 1's traffic to other outputs (outside the repository) passes its order checks on
the mutant, so it is those other commits that end the hold early. The row names
``alloc_hold_count_small``.

Six rows (m48 to m53) were drawn from the files of the credit hold at commit aaf780e (``draw.py
--add 6 --files`` with ``gd_alloc_ucres.sv``, ``gd_voq_req.sv``, ``gd_tx_credit.sv``,
``gd_alloc.sv`` and ``gd_alloc_mcres.sv``, seed ``gaida-sw mutants draw 8``). Two landed in
``gd_voq_req.sv``, two in ``gd_tx_credit.sv`` and one each in ``gd_alloc_ucres.sv`` and
``gd_alloc_mcres.sv``. The table was committed with them before any of the six was run. Five
are killed, two of them by another test than the drawn one and one by a new case, and one is
proved equivalent.

m50 (voq, the report's test for a standing credit hold inverted) and m53 (tx, a debit's own part
taken into the window with the wrong sign) are killed by their drawn tests. ``voq_req_small``
fails on the reports, and in ``top_uc_random_small`` tx sends packets without credit and
``a_pool_rule`` fires.

m52 (voq, the bar of a next entry inverted) survives ``voq_req_small``, whose main group sets no
credit hold. ``voq_req_credit_small`` kills it with next entries requested on the barred channel
and withheld on the other VLs of the held output, so the row names that test.

m48 (alloc, the holder's commit count decremented) survives ``alloc_small``. At the small build
the count is two bits wide and goes from 0 to 3 instead of 1, and the holder still lets go at its
second commit (``NUM_VLS`` is 2), so the release does not change and only ``a_hold_count_bound``
can see the fault. ``alloc_credit_hold_small``, ``top_credit_hold_small`` and
``top_credit_hold_vl_small`` fail on that assertion, and the row names the first. At full size the
holder lets go after two commits instead of eight. We ran a copy with the mutant and without the
assertion (outside the repository) to see whether the tests' own checks notice that.
``alloc_hold_count_full`` did, with input 3 committing on output 2 seven cycles before the
holder's last flagged head, while ``alloc_credit_hold_full``, ``alloc_starve_full`` and the small
``credit_hold`` case passed.

m51 (alloc, ``fresh_d`` set in every cycle) keeps a multicast reservation until its queue commits,
however long its head stays not ready. It survived ``alloc_small``, the five credit hold tests,
``alloc_mcres_small``, ``alloc_mc_after_uc_small``, ``top_mc_copy_fall_small``,
``top_mc_copy_fall_net``, ``top_mc_gated_small`` and ``top_mc_gated_net``. The reservation test
checked that a clear keep bit is ignored in the first cycle of a hold, but never that it releases
the holder after that cycle (allocator design, Multicast reservation (R)). We added that case to
``alloc_mcres_small``. Input 0 takes slot 0 while input 2 waits on slot 5, the hold stays on a set
keep bit, and a clear keep bit in its third cycle must release it with no commit, after which
input 2 is taken. The mutant fails three of its checks, so the row names ``alloc_mcres_small``.

m49 (tx, ``head_c_q`` reset to all ones) survives its drawn test and the five credit hold tests.
``head_c_q`` is loaded in every cycle out of reset and read only by ``pool_room_q``, which reaches
``spare_q`` and ``exact_q`` only while ``pool_valid_q`` is set. That bit cannot be set before the
second cycle after reset, because ``credit_q`` comes out of reset clear, and by then both copies
hold the same value. ``dv/mutants/equiv.sh`` proves this with its ``dprove`` engine (see
Survivors), so the row is listed as proved in ``dv/mutants/equivalent.tsv``.

Running
-------

``make mutants`` runs ``dv/mutants/run.sh``. It takes a snapshot of the committed tree and first
runs every test named in the table on the unchanged snapshot, because a row whose test already
fails proves nothing. Each row then gets its own copy under ``build/mutants/rows/``. The old text
is looked up at its line, or at the nearest line with exactly that text when the file has moved,
and a row whose text is gone is reported as gone. The changed copy is built once without running,
so a build error is reported as such and never as a kill. The test then runs with a wall-clock
limit of 900 s.

A row is killed when its test fails, including by the testbench's own cycle watchdog. It survives
when the test passes. A wall-clock time-out, a build error or a test that fails on the unchanged
tree is reported apart and never counted as a kill. The results go to
``build/mutants/results.tsv``, and the target fails while any row survives or could not be run.
A survivor can be listed in ``dv/mutants/equivalent.tsv`` (id, status, reason) as proved
equivalent, as waived, or as open. An open row is a known issue and is listed there. The target
fails while any unlisted row survives, or when more than two rows are waived. Four rows run at a
time, and the 36 rows took 119 s inside ``make ci``.

Results
-------

.. list-table:: Mutant results (``make mutants`` at commit 600091e for m01 to m40, ``dv/mutants/run.sh`` at commit 28503d2 for m39 and m41 to m46, at commit c1cd104 for m47, and at commit 546beb5 for m48 to m53)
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
   * - m39
     - voq
     - ``starve_d[o] |= uc_flag[o*NUM_VLS+v] && uc_ready_q[o*NUM_VLS+v] && uc_fit_q[o*NUM_VLS+v];``
     - ``starve_d[o] |= uc_flag[o*NUM_VLS+v] || uc_ready_q[o*NUM_VLS+v] && uc_fit_q[o*NUM_VLS+v];``
     - voq_req_small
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


Of the 48 rows, 44 are killed, m09 and m49 are proved equivalent and m10 and m22 are waived, with
the reasons in ``dv/mutants/equivalent.tsv``. The whole table has not been run by ``make mutants``
since m41 to m53 were added. The table gives the test each row runs now.

Survivors
---------

The first run, on commit 2e3f312, had 18 of its 30 rows killed and 12 surviving. Each survivor
has since got a test that its row names, a proof or a waiver, except m18, whose line is gone.
What the survivors of that run showed is kept below.

Two survivors are caught by tests that are already in the suite, though not by the test their row
names. m11 (drop, packet condition inverted) fails 13 tests, among them
``top_faulty_reconf_small``, because with no faulty output and no dead link the drop stage passes
the route result through unchanged in ``top_mtu_violation_small``. m26 (switch, drop causes ANDed)
fails 15 tests, among them ``top_mtu_violation_small``, while ``top_uc_random_small`` never drops
a packet.

Six survivors pass all 33 of those tests and show a gap in the tests:

- m06 (voq). The route FIFO only fills when a route result comes ahead of its head cell. A probe
  in a copy showed that the FIFO stayed empty through six top-level tests, while the head-cell
  FIFO held entries in every one. Either a test has to delay the head cell, or it has to be shown
  that the case cannot happen at the switch level.
- m14 (tx). Unicast packets are no longer counted in CNT_PKTS_OUT. No test reads that counter.
- m15 and m28 (route). The initialization sweep sets the multicast table to all ones, or leaves
  it unwritten, instead of invalid. Every test writes each group it uses before sending to it.
- m17 (route). A unicast table write to an index in the upper half of the table lands in the
  lower half. The tests never read back or route through both halves.
- m18 (alloc). The token gate of the highest VL stays closed, so a new packet on that VL waits
  for the bank swap. The alloc testbench never opens the gate of that VL alone for a new packet.

Four survivors look equivalent:

- m09 (rx). ``flit_eop_q`` is reloaded in every cycle and read only while ``take`` is high, which
  needs ``link_prev_q``, and ``link_prev_q`` stays low for two cycles after reset. The miter check
  below passes for ``gd_rx`` at the small build.
- m10 (switch). ``init_done`` takes the OR instead of the AND of the route init-done bits. All the
  route instances run the same sweep from the same reset, so the bits are always equal. This was
  reasoned only, because a proof needs the whole switch.
- m22 (tx). ``pool_q`` is set to all ones instead of zero while the link is down. The pool valid
  bit is cleared there too and holds the exact credit figure at zero until a pool advertisement
  overwrites ``pool_q``.
- m03 (tx). ``pool_valid_q`` comes out of reset set. With ``pool_q`` at zero the exact figure
  cannot rise above zero, because each VL's headroom is at most the sum of the reserves that is
  taken off the pool. At the switch level the link is also down after reset (``port_en_o`` is
  low), which clears the bit. The outputs stay the same, but with the link up at reset and a
  reserve advertised before the pool, the ``a_pool_rule`` assertion would fire, so a test of
  ``gd_tx_credit`` alone with assertions on could tell the two apart.

eqy cannot settle these rows. It matches registers by name and compares the logic between them,
and a probe with a single register whose reset value was changed from 0 to 1 came back as proved
equivalent. A reset-value fault is therefore outside what eqy checks here, and its passes on such
rows are not counted.

``dv/mutants/equiv.sh ID MODULE`` checks a row with a SymbiYosys miter instead. Both the original
module and the mutant start in their reset state, their outputs are compared in every cycle, and
``abc pdr`` searches for an unbounded proof. Registers without a reset start at zero in both
copies, which is narrower than "any common start value", so a pass is a proof for that start only.
As a check of the method, m23 (rx) and m07 (reconf, a reset value) both fail it with a
counterexample, as their tests do. For m09 it passes. For m22 and m03 on ``gd_tx_credit`` the
engine had not decided after 15 minutes, which leaves both rows unproved.

With ``ENGINE=dprove`` the script builds the same miter and hands it to ABC's ``dprove``, which
merges matching registers by k-step induction before it searches for a proof. It passes only on
"Networks are equivalent", and an undecided run counts as a failure. As a check of this engine,
m07 and m23 fail it and m09 passes, as with ``abc pdr``, and m53, a killed row in
``gd_tx_credit``, fails it too. It proved m49 at the small build in 40 s, where ``abc pdr`` had
not decided after 15 minutes. For m22 and m03 it was undecided too, after 188
s and 114 s. The equivalence checker of the flow was not run on m49, because it gave no answer on
m03 in the same module.

Current state
-------------

After the first run, new directed tests were added for the test gaps, and the rows m11, m14, m15,
m17, m18, m26 and m28 now name the test that kills them. The last two rows that stayed open were
then closed with unit tests of their own:

- m06 (voq). At the switch level a route result comes out of route and drop four cycles after
  its header leaves rx, while the head cell reaches voq one or two cycles after the same flit, so
  the route FIFO of voq never holds an entry there. ``voq_small`` drives voq alone with route
  results and head cells on their own schedules, a head cell up to six cycles late or three
  cycles early, and compares every queue head with the descriptors it sent. When the first route
  result waits for its head cell, the mutant pops a FIFO slot that was never written, and the head
  checks fail, as does the known-value assertion on the descriptor array's write enable.
- m03 (tx). ``tx_credit_small`` drives ``gd_tx_credit`` alone and resets it while the link stays
  up, with the receiver's RESERVE messages arriving in the first cycle after the reset and POOL
  a few cycles later, as happens when a reset comes just after link-up and the link layer drops
  the link only later. The mutant fails the ``a_pool_rule`` assertion from the first RESERVE
  until POOL. Its outputs are the same as the design's (the credit stays at zero until POOL in
  both, as the reasoning above predicted), so this row is killed by the assertion and not by the
  testbench's credit checks. The equivalence checker of the flow (``tools/``), run on the
  synthesized mutant of ``gd_tx_credit`` against the original from reset, gave no answer within
  a budget of 900 s, nor of 2,400 s in a second run, so the row was not proved either way.

``make mutants`` at commit 86c7f99 gave 27 killed, one proved equivalent and two waived, and at
commit bdc462d, after the pipelined allocator, the starvation hold and m05's new case, the same
(m34 in place of m18):

.. list-table::
   :header-rows: 1
   :widths: 8 12 80

   * - id
     - status
     - reason
   * - m09
     - proved
     - The SymbiYosys miter of ``gd_rx`` against the committed module passes from reset. It stands
       in for eqy, which passed a register with reset value 0 against one with reset value 1 in a
       trial, so its answers were not used.
   * - m10
     - waived
     - The route replicas are identical and leave their initialization sweep in the same cycle.
   * - m22
     - waived
     - ``pool_q`` is read only while ``pool_valid_q`` is set, and every write that sets the valid
       bit also loads ``pool_q``.

After the pipelined allocator, the changed rows and m05 were run with ``dv/mutants/run.sh`` on a
table of those rows alone, at commit b313601 for m18 and m33:

======  ========================  ======================================================
Row     Test                      Result
======  ========================  ======================================================
m18     top_gate_top_vl_small     killed, a new packet on VL 1 is not delivered after its
                                  token
m33     reconf_small              killed, the watchdog fires with no stuck channel
m05     alloc_small               survived at b313601, because no case needed the
                                  multicast reservation. Killed at 2e8a1c3, where the
                                  multicast among four streams waits 400 cycles with the
                                  mutant and at most 24 without
======  ========================  ======================================================

The other rows were not run again.

At commit e0367f6, with the rows on their new lines, the rows of the allocator and voq and the new
m34 were run with ``dv/mutants/run.sh`` on a table of those rows alone, two at a time. The unchanged
tree passed ``alloc_small``, ``voq_small`` and ``top_uc_random_small`` first.

======  ========================  ======================================================
Row     Test                      Result
======  ========================  ======================================================
m05     alloc_small               killed, the multicast among four streams is granted
                                  after 400 cycles
m06     voq_small                 killed by ``a_we_known`` of the descriptor array
m30     top_uc_random_small       killed by ``a_waddr_in_range`` of the link array
m34     top_uc_random_small       killed by ``a_debited_by_vl`` in tx
======  ========================  ======================================================

The 11 rows whose test is a unit testbench of csr, ibuf, reconf or ``gd_tx_credit`` (m01, m02,
m03, m07, m12, m13, m16, m21, m27, m31 and m33) were run the same way at commit e0367f6, after
their five tests passed unchanged, and all 11 were killed. The 15 rows that run a top-level test
were not all run at this commit.

After the allocator's commit rate changed, m05 survived ``alloc_small``: the multicast among four
streams was granted after at most 7 cycles with the mutant as without it, because its two outputs
now free together. ``alloc_small`` gained a case in which the multicast's own input streams
one-cell packets to one output of its mask, which voids the multicast request in every round
until the reservation stops that stream. At commit 4239b03 m05 was run alone with
``dv/mutants/run.sh`` on a table of that row, after the unchanged tree passed ``alloc_small``:

======  ========================  ======================================================
Row     Test                      Result
======  ========================  ======================================================
m05     alloc_small               killed, the multicast behind its own input's stream is
                                  not granted in 400 cycles in any of 4 tries, against at
                                  most 23 cycles without the mutant (bound 26)
======  ========================  ======================================================

At commit 28503d2 the six new rows and m39, on its new line, were each run alone with
``dv/mutants/run.sh`` on a table of that row, and m43 and m44 were also run against the tests they
survive or that kill them besides the one their row names. Every test passed on the unchanged
tree first.

======  ==============================  ================================================
Row     Test                            Result
======  ==============================  ================================================
m39     voq_req_small                   killed, the starving flag of output 1 is set
                                        where the request stage model has it clear
m41     alloc_small                     killed, multicast copies are debited on outputs
                                        outside the model's copy sets
m42     top_uc_random_small             killed by ``a_lookup_gets_uc`` in route
m43     alloc_hold_count_small          killed, input 3 commits on output 2 five cycles
                                        before the holder's last flagged head, beside
                                        unicast and beside multicast commits elsewhere
m43     alloc_small,                    survived
        alloc_starve_small,
        alloc_starve_cells_small,
        alloc_kept_out_small,
        alloc_between_holds_small
m44     top_reconf_small,               killed, a unicast packet leaves on a port outside
        top_held_across_swap_small,     its output set
        top_reconf_back_to_back_small
m44     top_uc_random_small             survived
m45     alloc_small                     killed, the packet of the first case is not
                                        granted exactly once
m46     top_uc_random_small             killed, the traffic does not drain within the
                                        testbench's 200,000 cycles (480 packets left)
======  ==============================  ================================================

At commit bafd96b, the merge of the credit hold with the registered flags, the rows in the request
stage and the unicast hold stage files that the merge resolved by hand (m05, m36, m43 and m47) were
each run alone with ``dv/mutants/run.sh`` on a table of that row. Each baseline passed first. The
rows in ``gd_alloc_match.sv`` and ``gd_alloc_elig.sv``, which merged without a conflict, were not
run.

======  ==============================  ================================================
Row     Test                            Result
======  ==============================  ================================================
m05     alloc_small                     killed, the multicast behind its own input's
                                        stream is not granted in 400 cycles
m36     voq_req_small                   killed, an output's VL requests miss the
                                        multicast copy's VL
m43     alloc_hold_count_small          killed, input 3 commits on output 2 before the
                                        holder's last flagged head
m47     voq_req_credit_small            killed, the report is valid where the request
                                        stage model has none
======  ==============================  ================================================

At commit c1cd104, with tx's lag and the reach figure, the rows named above whose lines moved and
the new m47 were each run alone with ``dv/mutants/run.sh`` on a table of that row. Each baseline
passed first. m10 and m22 are waived in ``dv/mutants/equivalent.tsv`` and were not run, and m22's
reason still holds, because the reach figure reads ``pool_q`` only while ``pool_valid_q`` is set.

======  ==============================  ================================================
Row     Test                            Result
======  ==============================  ================================================
m03     tx_credit_small                 killed by ``a_pool_rule``
m05     alloc_small                     killed, the multicast behind its own input's
                                        stream is not granted in 400 cycles
m06     voq_small                       killed by ``a_we_known`` of the descriptor RAM
m14     top_traffic_counters_small      killed, the packet and unit counters of the
                                        outputs fall short
m26     top_mtu_violation_small         killed, no MTU drop is counted
m30     top_uc_random_small             killed by ``a_waddr_in_range`` of the link RAM
m34     top_uc_random_small             killed by ``a_debited_by_vl`` in tx
m36     voq_req_small                   killed, an output's VL requests miss the
                                        multicast copy's VL
m47     voq_req_small                   killed, the starving flags differ from the
                                        request stage model's
======  ==============================  ================================================
