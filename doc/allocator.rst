Allocator
=========

The allocator matches input ports to output ports once per cycle, one whole packet per grant.
Each allocation runs two rounds of separable matching (``ALLOC_ITERS`` = 2). Requests are formed
and registered a cycle ahead of the first round, the first round runs and commits its grants in
the next cycle, and the second round runs one cycle later over the inputs and outputs that the
first round left free. The second round of one allocation therefore runs beside the first round
of the next, and a second-round grant commits only where that first round, its discard slot and
the multicast reservation leave its input and outputs alone. Every register that a grant changes
is written from the commits of both rounds, so the next cycle sees all of them.

The design has exactly two rounds, so ``GD_ALLOC_ITERS`` is 2 and other values will be refused
at elaboration. This document describes the design to be built. The current RTL still matches in
one cycle, now with both rounds in that cycle (``GD_ALLOC_ITERS`` = 2 in every shipped build), and
is described under Current RTL.

Terms
-----

A grant *commits* in the cycle in which it is written into the dequeue, debit and grant
registers and into the hold state. A commit is final. A grant that a round finds but that does
not commit has no effect outside the allocator.

Cycle *t* below is the cycle of the first round of allocation *n*. Its requests were formed in
cycle *t-1*, and its second round runs in cycle *t+1*.

Pipeline
--------

Every stage below runs in every cycle. The table follows allocation *n* through them.

======  =======  ===========================================  ====================================
Stage   Cycle    Work                                         Registers written
======  =======  ===========================================  ====================================
C       t-2      credit seen by the request stage, from       ``credit_q`` per output and VL,
                 ``avail_i`` less the debit leaving now       ``room``, ``out_up``, ``tok_hold``
V       t-2      output VL choice per output                  ``chosen_vl_q``
R       t-2      multicast wait counters and the switch-wide  ``res_q``
                 reservation, from registered readiness
E       t-1      head judgement, one request per input and    request registers, ``vl_req_q``,
                 output, multicast and discard picks          ``mc_ready_q``
M1      t        first round, discard slot, late checks,      dequeue, debit and pending grant
                 commit                                       registers, hold state, pointers
M2      t+1      second round over the ports left free,       the same registers as M1
                 filter against M1 of allocation n+1, commit
======  =======  ===========================================  ====================================

C, V and R feed E with registered values only, and E feeds M1 and M2 with registered requests.
``room_i``, ``out_up_i`` and ``tok_hold_i`` are registered in C and reach M1 and M2 one cycle old.
That is safe because the read engine still checks room before every flit, tx drops the flits of a
link that is down, and a packet granted in the cycle after a token request only delays the token
by its own flits.
``done_i`` enters only the hold state registers and the late checks at the end of M1 and M2
(see Holds and the late checks). The outputs ``deq_o``, ``debit_o`` and every field of
``grant_o`` except ``valid`` come from registers.

A packet whose head first shows on ``head_i`` in cycle *h* is judged in E at *h*, commits in M1
at *h+1*, is on ``grant_o`` and ``deq_o`` at *h+2* and has its first flit issued by the read
engine at *h+3*. That is one cycle more than the current RTL, which presents the grant
combinationally at *h+1*, so the unloaded header-in to header-out latency is expected to rise
from 15 cycles (``make test``, full size) to 16 cycles, within the 20-cycle target. A packet
that loses the first round and wins the second adds one cycle.

Credit loop
-----------

Credits are counted in 64-byte units. tx subtracts every debit from every VL of its output until
its pool figure settles, and ``avail_i`` in cycle *c* reflects every debit presented on
``debit_o`` up to cycle *c-1*. ``debit_o`` in cycle *c* carries the commits of cycle *c-1*, so
``avail_i`` in cycle *c* reflects the commits up to *c-2*.

Stage C in cycle *c* registers, for every output *o* and VL *v*::

   credit_q[o][v] = min(CREDIT_MAX, max(0, avail_i[o][v] - debit_o[o].units))

so ``credit_q`` in cycle *c+1* reflects the commits up to *c-1*. In stage E the debit leaving in
that cycle is taken off once more::

   credit_e[o][v] = max(0, credit_q[o][v] - debit_o[o].units)

