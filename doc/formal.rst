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

Sizes
-----

=============== ====================================================================
harness         build
=============== ====================================================================
reconf          small build: 4 ports, 2 VLs, so 8 input and 8 output channels
ibuf            4 ports, 2 VLs, 64-byte flits and ``GD_CELLS=16`` (two banks of 8
                cells), which is below the 64-cell minimum of the build range
free list       one bank of ``gd_ibuf_freelist`` at depth 4 and at depth 8
=============== ====================================================================

The ibuf runs use 16 cells because the bounded runs start from reset, and at 64 cells the free
lists alone take 32 cycles to fill, which is beyond the depths reached here. Packets are limited to
5 flits (MTU 256).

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
flits, and rx refuses nothing (no early returns, no token credit). The VOQ grants any packet that
ibuf has reported and not yet granted, in any order, as discard or read, as soon as the read engine
is free or finishing. Room on the outputs is free. The VL_CAP limit is not applied, which only
widens what the sender may do.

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
                     then the register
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
a_pop_not_held        the free list never hands out a cell twice
a_count_free          the free-list count equals the cells not handed out
a_avail_soon          a non-empty free list offers a cell within 2 cycles
===================== =================================================================

A packet is named in the shadow by its head cell and the parity of that cell's allocations.
The head is freed first, so it can head a new packet while the rest of the old one is still being
read.

Results
-------

Measured with ``make formal`` on two cores. The whole target takes about 70 seconds.

======================= ========================== =================== ========== ====== ======
run                     properties                 kind                engine     time   result
======================= ========================== =================== ========== ====== ======
gd_reconf               all reconf properties      full proof          abc pdr    5 s    pass
gd_ibuf_freelist_depth4 free list, depth 4         full proof          abc pdr    12 s   pass
gd_ibuf_freelist_depth8 free list, depth 8         bounded, 26 cycles  abc bmc3   38 s   pass
gd_ibuf_cells           ibuf cells and credits     bounded, 25 cycles  abc bmc3   26 s   pass
gd_ibuf_overrun         a_no_overrun               bounded, 33 cycles  abc bmc3   9 s    pass
======================= ========================== =================== ========== ====== ======

A bounded depth counts cycles from reset, the reset cycle included.

What the bounded runs reach
---------------------------

The ibuf runs start from reset, and the free lists take 8 cycles to fill and the credit
advertisement a few more, so the sender's first flit comes at about cycle 14. Within the 25 cycles of the cells run the first
packet departs (cycle 20), the first credit returns (cycle 22) and at most 7 cells are held at
once. No cell is yet handed out a second time as the head of a packet, and neither the buffer nor
the skid is ever full. The bounded ibuf results therefore say nothing about a full buffer. In
particular the known overrun with back-to-back one-cell reads from one bank (see Known issues)
needs a nearly full buffer and lies beyond the overrun run's depth. Longer bounds grow quickly:
a cells run of 26 cycles had not finished after two minutes.

The free list of 8 cells is bounded for the same reason, but the same harness proves the free list
fully at depth 4, where the logic is the same apart from the counter widths.

Random simulation of the harnesses
----------------------------------

``formal/tb_fv.sv`` drives both harnesses from random inputs, so that every property also runs as
concurrent SVA in the simulator, together with the RTL's own assertions. It runs 20,000 cycles
with a reset in the middle, from ``formal/tb_fv.f`` with top ``tb_fv``, and fails if an assertion
fires or if no start, completion, token, departure or discard was seen. With ``+bank_run`` the VOQ
prefers one-cell packets of bank 0 and the sender sends every cycle, which aims at the known
overrun. Seeds 1 to 6 passed without it and seeds 1 to 4 with it, and none of them overran
16 cells.
