Formal proofs
=============

SymbiYosys checks two units where simulation most easily misses a fault: the token gating of
reconf and the cell accounting of ibuf. Each unit is wrapped, unchanged, in a harness in
``formal/``. The harness turns free inputs into a legal environment, so the prover needs no
assumption other than reset in the first cycle, and it keeps a shadow state (the expected start
outcome, which tokens have gone, the owner of every cell) that the properties compare against.
The RTL's own assertion macros are compiled out for the prover, because Yosys reads only an
immediate assertion or a clocked ``assert property`` of one expression.

Every property is written once with the ``GD_FV_CHECK(name, antecedent, consequent)`` macro of
``formal/gd_fv.svh``. Under ``FORMAL`` it becomes a clocked assertion of
``!rst_ni || !antecedent || consequent``, and otherwise the same property as concurrent SVA,
``antecedent |-> consequent`` with ``disable iff (!rst_ni)``. ``make formal`` runs every
``.sby`` file in ``formal/`` and fails on a failed, undecided or timed-out run.

Runs
----

=========================== ========================== ================================ ============
run                         properties                 kind                             engine
=========================== ========================== ================================ ============
``gd_reconf``               all reconf properties      full proof                       abc pdr
``gd_ibuf_freelist_depth4`` free list, 4 cells         full proof, k-induction of       smtbmc yices
                                                       length 2
``gd_ibuf_freelist_depth8`` free list, 8 cells         bounded, 26 cycles from reset    abc bmc3
``gd_ibuf_cells``           ibuf cells and credits     bounded, 25 cycles from reset    abc bmc3
``gd_ibuf_overrun``         a_no_overrun               bounded, 33 cycles from reset    abc bmc3
``gd_ibuf_full_cells``      ibuf cells, credits and    bounded, 40 cycles with the fill abc bmc3
                            free lists
``gd_ibuf_full_overrun``    a_no_overrun               bounded, 46 cycles with the fill abc bmc3
=========================== ========================== ================================ ============

A bounded depth counts cycles from reset, the reset cycle included.

=============== ====================================================================
harness         build
=============== ====================================================================
reconf          small build: 4 ports, 2 VLs, so 8 input and 8 output channels
ibuf            4 ports, 2 VLs, 64-byte flits and ``GD_CELLS=16`` (two banks of 8
                cells), which is below the 64-cell minimum of the build range
free list       one bank of ``gd_ibuf_freelist``, 4 and 8 cells deep
=============== ====================================================================

The ibuf runs use 16 cells because they are bounded, and at 64 cells the free lists alone take 32
cycles to fill. Packets are limited to 5 flits (MTU 256).

Environment of reconf
---------------------

The harness drives reconf as the rest of the switch may, following the Reconfiguration section of
the interface specification:

* dependency masks and ACTIVE_VLS change only in IDLE cycles (a mask written in the start cycle
  takes effect in the first ACTIVE cycle);
* from the start cycle to the completion a processed input channel stays processed, and no link
  comes up;
* tx reports a start token or a reconfiguration token as sent only while reconf requests it and
  the link is up;
* start tokens arrive only on ports whose link is up, with any epoch, together with register
  starts, EPOCH writes and BANK_SWAP writes in any cycle.

Environment of ibuf
-------------------

The sender keeps the credit rule of the Credits section against the RESERVE and POOL messages
that ibuf itself advertises. The reserve (0 to 15 units) and the VL count are set before the link
comes up, and the link then stays up. Packets are complete, with a length that matches their
flits, and rx refuses nothing (no early returns, no token credit, no packet count events, and the
room that ibuf reports to rx is not used). The VOQ grants any packet that ibuf has reported and not
yet granted, in any order, as discard or read, as soon as the read engine is free or finishing.
Room on the outputs is free. The VL_CAP limit is not applied, which only widens what the sender
may do.

With the parameter ``FILL`` set, the harness first drives a fixed fill. The link comes up with no
reserve, the sender sends packets of 5, 5, 5 and 1 flits on VL 0 back to back, and the VOQ grants
nothing until every cell is held. From the cycle after that, every input is free again as above.
``a_fill_reached`` checks that every cell is held by cycle 36. A bounded run with ``FILL`` set
therefore starts its free part from a full buffer, a sender with no credit left and 4 packets
waiting.

Once the free list has filled after reset, its harness may pop in any cycle in which a cell is
offered and push back any cell it holds.

Properties
----------

reconf, ``formal/gd_reconf_fv.sv``:

==================== ==================================================================
property             meaning
==================== ==================================================================
a_target_follows_cur the target epoch is always the current epoch plus one
a_state_matches      ACTIVE, current epoch and bank follow the start table: a start only
                     from IDLE with epoch current plus one, epoch and bank moving only at
                     completion or by EPOCH and BANK_SWAP writes while IDLE
a_swap_when          the bank swap pulse comes at completion or on BANK_SWAP while IDLE
a_start_events       duplicate, stale and overlapping starts are reported as the table
                     says, with several starts in one cycle judged by the first port and
                     then the register, unless a port brings a reconfiguration token of
                     epoch current plus one while IDLE, which starts with nothing else
                     counted
a_done_once          one completion per start, only while ACTIVE
a_done_when_closed   completion only when every input channel is processed and every output
                     channel has sent its token or is inactive