and ``credit_e`` in cycle *t-1* reflects every commit up to *t-2*. Both subtractions take the
whole charge of the actual grant from every VL of the output, as tx does. ``CREDIT_MAX`` is
511 units at full size (9 bits), at least four MTU packets, because at most two debits are taken
off the clamped figure and at most two packets are compared against it. The clamp then never
fails a compare that the true credit passes.

The only commits that E cannot see are those of cycle *t-1*, which run beside it. The hold rules
below allow exactly one kind of commit on an output in two consecutive cycles: two commits from
the same input. An output committed in cycle *t-1* is held by that input's pending packet in
cycle *t*, and no other input can take it then. So a request in M1 needs a credit bypass only when
its own input committed to the same output in *t-1*:

* If the request's own queue was committed in *t-1*, M1 grants the queue's next entry, and E has
  already judged that entry as fitting after the head, with
  ``charge(head) + charge(next) <= credit_e[o][outvl(next)]``. This is exact.
* If another queue of the same input took the output in *t-1* with a one-cell packet, the
  request is granted only if its head fits after one more cell (``head_fit_after``, judged in E
  against ``credit_e``). The commit of *t-1* took at most one cell from every VL of the output,
  so this is safe, and it is exact except when the credit is within one unit of the charge.
* If another queue took the output in *t-1* with a longer packet, or a multicast of the same
  input took it, the request is void in this round. The pair is requested again one cycle later
  from state that includes the commit. The output is held by that longer packet anyway.
* A multicast request is void when its own input committed to any output of its mask in *t-1*.

M1 knows which queue its input committed in *t-1* from the ``deq_o`` register, and whether that
packet was one cell from a one-bit register written beside it.

M2 grants only on inputs and outputs that had no commit in *t-1* or *t* (see Rounds), so the
judgement of E is exact there without a bypass. No compare anywhere uses a worst-case MTU margin.

When an output's link goes down, tx clears its counters, and the commits of the two cycles before
still carry credit from before. Their debits are presented all the same, because tx counts the
granted headers on its link from ``debit_o``, and tx leaves a debit out of its counters while the
link is down. The allocator kills a commit to an output whose ``out_up_i`` is low in that cycle, so
no new packet follows. The ``a_credit_not_negative`` assertion checks, while the link is up, that
``debit_o`` never exceeds ``avail_i`` on its VL in the cycle it is presented. This relies on tx
never lowering ``avail_i`` by more than the debits presented since, which is how tx builds the
figure (returns only add to it).

Eligibility and requests (E)
----------------------------

E judges each unicast queue's head and the entry behind it against the token gate, the link state
and ``credit_e``, and forms one request per input and output, as the current RTL does. Each entry
takes its output VL from the SL-to-VL map of the bank it was routed with.

``deq_o`` is registered, so voq pops a queue one cycle after its commit, and ``head_i`` in cycle
*c* reflects the commits up to *c-2*. E knows the commits of *c-1* from the ``deq_o`` register.
For the queue committed in *c-1* (at most one per input), E uses the entry behind the head as
the head and the third entry as the one behind it. voq must therefore show the third entry of
every unicast queue (``third_i``, valid and the fields the judgement reads: length, SL, bank and
discard). Like ``head_i`` and ``next_i``, it must reflect every dequeue presented up to the cycle
before. The select is a 2-to-1 mux ahead of the judgement, driven from a register.