a_done_in_time       completion at most 2 cycles after that condition holds
a_start_flood        the first ACTIVE cycle requests a start token on every port that was up
                     at the start
a_start_req_active   start tokens are requested only while ACTIVE
a_down_held          a port that was down at the start is held out of service
a_idle_released      no port is held while IDLE
a_req_mask_processed a token request only when every input channel of the mask is processed
a_req_start_gone     a token request only after the start token of that port has gone
a_req_once           no token request before the start or after the token was sent
a_req_in_time        the request comes at most 2 cycles after mask and start token allow it
a_gate_after_token   the gate of a live output channel opens only after its token was sent
a_gate_opens         the gate is open from the cycle after the token was sent
a_gate_open_idle     every gate is open while IDLE
==================== ==================================================================

The channel properties are checked on each of the 8 output channels.

ibuf, ``formal/gd_ibuf_fv.sv`` and ``formal/gd_ibuf_freelist_fv.sv``:

===================== =================================================================
property              meaning
===================== =================================================================
a_cells_conserved     free cells in both free lists plus cells held by packets is CELLS
a_held_counted        the count of held cells matches the shadow's owned cells
a_list_distinct       no cell is twice in a free list (array, read register or head slots)
a_list_unheld         no cell in a free list is held by a packet
a_list_shape          free-list pointers and counts agree, and during the fill after
                      reset the array holds the cells written so far in order
a_alloc_free_cell     a flit is never written to a cell that a packet still holds
a_free_held_cell      a cell is freed only while a packet holds it
a_free_in_order       the read engine frees the cells of the packet in service, in order
a_read_written        the read engine reads only a written cell of its packet, in order
a_read_frees          every read frees the cell it reads
a_depart_all_freed    at departure or the end of a discard, no cell of the packet is held
a_credit_covers_cells the sender's outstanding units are never below the cells held
a_return_departed     a credit return never exceeds the charge of departed packets
a_return_in_time      departed charge is returned within 3 cycles of the last departure
a_no_overrun          a sender that keeps the credit rule never causes OVERRUN
a_fill_reached        with ``FILL`` set, every cell is held by cycle 36
a_pop_not_held        the free list never hands out a cell twice
a_count_free          the free-list count equals the cells not handed out
a_avail_soon          a non-empty free list offers a cell within 2 cycles
a_wait_one            after one cycle without an offer, a cell is in the read register
                      or offered
a_wait_two            after two cycles without an offer, a cell is offered
===================== =================================================================

Together with the counts (a_count_free, or a_cells_conserved for the two banks), a_list_distinct
and a_list_unheld mean that every cell is exactly once either in its free list or held. They are
written as pairwise checks rather than a count of copies per cell, which an induction handles far
more easily. In the ibuf harness, a_list_shape, a_list_distinct and a_list_unheld are checked on
both banks, with the cells held by packets as the shadow sees them, in the cells run with the fill
only, because with them the cells run from reset does not reach its depth in reasonable time. In
the free-list harness they use the cells the harness holds. a_wait_one, a_wait_two and
a_list_shape are the strengthening that the induction of the free list needs. The list entries
are gathered in ``formal/gd_ibuf_freelist_inv.sv`` from the free list's own registers and array
(three head slots), which the harness reads by hierarchical name.

A packet is named in the shadow by its head cell and the parity of that cell's allocations.
The head is freed first, so it can head a new packet while the rest of the old one is still being
read.

What the proofs leave out
-------------------------

The reconf proof and the free list of 4 cells hold for every reachable state. The free-list logic
is the same at 8 cells apart from the widths, but k-induction there did not finish in time, so the
8-cell run is bounded. Its 26 cycles cover the fill (8 cycles) and 17 cycles of pops and pushes.

The ibuf properties are bounded only. A k-induction of length 3 of the ibuf harness, with the
free-list invariants added, fails in its induction step on ``a_return_in_time``. Closing it would
take invariants that tie the read engine, the link and count arrays and the credit manager to the
shadow, which are not written.

The runs from reset cover the fill of the free lists (8 cycles), the credit advertisement and the
first packets. The sender's first flit comes at about cycle 14, the first packet departs at cycle
20, and at most 7 cells are held at once. The runs with the fill start their free part from a full
buffer, which leaves the cells run about 7 free cycles and the overrun run about 13. That is room
for the first grants, reads and frees, the first credit returns and, in the overrun run, the
sender's next flits into freed cells while the buffer is nearly full. A whole drain and refill of
the buffer is not reached.

Random simulation of the harnesses
----------------------------------

``formal/tb_fv.sv`` drives the harnesses from random inputs, so that every property also runs as
concurrent SVA in the simulator, together with the RTL's own assertions. It runs the reconf
harness, the ibuf harness, a second ibuf harness with ``FILL`` set on the same inputs, and the
free-list harness at 8 cells, for 20,000 cycles with a reset in the middle. It is
``formal_harness_small`` in ``make test`` (``formal/tb_fv.f``, top ``tb_fv``), and it fails if an
assertion fires, if no start, completion, token, departure, discard or free-list pop was seen, or
if the fill did not complete after each reset. With ``+bank_run`` the VOQ prefers one-cell packets
of bank 0 and the sender sends every cycle.