For each output, the request carries the picked queue, whether its head and its next entry are
ready and fit (the next one after the head's charge), whether the head also fits after one more
cell (``head_fit_after``), their output VLs and whether each is on the output's chosen VL. The
stand-in queue of the current RTL (``alt``) is dropped, because its fit after the picked head would
need an add after the pick. E judges only the head of a multicast queue and of the discard slot. E
forms no such request for a queue committed in the cycle before it, and M1 voids one whose queue
was committed in the cycle before M1, so a multicast or discard queue is granted at most every
third cycle.

E also registers the VL request vector of each output for V and the readiness of every multicast
head (``mc_ready_q``, ready and fitting on every output of its mask) for R. Both leave E from
registers and go no further in that cycle.

VL choice (V)
-------------

Each output chooses its VL from the registered VL requests with the weighted high and low rule of
the current RTL. The choice is registered (``chosen_vl_q``) and used by E in the next cycle, so
it is two cycles old when its requests meet in M1. An output with no request on the chosen VL
takes one on another VL, as before. The turn state is charged with the actual units of each
commit, taken from the ``debit_o`` register, and the grant of the previous choice is counted
ahead as one cell while the output is open. The open flag is the registered output availability
of the hold state, never ``done_i``.

Rounds
------

A round is a round-robin grant at each output over the inputs that request it on its chosen VL
(or, failing that, on any VL), followed by a round-robin accept at each input. A multicast
request is accepted only when every output of its mask granted it in the same round. Round-robin
pointers move on first-round commits only.

**M1 (cycle t).** The discard slot goes first: an input with a discard request takes its discard
and joins no round. Round 1 then runs over every input and output that the hold state allows,
with the bypass of the previous section, and outputs reserved for a multicast are open to the
holder's multicast only. Its accepts go through the late checks and commit.

**M2 (cycle t+1).** Round 2 uses the same requests of allocation *n*, held for one more cycle. It
runs over the inputs and outputs that meet all of these:

* not matched in round 1 of allocation *n*, or matched by an accept that the late checks killed;
* no commit in cycle *t-1* or *t* on that input or output;
* allowed by the hold state of cycle *t+1* (the same free and late-check rules as M1);
* for an output, not reserved, unless the request is the holder's multicast, by the reservation
  that M1 of allocation *n+1* uses in *t+1*.

An input whose round-1 accept was killed takes part in round 2 without the outputs of that
accept, which are still held. Without this, an input whose accept pointer rests on an output
that is about to free would accept it in every round 1, see it killed, and sit out every round 2
while its packet for an idle output waits.

In the same cycle M1 of allocation *n+1* runs. A round-2 accept commits only if its input and
every one of its outputs are untouched by M1's accepts and by M1's discard slot in *t+1*. The
filter compares against M1's accepts before the late checks, so a round-2 grant is also dropped
when the M1 accept that blocks it is later killed. A multicast accepted in round 2 is dropped as a
whole when any of its outputs is taken, which keeps it atomic.

The commits of M1 and M2 in one cycle are therefore disjoint in inputs and outputs, each output
has at most one debit per cycle, and both sets of commits are in the registers that the next
cycle's M1 and M2 read. Round 2 moves no pointer.

Holds and the late checks
-------------------------

The current RTL holds an input and its outputs from the grant until ``done_i``, and ``done_i``
frees them for the matching of the same cycle. From ``done_i`` the current build misses by
1019.2 ps through the round and ``deq_o`` into the reservation, and by 957.3 ps through the VL
choice into its turn registers. In the new design ``done_i`` is registered in the hold
state, and the rounds read only registered flags. The commit of the cycle then checks ``done_i``
with a few gates.

Per input the hold state keeps:

=================  ==============================================================================
Register           Contents
=================  ==============================================================================
``pend_q``         a committed grant waiting for the read engine, with its descriptor and outputs
``busy_q``         the read engine has a packet in service, with that packet's outputs
``serv_end_q``     the packet in service can issue its last flit in this cycle
=================  ==============================================================================

``grant_o`` presents the pending grant. Its ``valid`` is ``pend_q & (!busy_q | done_i)``, the one
place where ``done_i`` reaches an output without a register, through a single gate. The read
engine is therefore given a grant only in a cycle in which it is idle or ends its packet, as
today, so ibuf needs no change. On a take the pending grant becomes the packet in service.
On ``done_i`` without a take the input goes idle. ``serv_end_q`` is set from the first cycle in
which the last flit could issue (the first cycle of service for a one-cell packet, later by the
flit count for a longer one) and stays set until ``done_i``.

An input is offered to the rounds when its pending slot is empty, or its read engine is idle, or
``serv_end_q`` is set. An output is offered to input *j* when it is held by nobody, or held only
by *j*'s own packets (flits of one input leave in order, so they cannot collide), or held only by
the packet in service on another input *k* with ``serv_end_q[k]`` set.

An input that keeps its output busy with a stream of packets would keep it for as long as the
stream lasts, because its own next packet is always offered first. Each output therefore has a
registered flag ``refused_q``, set when an allocation found a request from another input on the
output that the hold alone kept out, and cleared when the output commits to an input other than
the holder. While it is set, the output is not offered to the holder's own packets. The holder's
last packet then ends, the output goes through the ordinary round robin, whose pointer has passed
the holder, and the other input wins it at the cost of the idle cycle of a handover.

The late checks kill an accept, after the round and before the commit registers, when any of
these holds:

* its input has a pending grant, the read engine is busy and ``done_i`` of that input is low;
* one of its outputs was offered through ``serv_end_q[k]`` and ``done_i[k]`` is low;
* one of its outputs has ``out_up_i`` low in this cycle;
* it is a data grant of a queue that drop marks (``hoq_discard_i``) in this cycle;
* it is a round-2 accept that the filter above removes.

The first check applies to the discard slot as well. A discard that committed over a pending grant
not yet taken would overwrite it, and the packet behind it would never be read.

A killed accept leaves no trace, and its request is formed again in the next E. When ``done_i``
comes while ``serv_end_q`` is still clear (a packet cut short at arrival ends early), the ports
free one cycle later through the registered hold state.

With these rules a new source on an output issues its first flit no earlier than two cycles after
the old source's last flit, so an output handover costs one idle cycle, where the current RTL
loses none. An input keeps its own pace, one packet per cycle, because its pending slot is
refilled in the cycle it is taken.

Bypass
------

M1 in cycle *t* reads requests built from state that is exact up to the commits of *t-2*. The
commits of *t-1* (both rounds) reach M1 through registers:

=======================  ======================================================================
State                    How the commits of t-1 are applied in M1
=======================  ======================================================================
queue head               ``deq_o`` register: a request on the queue committed in *t-1* uses the
                         next entry, judged in E, with its descriptor from the live ``next_i``
output-channel credit    the next entry's fit after the head's charge; other queues of that
                         input on that output are void (see Credit loop)
input and output holds   pending grant and outputs in the hold state, written by the commit
=======================  ======================================================================

At M1 the live ``head_i`` of a queue reflects its commits up to *t-2*, so the granted descriptor
is the live head, or the live next entry when the queue was committed in *t-1*. M2 needs no
bypass, because it skips every port with a commit in *t-1* or *t*.

Multicast reservation (R)
-------------------------

R keeps one wait counter per multicast queue. A multicast head that is ready and fits on every
output of its mask counts up, and past ``MC_WAIT_CYCLES`` (16) it becomes a candidate. One
candidate in the whole switch, chosen round robin, becomes the holder, and its outputs are closed
to every other request as they free. R reads ``mc_ready_q`` and the ``deq_o`` register only, so
its decisions are one cycle behind E. The holder lets go in the cycle after ``mc_ready_q`` shows it
not ready everywhere, or after its queue commits. A new holder is chosen only when there is none.

The reservation ``res_q`` written by R in cycle *t-2* is used by E in *t-1* (the holder's input
requests only its reserved queue, and V forces the holder's VL on its outputs, which E sees one
cycle later) and by M1 in *t*,
which reads a copy delayed by one cycle so that it judges the same reservation that its requests
were formed with. M2 of allocation *n* in *t+1* follows the reservation of M1 of allocation *n+1*,
not the older one of its own requests, because its grants commit into the same cycle as that M1.
A release or a new holder therefore takes effect in M1 three cycles after the readiness change,
and a holder that stops being eligible keeps its outputs closed for at most those three cycles.

Discard slot
------------

A head marked by drop, or any entry on the discard queue, goes to the discard slot of its input. E
picks one per input (the discard queue first, then the lowest marked queue), and a pending discard
holds back the other requests of that input. M1 grants it ahead of round 1 whenever the input is
offered and the first late check passes. A discard takes the input's pending slot and the read
engine, and no output. M2 has no discard slot.

``deq_t`` gains a ``discard`` bit. drop sets a mark from its registered view of the heads and
learns of a dequeue only from ``deq_o``, one cycle after the commit, so it can mark a head in the
cycle its data grant commits. drop then counts a head discard only on a dequeue with ``discard``
set, and a mark on a head that leaves as data is cleared without a count.

Reset
-----

Every register above is reset. After reset ``credit_q`` is zero, so the first request that fits
is formed in the second cycle after reset, the first commit follows in the third and its grant is
presented in the fourth. ``grant_o``, ``deq_o`` and ``debit_o`` are low in reset and until that
first commit, because they come from reset registers and ``grant_o.valid`` needs a pending
grant. The allocator is reset only with the
whole switch, together with the read engines, voq and tx, so a grant pending or in service at
reset is lost along with the packet state of every other unit.

Worked examples
---------------

Each example assumes plenty of credit, open token gates and links up unless it says otherwise.

**Two sources for output 5.** Input 0 has one-cell packets queued for outputs 2 and 5, and
input 1 has one-cell packets for output 5. Both read engines are idle and no output is held.

=====  ===========================================================================================
Cycle  Events
=====  ===========================================================================================
t-1    E forms allocation *n*: input 0 requests 2 and 5, input 1 requests 5.
t      M1 (*n*): output 2 grants input 0, output 5 grants input 0, and input 0 accepts output 2.
       Output 5 is left unmatched. 0 to 2 commits.
t+1    ``deq_o`` and ``grant_o`` carry 0 to 2, and input 0's read engine takes it. M2 (*n*) runs
       over the ports that round 1 left free and that had no commit in *t-1* or *t*: input 1 and
       output 5 qualify, so round 2 accepts 1 to 5. Beside it, M1 (*n+1*) runs on requests from
       *t*: input 0 is offered (its grant is taken now), output 5 is free, and input 0 requests
       5. Suppose output 5 grants input 0 and input 0 accepts. The filter sees output 5 taken
       by M1 (*n+1*) and drops 1 to 5. Only 0 to 5 commits, and credit (5, VL0) is debited once.
t+2    Output 5 is held by input 0's pending grant. Input 1 cannot be offered output 5 until
       that packet is in service and ``serv_end_q[0]`` is set, and then only if ``done_i[0]``
       confirms it in the cycle of the commit.
=====  ===========================================================================================

Had M1 (*n+1*) given output 5 to nobody, 1 to 5 would have committed in *t+1* instead, and M1
(*n+2*) would have found output 5 held by input 1. Either way output 5 has one source.

**Back-to-back one-cell packets.** Queue *q* of input 0 holds one-cell packets P1, P2, P3, and so
on, for output 2.

=====  ===========================================================================================
Cycle  Events
=====  ===========================================================================================
t      M1 commits P1 (E at *t-1* saw P1 at the head).
t+1    ``grant_o`` = P1, taken. ``deq_o`` = P1, so voq pops P1 at the end of the cycle. ``head_i``
       still shows P1 and ``next_i`` P2. M1 sees *q* committed in *t*, uses the next entry P2,
       judged in E at *t* to fit after P1, and commits P2 with its descriptor from ``next_i``.
t+2    ``grant_o`` = P2, P1 is issued and ``done_i[0]`` is high, so P2 is taken. E at *t+1* had
       seen P1 at the head with *q* committed in *t*, so it shifted to P2 and P3 (the third
       entry). M1 sees *q* committed in *t+1*, uses P3, and the late check passes on
       ``done_i[0]``. P3 commits.
=====  ===========================================================================================

If P1 slips in *t+2*, ``done_i[0]`` is low, P3's accept is killed and P2 stays pending. In *t+3*
E's view (P3 at the head, P4 behind it) is used directly, since *q* had no commit in *t+2*.

**The last credit.** Output 0, VL0 has exactly one cell of credit (2 units), and inputs 1 and 15
each have a one-cell packet for it. In E at *t-1* both fit. M1 at *t* commits one of them, say
input 1. In *t+1* the other request, from the same E, is not offered output 0 in M2 (a commit in
*t*), and in M1 output 0 is held by input 1's pending grant. In *t+2* E at *t+1* has subtracted
the debit of *t*, so input 15 no longer fits. The second packet is granted once 2 units come
back.

**A long packet behind one-cell packets.** Input 3 streams one-cell packets to output 5 on VL0 and
has a 4 KB packet for output 5 on VL1. When V picks VL1 and E picks the VL1 queue, M1 finds that
input 3 committed another queue to output 5 in the cycle before, so the request is void once. In
the next cycle E's credit includes that commit and the 4 KB packet is judged with its exact charge
of 66 units.

**A reservation across the stage boundary.** Multicast head H of input 4 (outputs 2 and 5)
becomes holder in R at cycle *r*. E from *r+1* and M1 from *r+2* honour it. An allocation *n*
whose requests were formed at *r* had no reservation. Its round 2 runs at *r+2* beside M1 of
*n+1*, and it follows the reservation of that M1, so a round-2 accept of another input to output 2
or 5 is not made. When H commits at *c*, R sees it in the ``deq_o`` register at *c+1* and clears
the reservation, which M1 stops applying at *c+3*. H's outputs are held by H's own packet from
*c+1* anyway.

**A stream and a waiting input.** Input 3 sends a steady stream of one-cell packets to output 5,
one commit per cycle. Head Q of input 7, also for output 5, is first judged in E at *h*.

=====  ===========================================================================================
Cycle  Events
=====  ===========================================================================================
h+1    M1: output 5 is held by input 3's packet committed at *h*, so it is offered to input 3
       only, and input 3's next packet commits. Input 7's request was kept out by the hold, so
       ``refused_q[5]`` is set for *h+2*.
h+2    M1: output 5 is not offered to input 3, and input 7 still meets input 3's pending packet.
       Nothing commits on output 5. Input 3's last packet is taken by its read engine.
h+3    That packet is in service with ``serv_end_q[3]`` set, so output 5 is offered to input 7
       alone. ``done_i[3]`` confirms the last flit and Q commits. ``refused_q[5]`` clears.
=====  ===========================================================================================

Q is presented at *h+4*, four cycles after it reached the head, and output 5 is idle for one
cycle. Input 3 is offered output 5 again from the next allocation and competes in the round
robin. With longer packets in the stream Q waits, in addition, for the flits of the holder's
packet in service and of its pending packet.

**A discard behind a pending grant.** Input 2 has grant Q pending (committed at *c-2*) while its
read engine serves the one-cell packet P, so ``serv_end_q[2]`` is set and input 2 is offered.
E forms a discard request D. In *c* tx has little room, P does not issue and ``done_i[2]`` is low,
so Q is not taken. The first late check kills D, which would otherwise overwrite Q. In *c+1* P
issues, Q is taken and D is requested again.

**Two VLs from one input to one output.** Input 0 has queues A (VL0) and B (VL1) of one-cell
packets, both for output 2, and each VL may send one packet per turn. M1 at *t* commits A's head
and V turns to VL1, so E at *t* requests B. M1 at *t+1* finds that input 0 committed A to output 2
in *t* with a one-cell packet, and B's head fits after one more cell, so B commits. At *t+2* the
same holds the other way round for A. Output 2 gets one packet per cycle, alternating between the
VLs.

**Reset in mid-traffic.** Reset clears every register in the allocator, read engines, voq and tx
at once. In the first cycle after reset nothing is presented. A head already valid in that cycle
is judged in E in the second cycle, once ``credit_q`` holds the first ``avail_i``, and commits in
the third.

Port changes
------------

================  ==========================================================================
Port              Change
================  ==========================================================================
``third_i``       new input from voq: the third entry of every unicast queue (valid, length,
                  SL, bank, discard)
``deq_o``         from a register, one cycle after the commit, with a new ``discard`` bit
``grant_o``       fields from the pending grant register, ``valid`` as given under Holds
``debit_o``       unchanged (from a register, the commits of the cycle before)
``busy_o``        from the hold state registers: outputs held by a pending or in-service packet
``done_i``        read only by the hold state registers and the late checks
================  ==========================================================================

Current RTL
-----------

The RTL does not have the stages above yet. It judges the heads and registers one request per input
and output in one stage, and in the next cycle runs both rounds, the bypass of the previous cycle's
grants and the commit. The grant and the dequeue are presented in the cycle of the commit, the
debit a cycle later from a register. An input and its outputs are held from the grant until
``done_i`` and are free for the matching of that same cycle, so an output changes source without an
idle cycle. When the queue picked for an output was granted in the cycle before and has no second
entry ready, the head of another queue of the same input stands in. There is no pending grant
register, no third entry, no ``refused_q`` and no late check on ``done_i``, and none is needed in
this timing, because an output frees in the cycle of ``done_i`` and its round robin then passes
over the input that just had it. The multicast reservation already reads registered readiness and
the registered dequeue, as R does, so it takes and lets go of its outputs a cycle later than the
rest of the allocator sees them. The review cases A1, A2 and A4, DR12 and DR13 run in the
allocator unit test against the bounds given there, and pass.

=============================================  ===========================  ====================
Measurement (``make test``)                    Result                       Target
=============================================  ===========================  ====================
``top_latency_*``, unloaded, header in to out  15 cycles at every size      at most 20 cycles
``top_perm58_full``, ``_net``, ``_small``      0.999, 0.997 and 0.998       1 packet per port
                                               packet per port per cycle    per cycle
``top_uniform90_full``, ``top_uniform90_net``  0.9998 and 0.9992 of         at least 0.99, no
                                               offered accepted, no drops   drops
=============================================  ===========================  ====================

With two rounds, before the reservation read registered inputs, ``gd_alloc`` missed by 1957.6 ps
from ``done_i`` and by 1653.9 ps between its registers, both on paths through the rounds and the
dequeue into the reservation state. The current RTL missed by 1931.4 ps from ``done_i`` and by
1564.1 ps between its registers (``make synth``, gd_alloc alone, 134,358 square micrometres), and
by 1845.3 ps from ``done_i`` in a later run with three threads (136,874 square micrometres).
Both paths end in a turn register of the VL choice, the second starting at the registered
dequeue that the reservation reads. The figures under Timing below are otherwise of the one-round
build.

``deq_o`` already carries the ``discard`` bit of the new design, set on a grant from the discard
slot, and drop counts a head discard only on a dequeue with that bit. In the current timing a
marked head is never granted as data, so the counts are the same as before. voq does not yet show
a third entry.

Timing
------

The figures below were measured at the ASAP7 slow corner with the synthesis script and the
switch constraints, the way ``make synth`` builds each unit (see Tools, Synthesis script). The first
three rows are ``gd_alloc`` as it is, with one round. The others are copies of the current
``gd_alloc_match``, built outside the repository with a register on every input and output, so
that they time the matching stage between registers. Those copies carry the previous cycle's
bypass but none of the commit logic.

=====================================  ===========  =============================================
Run                                    Worst slack  Worst path
=====================================  ===========  =============================================
``gd_alloc``, one round, from ports    -1019.2 ps   ``done_i`` through the hold release, the
                                                    round and ``deq_o`` into the reservation
``gd_alloc``, one round, registers     -809.2 ps    debit register through the credit subtract,
                                                    the head judgement and multicast readiness
                                                    into the reservation
``gd_alloc``, one round, from          -981.0 ps    ``head_i`` through the SL-to-VL lookup and
``head_i``                                          judgement (readiness at 2.54 ns) into the
                                                    reservation
matching stage, one round              -64.8 ps     previous grant register to a round-robin
                                                    pointer (accept at -1.0 ps)
matching stage, two rounds             -42.9 ps     previous grant register through both rounds
                                                    to the accept (+20.9 ps after the layout
                                                    estimate)
matching stage, one round, with the    -43.9 ps     previous grant register to a round-robin
clock at 2.0 ns                                     pointer (accept at -19.8 ps, +2.9 ps after
                                                    the layout estimate)
=====================================  ===========  =============================================

The current ``gd_alloc`` has 132,259 square micrometres of cells, and each matching stage copy
about 5,000 to 5,600. Synthesis stretches a path that meets until it just fills the period, so
the one-round copy was built a second time with the clock at 2.0 ns (a copy of the constraints
with only the period changed). One round with its bypass and pointer update takes about 2.0 ns
between registers.

Two rounds fit between registers only without the commit logic, and not with it. The descriptor
select, the debits, the hold state, the pointers and the late checks sit behind the last accept,
and the pointer update alone already misses in the one-round copy. This is why the second round
runs in M2.

The current build's paths give the pieces of the estimates below. These are estimates by
addition, not measurements of the new stages, which do not exist yet.

======  ========================================================  ===============================
Stage   Longest path                                              Estimate
======  ========================================================  ===============================
C       ``avail_i`` (port, 833 ps) through a 16-bit subtract and  about 1.4 ns
        the clamp
V       VL request and turn registers through the weighted        about 1.0 ns
        choice
R       ``mc_ready_q`` through the 128-way round robin into       about 1.4 ns (1.2 ns measured
        ``res_q``                                                 from readiness to ``res_q``)
E       ``head_i`` (port) through the SL-to-VL lookup, the        about 2.8 ns from ``head_i``,
        judgement and the unicast pick                            about 2.2 ns from registers
M1      registered flags through the bypass, round 1, the late    about 2.3 ns (2.0 ns measured
        checks and the commit                                     for the round)
M2      round 2 beside M1, the filter on M1's accepts and the     about 2.5 ns
        commit
late    ``done_i`` (port) through the holder select and the       about 1.4 ns
checks  kill into the commit registers
======  ========================================================  ===============================

E from ``head_i`` is the tightest. In the current build the SL-to-VL lookup spends about 0.8 ns
in buffering the high fan-out descriptor bits. If E misses, the output VL should be looked up at
enqueue and carried in the descriptor, which is safe because the map entry of a queued packet's
bank is not written while the packet waits (table writes are refused while a reconfiguration
runs, and go only to the bank that no queued packet uses while idle). Only ``BANK_SWAP`` breaks
this, and it is meant for bring-up before traffic.

Known weaknesses
----------------

These follow from the design by reasoning and are not yet measured.

* The idle cycle at an output handover may cost throughput under uniform traffic. A 256-byte
  payload makes a 3-flit packet, and 90% of 200 Gb/s is 0.226 packet per cycle per output. If
  every packet on an output comes from a new source, each takes 4 cycles, so the output is busy
  about 91% of the time, against 68% in the current RTL. The uniform throughput test decides.
* E from ``head_i`` is estimated at the clock period (see Timing).
* The VL choice counts the commits it cannot yet see as one cell each, so over two cycles the
  weighted shares can drift from the rule by up to one packet per turn.
* A multicast holder that stops being eligible keeps its outputs closed for up to three cycles.
* A request behind a one-cell commit of another queue of its input is judged with one cell taken
  off, so it can wait one cycle when the credit is within one unit of its charge.
* ``refused_q`` takes an output from a streaming input as soon as another input waits, at the
  cost of one idle cycle per handover. Two inputs that both stream to one output therefore share
  it with an idle cycle between their turns.

Departures from the plan
------------------------

These are the points where this design differs from the allocator paragraph of the architecture
plan, and what they cost:

* The second round runs in the stage after the first, not in the same cycle, because two rounds
  do not fit in one cycle (see Timing). Beyond the commit rule of the plan, round 2 also skips
  every input and output with a commit in either of the two cycles before it, which keeps its
  judgement exact without a bypass of its own.
* A one-cell packet frees its input in the cycle after its grant, as planned, but its outputs
  only for its own input. Another input can take such an output once the packet's last flit is
  issued, as seen on ``done_i`` in the cycle of the commit, so an output that changes source is
  idle for one cycle. The current RTL changes source with no idle cycle.
* Grants reach the read engine one cycle later than in the current RTL, from a pending grant
  register, so the unloaded latency is expected to rise by one cycle.
* The multicast holder drops its reservation up to three cycles after it stops being eligible
  everywhere, not in the same cycle, because the reservation reads registered readiness.
* The credit compare subtracts the actual charge of every commit, as planned. A request whose
  input gave the same output to another of its queues in the cycle before is granted only when
  that commit was one cell and its head fits after one more cell, and otherwise judged again in
  the next cycle. No compare uses an MTU margin.
* An output held by one input's stream of packets is taken from that input once another input's
  request is kept out (``refused_q``), which the plan does not need because it frees outputs in
  the cycle of ``done_i``.
* A commit to an output whose link is down in that cycle is killed, because the credit seen by E
  is up to two cycles old.
* voq shows three entries of each unicast queue instead of two, because the dequeue leaves from a
  register and a queue that is granted in every cycle is then popped one cycle later.
* A multicast queue or the discard queue of an input is granted at most every third cycle.
* ``deq_o`` carries a discard bit, and drop counts a head discard only on a dequeue that has it.
* ``busy_o`` marks the outputs held by a pending or in-service packet, all from registers.
* ``ALLOC_ITERS`` is 2 only. The plan allows 2 to 3, but a third round would run beside two
  other allocations and need a filter against both.
