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

The design has exactly two rounds, so ``GD_ALLOC_ITERS`` is 2 and other values are refused at
elaboration. The RTL builds the stages below. Where it departs from this description or has not
yet been measured, Current RTL says so.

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

Every signal between voq and alloc, and from alloc to route, leaves its unit from a register. The
starving flags and the multicast candidate are registered in voq where they are formed, and the
load figure in alloc, so each reaches its receiver one cycle later than a combinational copy
would. What that moves is set out under Starvation reservation, Multicast reservation (R) and
Timing (Paths between units).

A packet whose head first shows on ``head_i`` in cycle *h* is judged in E at *h*, commits in M1
at *h+1*, is on ``grant_o`` and ``deq_o`` at *h+2* and has its first flit issued by the read
engine at *h+3*. That is one cycle more than the one-stage RTL, which presents the grant
combinationally at *h+1*, so the unloaded header-in to header-out latency is expected to rise
from 15 cycles (``make test``, full size) to 16 cycles, within the 20-cycle target. A packet
that loses the first round and wins the second adds one cycle.

Credit loop
-----------

Credits are counted in 64-byte units. Until its pool figure settles, tx subtracts every debit
whole from its own VL and by the units it drew from the pool from the other VLs of its output, and
``avail_i`` in cycle *c* reflects every debit presented on
``debit_o`` up to cycle *c-1*. ``debit_o`` in cycle *c* carries the commits of cycle *c-1*, so
``avail_i`` in cycle *c* reflects the commits up to *c-2*.

The allocator works in cells, because every charge is a whole number of cells. gd_switch drops the
low bit of tx's figure on its way to ``avail_i``, and stage C in cycle *c* registers, for every
output *o* and VL *v*::

   credit_q[o][v] = min(CREDIT_MAX, max(0, avail_i[o][v] - debit_o[o].units / 2))

so ``credit_q`` in cycle *c+1* reflects the commits up to *c-1*. In stage E the debit leaving in
that cycle is taken off once more::

   credit_e[o][v] = max(0, credit_q[o][v] - debit_o[o].units / 2)

and ``credit_e`` in cycle *t-1* reflects every commit up to *t-2*. Both subtractions take the
whole charge of the actual grant from every VL of the output, as tx does. Because a debit is whole
cells, ``(x - d) >> 1`` equals ``(x >> 1) - d/2`` for every figure *x* and debit *d*, so every
compare gives the answer that the figure in units would give. ``CREDIT_MAX`` is 255 cells at full
size (8 bits), at least four MTU packets, because at most two debits are taken off the clamped
figure and at most two packets are compared against it. The clamp then never fails a compare that
the true credit passes.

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
and ``credit_e``, and forms one request per input and output, as the one-stage RTL does. A unicast
entry carries its output VL in the descriptor (``desc_t.outvl``), which route reads from the SL-to-VL
map of the bank it routed with once the output is chosen. An 8-way select by that VL gives the
entry's credit and token gate. An entry whose output link is down (``up_i`` low) forms no request
and no VL request. It still counts as waiting for the head-of-queue timer, the starving flags and
the load flags, so a head behind a dead link ages out as before. A multicast head is judged the
same way on each output of its copy set, by the output VL of that copy, which voq read when the
packet became head.

``deq_o`` is registered, so voq pops a queue one cycle after its commit, and ``head_i`` in cycle
*c* reflects the commits up to *c-2*. E knows the commits of *c-1* from the ``deq_o`` register.
For the queue committed in *c-1* (at most one per input), E uses the entry behind the head as
the head and the third entry as the one behind it. voq must therefore show the third entry of
every unicast queue (``third_i``, valid and the fields the judgement reads: length, output VL,
bank and discard). Like ``head_i`` and ``next_i``, it must reflect every dequeue presented up to the cycle
before. The select is a 2-to-1 mux ahead of the judgement, driven from a register.

For each output, the request carries the picked queue, whether its head and its next entry are
ready and fit (the next one after the head's charge), whether the head also fits after one more
cell (``head_fit_after``), their output VLs and whether each is on the output's chosen VL. The
stand-in queue of the one-stage RTL (``alt``) is dropped, because its fit after the picked head would
need an add after the pick. E judges only the head of a multicast queue and of the discard slot. E
forms no such request for a queue committed in the cycle before it, and M1 voids one whose queue
was committed in the cycle before M1, so a multicast or discard queue is granted at most every
third cycle.

The pick among the queues of one input for one output is round robin, from a pointer that moves
past the queue committed in the cycle before, over the heads on the output's chosen VL, or over
every ready head when none is on it.

E also registers the VL request vector of each output for V and the readiness of every multicast
head (``mc_ready_q``, ready and fitting on every output of its mask) for R. Both leave E from
registers and go no further in that cycle.

Request stages at the inputs
----------------------------

E reads nothing of alloc but its registers and the head flops of voq, so it runs in voq
(``gd_voq_req``, which holds ``gd_alloc_elig`` and ``gd_alloc_req``) with its timing unchanged.
Each voq judges its own heads and registers its own requests, and alloc keeps C, V, R, M1, M2,
the hold state, the debit and the grant. route reads the output VL of a unicast packet from the
SL-to-VL map of the bank it routed with, once the output is picked, and voq stores it in the
descriptor (``desc_t.outvl``). A unicast head is then judged with an 8-way select of the credit
and the token gate by that VL.

A multicast packet has one output VL per copy, so the descriptor carries its SL and bank instead.
voq reads the sixteen copy VLs from the SL-to-VL map of that bank in the cycle the packet becomes
the head of its queue and keeps them beside the head flops (``copy_vl_q``, 8 x 16 x 3 bits at full
size). A packet becomes head either by a pop, when the popped queue's second entry moves up, or
by an enqueue into a queue whose head is empty or leaving, so two lookups per input serve every
multicast queue. The pop side is selected by ``deq_i`` from flops. The request stage judges each
copy with the same 8-way select as a unicast head and builds no map by bank and SL. For example, a
packet on SL 5 of bank 1 for outputs 2 and 9 loads ``SL2VL[1][2][5]`` and ``SL2VL[1][9][5]`` as it
becomes head, and its copies are judged against the credit and gate of those two VLs until it
leaves. No stage after route looks up a unicast packet by SL, and none after the head flops looks
up a multicast packet by SL.

================  ==========================================================  =================
Stage             Work                                                        Runs in
================  ==========================================================  =================
C                 credit and output state registers                           alloc
V                 output VL choice                                            alloc
R                 reservation pick and holder, output holds                   alloc
E                 head judgement, requests, VL requests, load flags,          voq, registered
                  multicast readiness and wait counters
starving flags    drop's flags less the dequeued queue, with E's registered   voq, registered
                  readiness (``uc_ready_q``)
candidate         lowest waiting multicast queue of the input                 voq, registered
marks             drop's discard marks of the requested queues                voq, combinational
M1, M2            the two rounds, late checks, debit, dequeue, grant          alloc
================  ==========================================================  =================

voq takes the debit in flight off alloc's broadcast credit itself, as E did in alloc. The read
engine gets the granted descriptor from its own voq. A commit in cycle *t* is on ``deq_o`` in
*t+1*, and in that cycle the head of the committed queue is exactly the committed packet, because
voq pops it only at the end of *t+1*. voq selects that head by ``deq_i`` and loads it into one
descriptor register per input (``grant_desc_q``). ibuf gets the live select in the cycle of
``deq_i`` and the register in every later cycle until the next ``deq_i``, so a grant that waits
for the read engine keeps its descriptor after the queue has moved on. gd_switch joins it with
alloc's grant fields into ibuf's unchanged grant port.

The ports of gd_alloc at full size are below. A broadcast counts once. Every output of alloc is
a register.

=====================================  ===================================================  ======
Group                                  Bits                                                 Total
=====================================  ===================================================  ======
credit seen, per output and VL         16 x 8 x 8                                           1,024
``debit_o``                            16 x 20                                              320
``deq_o``                              16 x 10                                              160
chosen VL per output                   16 x 3                                               48
link up per output (``up_q``)          16                                                   16
output holds                           16 x 5                                               80
reservation and its pointer            24 + 7                                               31
grant (valid, discard, mask)           16 x 18                                              288
``busy_o``, ``late_old_o``             16 + 16                                              32
``occupancy_o``                        16 x 2                                               32
unicast requests                       256 x 29                                             7,424
multicast requests                     16 x 27                                              432
discard requests                       16 x 9                                               144
VL requests per input and output       256 x 8                                              2,048
starving flags per input and output    256                                                  256
load flags per input and output        256                                                  256
multicast candidates                   16 x 71                                              1,136
discard marks of the requested queues  16 x 34                                              544
=====================================  ===================================================  ======

A unicast request holds the 15 bits that E registered before, the starving bit among them, the
cells of the head and of the entry behind it (6 each) and the banks of both. The one-cell flag
follows from the cells. The multicast request holds valid, VL, mask, cells and bank. A multicast
candidate holds valid, VL, mask, copy VLs, whether it lies at or past R's pointer, whether
the held queue is still ready, and whether the candidate queue is ready in the current cycle. The
other ports of alloc are the credit figures from tx in cells
(16 x 8 x 9 = 1,152), the VL arbiter's configuration (80), ``rc_i.active`` and ``rc_i.cur_bank``
(2), ``tok_gate_i`` (128), ``room_i``, ``out_up_i``, ``tok_hold_i`` and ``done_i`` (64), and the
clock and reset. ``make alloc-ports`` counts 15,859 port bits at full size, against 334,076 with
``head_i``, ``next_i`` and ``third_i``. ``hol_wait`` now goes from voq to drop directly. The
registers on the starving flags, the candidate and the load figure add no port bit. The credit
hold's report and claim fields bring the count to 15,843 (Credit hold, Ports), and the
candidate's ``ready`` bit adds 16, so 141 of the 16,000 stay free.

Departures from the plan, each kept so that the cycle behaviour stays as close as it can:

* The starving flags per input and output are drop's flags with the queue in ``deq_i`` taken off,
  ANDed with voq's registered readiness, and registered in voq (``starve_q``). R sees them one
  cycle later than the combinational flags did, so a hold is taken and released on a flag one
  cycle later, and an output can wait one cycle for an input whose flag may be stale (see
  Starvation reservation, Registered flags).
* The discard marks of the requested queues come from drop in the cycle of the round, selected by
  voq's request registers (and a copy of the request VLs one cycle older for M2), because the late
  checks read the marks of that cycle.
* R's wait counters move into voq, and each input offers one candidate, the lowest waiting queue
  at or past R's broadcast pointer, or else its lowest waiting queue. alloc takes the lowest input
  with a candidate at or past the pointer, or else the lowest input with one, which is the queue
  that the round robin over every multicast queue picked. A queue is waiting when its registered
  readiness (``mc_ready_q``) is set and its copy set is not empty, and the copy set takes
  ``up_q``, ``cfg.faulty`` and the current bank of the cycle in which voq forms it, and a queue
  whose copy set meets another input's unicast hold does not wait. voq registers the candidate
  (``mc_cand_q``) and sends the candidate queue's current ``mc_ready_q`` beside it, so R picks
  from a candidate one cycle old and takes the dequeue, the readiness, new unicast holds and the
  holder's first cycle into account itself (see Multicast reservation (R)).
* The token gates reach voq from reconf, as they reach alloc, since alloc has no register of them.
* A multicast request carries no copy VLs. E asks for a multicast head only when every copy is
  on its output's chosen VL, so alloc restores them from ``chosen_vl_q`` one cycle old, and M2
  from the copy of the request it keeps.
* ``avail_i`` is saturated in gd_switch at ``SEEN_MAX`` + 63 cells, in cells (9 bits). A debit
  is at most one packet, so the credit registered in C is the same.
* The load figure that route reads is counted in alloc from voq's registered per-output flags and
  ``up_q``, and registered (``occupancy_q``). route therefore sees the heads that E judged two
  cycles before, one cycle older than a count of voq's registers would give, and the link state
  of two cycles before, as before. route also reads ``up_q`` (``up_o``) and puts an output whose
  link is down behind every live one (see Timing, Paths between units).
* A unicast packet keeps the output VL read at routing, while a multicast copy reads the map when
  its packet reaches the head of its queue. The map entry of a queued packet is never written
  while reconfiguration is idle, except after BANK_SWAP with packets still queued behind disabled
  ports, so only that case differs from the lookup at the head (see Known weaknesses).

VL choice (V)
-------------

Each output chooses its VL from the registered VL requests with the weighted high and low rule of
the interface specification. The choice is registered (``chosen_vl_q``) and used by E in the next
cycle, so it is two cycles old when its requests meet in M1. An output with no request on the
chosen VL takes one on another VL, as before.

The turn state of an output holds, for each class, the VL that has the turn and the units it has
sent, and the high units sent since the last low packet. It is kept on the commits alone, by the
rule. Each commit reaches V from the ``debit_o`` register, with its output VL and actual units. A
commit on the VL that has its class's turn adds its units, and a commit on another VL, or on a VL
that has already sent its weight, starts a new turn for that VL with its units.

V in cycle *c* chooses for the commit of M1 in *c+2*. The turn state register holds the commits up
to *c-2*, and V adds the commit of *c-1* from the ``debit_o`` register before it chooses, so
every commit up to *c-1* is counted exactly. The commits of *c* and *c+1* are made beside V and
cannot be seen. After a one-cell commit in *c-1* the output can take a commit in each of them, and
the choices of V in *c-2* and *c-1* are the ones that feed them. V then counts those two choices
as one cell each on their VLs, where they were made on a request or forced. After a longer packet
the output can take at most one commit in those two cycles, and V counts none. The open flag is
the registered room, link and token hold of the output (``out_open``), never ``done_i``.

For example, with weights of 4 and 1 cells, VL 0 takes its turn and one input streams one-cell
packets on it from cycle *k*. In *k+2* V has seen the commits of *k* and *k+1* and counts its
choices of *k* and *k+1* for the commits of *k+2* and *k+3*, so VL 0 has sent 4 cells and V
chooses VL 1 for *k+4*.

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

The one-stage RTL held an input and its outputs from the grant until ``done_i``, and ``done_i``
freed them for the matching of the same cycle. From ``done_i`` that build missed by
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

When the holder's stream runs off the output's chosen VL, the round robin alone is not enough,
because a third input on the stream's VL can win every handover. Take inputs 0 and 1 streaming
one-cell packets to output 5 on VL 0, and input 3 with one packet on VL 1, with weights of one
cell. V turns to VL 1 after each VL 0 commit, but the cycles fed by that choice are the ones in
which the stream's pending grant holds the output, so the stream commits off the chosen VL there,
or nothing commits. V counts those cycles as VL 1 commits (see VL choice) and gives the handover
cycle back to VL 0, where the other stream's request is on the chosen VL and beats input 3's.
Input 3 then waits for as long as the two streams last (``alloc_vl_small``, case VL 1 beside two
VL 0 streams).

Each output therefore records the inputs kept out on its chosen VL (``waiting_q``, one bit per
input). An input is recorded in an allocation when all of these hold:

* the hold state kept out its request for the output;
* the request was on the output's chosen VL, or was a multicast, which E only forms when every
  copy is on its output's chosen VL;
* its input was offered;
* the chosen VL differs from the VL of the output's last commit.

So in the example input 3 is recorded while V has chosen VL 1, and input 1, whose request is on
VL 0, is not. Traffic on one VL never records an input, because there the chosen VL is the
stream's own. A recorded input keeps its place until one of these happens, and its bit is cleared
in the next cycle:

* it commits to the output (the commits of other inputs leave it in place);
* it has no request for the output on any VL, because its head was discarded, stopped fitting,
  or left for another output;
* the output's link is down (``out_up_i`` low);
* R gives the output a hold or the multicast reservation (see Precedence below).

A multicast is only requested while every copy is on its output's chosen VL, so an input recorded
for its multicast drops out when V turns away. Such a head is left to the multicast reservation.

While the output is held and at least one recorded input is offered, the output is offered to the
recorded inputs alone. Otherwise the record has no effect and the handover goes through the
ordinary round robin. The record therefore only chooses among inputs that can take the output in
that cycle. It never keeps the output for an input that is busy on another output, or that has
nothing left to send.

With several recorded inputs they are served in turn. Say inputs 0 and 1 have backlogs of VL 0
packets for output 5 and input 3 a backlog of VL 1 packets, with weights of one cell. While input
3 streams, V turns to VL 0 and both 0 and 1 are recorded. Input 0 wins the handover by the
pointer and input 1 keeps its place. While input 0 streams, V turns to VL 1 and input 3 is
recorded beside input 1, so the next two handovers go to 1 and 3, in pointer order.
``alloc_kept_out_small`` and ``_full`` measure at most three grants of other inputs between two
grants of one input, against six for a VL 0 input and two for the VL 1 input by the turn rule
(one VL 0 turn of the other input and two VL 1 turns, each of at most two packets). Without
keeping the place, the commit of input 0 cleared input 1 with the rest, and input 1 was never
served.

**Precedence.** An output hold, the close at a handover between holds and the multicast
reservation all go ahead of the record. R's claim on an output (``hold_o`` valid or ``res_q``
mask set, as R writes them) clears the output's record in the next cycle, the cycle in which the
rounds first see that claim, and no input is recorded while it lasts. The assertion
``a_waiting_unclaimed`` in ``gd_alloc_hold`` checks that a round never sees a record beside a
claim. An input that loses its place this way is recorded again the next time it is kept out on
the chosen VL.

**Stale flags.** R reads the starving flags one cycle old (Starvation reservation, Registered
flags), so its hold on an output starts one cycle later after a flag and ends one cycle later
after the holder's last flagged head has left. The record follows R's claim as R writes it and
never reads the flags, so the rule above stands as it is, and a round still never sees a record
beside a claim. We checked the cycles around a hold in which the two could meet:

* In the cycle in which R first reads a new flag, the output has no claim yet and runs an
  ordinary round, in which the record may steer the handover to a recorded input. This is the
  one ordinary commit that the registered flags add before a hold, and the bound counts it
  whoever takes it.
* A cycle in which R waits for an input whose flag may be stale (``skip_q``) has no claim either,
  and the record works there as usual. A recorded input that commits in it drops out of the
  record by its commit.
* The close on the holder's stale flag (``pass_q``) comes while R still keeps the old hold, so
  the record is already empty when it shuts the output. ``a_pass_claimed`` in ``gd_alloc``
  checks this.
* After a hold, inputs are recorded again from the cycle after R writes no hold, one cycle later
  than with combinational flags.

For example, input 1's last flagged head for output 5 commits in M1 at 100 and no other input
flags 5. R keeps the hold in 101 and 102 on the stale flag, and ``hold_q[5]`` is clear from 103.
An input kept out on the chosen VL in 103 is recorded, and the first round that the record can
steer is at 104, which is also the first round that no longer sees the hold.

**Timing.** The record reads the requests through its register. A bit is kept in cycle *t+1*
only when its input asked for the output in *t* (``asks`` in ``gd_alloc``, the head request of
any VL or the multicast mask). The offers therefore depend on registers alone (the record and
the hold state's input offers), and not on the requests of the round, so the path from
``uc_req_i`` through round 1 into ``late_old_q`` gains nothing. The requests reach only
``waiting_d``, which sits beside ``refused_d``. The cost is one cycle. When a recorded head
is discarded or stops fitting, the record still holds the handover for one cycle, and the output
can idle in that cycle (``alloc_kept_out_*``, idle at most two cycles at a handover). The
restriction adds a 16-wide AND-OR per output ahead of the offers, from registers.

We did not take two simpler rules. V could count its choices in flight only for cycles that the
output can take, which goes to the cause, but V would then need the hold state of the two cycles
beside it, and the turn lengths that ``alloc_vl_small`` checks were measured with the present
count. That rule was not built for this revision. A limit on the number of handovers that the record may steer
answers none of the cases above by itself, because the first steered handover is already the one
that can idle the output or pass over a recorded input. ``refused_q`` is not held set by the
record either. It is set again as soon as a recorded input's request is kept out on the chosen
VL, and holding it set gave every holder one packet per turn, which lowered ``top_uniform90_net``
from 0.9989 to 0.9971.

The late checks kill an accept, after the round and before the commit registers, when any of
these holds:

* its input has a pending grant that the read engine does not take in this cycle (the grant is
  not presented valid on ``grant_o``), which here means that the read engine is busy and
  ``done_i`` of that input is low;
* one of its outputs was offered through ``serv_end_q[k]`` and ``done_i[k]`` is low;
* one of its outputs has ``out_up_i`` low in this cycle;
* it is a data grant of a queue that drop marks (``hoq_discard_i``) in this cycle;
* it is a round-2 accept that the filter above removes.

The first check applies to the discard slot as well. A commit of either kind that landed on a
pending grant not yet taken would overwrite it, and the packet behind it, already dequeued and
debited, would never be read. Its cells and its charge of credit would be lost, and an old packet
would leave its channel's token unprocessed. The ``a_no_commit_over_pending`` and
``a_pending_kept`` assertions in ``gd_alloc_hold`` check that a grant that is not taken is never
replaced.

A killed accept leaves no trace, and its request is formed again in the next E. When ``done_i``
comes while ``serv_end_q`` is still clear (a packet cut short at arrival ends early), the ports
free one cycle later through the registered hold state.

With these rules a new source on an output issues its first flit no earlier than two cycles after
the old source's last flit, so an output handover costs one idle cycle, where the one-stage RTL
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
to every other request as they free. The wait counters and ``mc_ready_q`` sit beside E in each
voq, which offers R one candidate from a register (``mc_cand_q``, see Request stages at the
inputs), so R's decisions are two cycles behind E. The holder lets go two cycles after
``mc_ready_q`` shows it not ready everywhere, or in the cycle after its queue commits. A new holder
is chosen only when there is none.

An output claimed by one holder is not claimed by another until the first claim ends, and the
claims are served in the order in which they arose, as the plan asks. A unicast hold may be taken
on an output that a reservation already holds, and it then waits for the multicast copy. A
multicast head whose mask meets a unicast hold of another input is not a candidate, so no
reservation is taken over an older unicast hold. A reservation and a unicast hold that R takes in
the same cycle on one output count as if the reservation came first.

The candidate that R reads in cycle *c* was formed by voq in *c-1* against the dequeue, the
readiness, the unicast holds, the reservation and the pointer of *c-1*. Beside it voq sends the
candidate queue's ``mc_ready_q`` of *c* (``ready``), a select of its own registers. R makes up for
the age in three places:

* R first finds the input that the round robin reaches, as before. When that input's candidate
  has since left (``deq_q`` of its input names the queue in *c*), is no longer ready, or meets a
  unicast hold of another input in ``hold_q``, R takes no holder in *c* and keeps the pointer.
  voq offers that input's next waiting queue in *c+1*, so the pick is still the one that the
  round robin over every multicast queue makes, one cycle later.
* The keep bit was formed for the reservation of *c-1*. R lets the holder go when the keep bit is
  clear or when ``deq_q`` of the holder's input names the held queue, so a commit releases the
  holder in the same cycle as before.
* In the first cycle of a hold the keep bit belongs to no holder yet, so R keeps the hold for
  that cycle (``fresh_q``) unless ``deq_q`` names the held queue.

The past bit needs nothing. The pointer moves only when R takes a holder, and R never takes one
in two cycles in a row, so a candidate read without a holder was always formed against the
pointer that R still holds.

A candidate that is passed over in this way costs one cycle, and only in that case. Each of the
three conditions clears in voq's next candidate, because a committed queue restarts its wait
counter, a queue that is not ready is no candidate and voq sees the hold.

For example, R's pointer is on slot 17 (input 2, VL 1), input 2 waits on VL 1 and VL 3 (slot 19)
and input 5 on VL 5 (slot 45). Input 2's head on VL 1 commits in an ordinary round at *c-1*. In
*c* input 2's candidate still names VL 1, which ``deq_q`` names too, so R takes no holder and the
pointer stays on 17. In *c+1* input 2 offers slot 19, and R takes it.

Input 2 has a multicast head on VL 1 (slot 17) that is ready everywhere, and its wait
counter reaches ``MC_WAIT_CYCLES`` in cycle *w*. voq registers it as the input's candidate at the
end of *w*, R picks it in *w+1* (it would have picked it in *w* before) and ``res_q`` holds it from
*w+2* with the pointer on slot 18. If the head commits in M1 at *k*, R sees input 2's ``deq_q`` on
the queue in *k+1* and ``res_q`` is clear from *k+2*, as before. If instead ``mc_ready_q`` falls
in *r*, the keep bit is clear in *r+1* and ``res_q`` from *r+2*, one cycle later than before.

The reservation ``res_q`` written by R in cycle *t-2* is used by E in *t-1* (the holder's input
requests only its reserved queue, and V forces the holder's VL on its outputs, which E sees one
cycle later) and by M1 in *t*,
which reads a copy delayed by one cycle so that it judges the same reservation that its requests
were formed with. M2 of allocation *n* in *t+1* follows the reservation of M1 of allocation *n+1*,
not the older one of its own requests, because its grants commit into the same cycle as that M1.
A release after a readiness change therefore takes effect in M1 four cycles after the change
(three before the candidate was registered), and a holder that stops being eligible keeps its
outputs closed for at most those four cycles. A holder whose readiness falls in the cycle before
its pick is not taken, because R reads ``ready``, and one whose readiness falls in the cycle of
its pick is released two cycles later, as an older holder is. A new holder reaches M1 three cycles
after the cycle in which its wait counter shows full, one more than before.

Starvation reservation
----------------------

The rounds alone do not bound the wait of a unicast head. A head takes part in a round only in a
cycle in which its input is offered, E picks its queue for the output and V has chosen its VL, so
an output with a deep backlog serves its waiting heads almost at random. Without a hold,
``top_reconf_hoq_full`` dropped 196 heads as HOQ with seed 1 after the token gates opened on its
backlog, although every one of them was eligible in every cycle of its wait. We therefore let an input whose head has waited long hold
the head's output until the head has left. This output hold is built (``gd_alloc_ucres``). It
closes the output only for heads that are ready and fit. A head that waits for credit turns the
same claim into a credit hold (see Credit hold).

**Starving head.** drop flags a unicast head as starving once its HOQ timer has reached three
quarters of the lifetime and at least two ticks (``timer >= max(2, HOQ_LIMIT - HOQ_LIMIT / 4)``, in
the timer's ticks of 256 cycles), and presents the flags from a register (``starve_o`` of drop,
``starve_i`` of the allocator, one bit per queue, always low for the multicast and discard queues).
Like ``head_i``, ``starve_i`` in cycle *c* reflects every dequeue presented on ``deq_o`` up to
*c-1*, because drop clears the flag register in the cycle in which it sees the dequeue. The flag
clears with the timer, so it counts the same wait as the lifetime, for credit and arbitration and
never at a closed token gate. With ``HOQ_LIMIT`` = 0 no head is flagged. At ``HOQ_LIMIT`` = 4 a
head is flagged after 513 to 768 cycles of waiting and marked no earlier than 512 cycles after its
flag. The hold is meant to keep heads from the lifetime at ``HOQ_LIMIT`` of 4 and above. Below 4
the flag comes at most one tick before the mark, or with it. E ignores the flag of the queue in
the ``deq_o`` register, because it belongs to the head that has just left. R reads the flags one
cycle later from voq's register (see Registered flags below).

**Registers.** R keeps these:

=======================  ========================================================================
Register                 Contents
=======================  ========================================================================
``hold_q[o]``            per output, valid and the holding input
``count_q[o]``           per output, the holder's data commits on *o* in this hold, below
                         ``NUM_VLS``
``ptr_q[o]``             per output, round-robin pointer over the inputs
``in_ptr_q[i]``          per input, round-robin pointer over the outputs
``pass_q[o]``            per output, the holder had a commit or discard on *o* in ``deq_q``
                         while another input flagged *o*
``skip_q[o]``            per output, *o* waited in the cycle before for an input whose flag may
                         be stale
``fresh_q[o]``           per output, the claim got a new holder in the cycle before (Credit hold)
``uc_ready_q``           per input and unicast queue, the head's ``ready`` with its link up as
                         judged in E, registered in the input's voq (shared by all outputs)
``starve_q``             per input and output, the starving flag that voq sends R
=======================  ========================================================================

**Holder.** An input is a candidate for *o* when one of its heads for *o* is flagged and ready
with its link up (``uc_ready_q``), whether or not it fits, which voq reports to R as one
registered flag per output. A holder whose flagged heads do not fit turns the claim into a credit
hold (see Credit hold). An input
holds one output at most. The holder of *o* lets go
when it has no such head left or has made ``NUM_VLS`` data commits on *o* in this hold. Outputs
without a holder then pick in one round of a separable match. Each such output picks its next
candidate round robin (a holder that has just let go is not a candidate of that output), and each
input that holds no other output takes one of the outputs that picked it, round robin over its
outputs. An output whose pick holds another output, or takes another one, stays without a holder
in that cycle and keeps its pointer on that input, so the input keeps its place. The output runs
the ordinary rounds meanwhile. A hold that ends on one output and its next holder are decided in
the same cycle.

**Registered flags.** voq registers the flags that it sends R (``starve_q``), so R in cycle *c*
sees the flags that voq formed in *c-1*: drop's flags of *c-1*, less the queue in ``deq_i`` of
*c-1*, with the readiness that E judged in *c-2*. They reflect every commit up to *c-2*, where the
combinational flags reflected every commit up to *c-1*. The rule of row W3 of the design review
(``starve_i`` reflects every dequeue on ``deq_o`` up to the cycle before, as ``head_i`` does)
still holds between drop and voq, and E keeps reading drop's flags and ``deq_i`` directly, so its
starving requests do not change. R covers the one commit that its flags cannot show from its own
``deq_q``:

* An input whose unicast commit or discard in ``deq_q`` left a queue of output *o* has a flag
  for *o* that may belong to the packet that has just left. R does not make it the holder of *o*
  in that cycle. When the round robin of *o* reaches that input first, *o* takes no holder in
  that cycle and keeps its pointer, as it does when its pick holds another output, so one cycle
  later R judges the input on exact flags and it keeps its turn. Otherwise R picks the next
  candidate as usual.
* *o* waits in this way for one cycle at most (``skip_q[o]``). An input that commits on *o* in
  every cycle, for example a stream of one-cell packets on another VL, is then picked on its flag
  as it stands. The flag can be stale only when the input committed on *o* in both cycles, and
  such a hold ends in the next cycle.
* The holder's flag is taken as it comes, so a holder whose last flagged head commits in M1 at
  *c* keeps the hold in *c+1* and lets go in *c+2*, one cycle later than before. To keep an
  unflagged packet of another input out of that cycle, R sets ``pass_q[o]`` in *c+1* when the
  holder's commit or discard on *o* is in ``deq_q`` while another input flags *o*. In *c+2*
  both rounds then close *o* as at a handover (see Handover between holds). A holder with a
  further flagged head keeps its turn, because its starving request still reaches the round.

For example, input 1 holds output 5, inputs 2 and 3 have flagged heads for 5 on VL 1, and
``ptr_q[5]`` is on input 2. Input 1's last flagged head is marked and leaves through the discard
slot, so M1 at 201 runs an ordinary round on 5, and input 2 wins it with an unflagged packet on
VL 0. In 202 R lets input 1 go. Input 2 is the first candidate from the pointer, and its commit
on 5 is in ``deq_q``, so 5 takes no holder and the pointer stays. In 203 R judges input 2 on its
exact flag and gives it 5.

E judges a marked head not ready (``a_ready_head_valid`` in gd_alloc_elig), and a discard commits
at least one cycle after its mark, so the flag of a head that leaves through the discard slot is
already clear in ``starve_q`` when the discard reaches ``deq_q``. The discard rules above change
nothing in that case. We keep them so that R does not depend on that order.

A hold on an output without a holder is taken one cycle after voq forms the flag, where it was
taken in the same cycle before, so an ordinary commit on *o* can be made one cycle longer. Row
W3 is kept in this form: a flag of a head that has left reaches a new hold only after its input
committed on *o* in two cycles in a row, and that hold ends in the next cycle. The holder's own
stale flag costs one cycle of hold that ``pass_q`` keeps closed.
The record of inputs kept out follows R's claim, not the flags, and its cycles around a hold are
given under Holds and the late checks (Stale flags).

R keeps the hold while the holder's input is busy with discards, so the holder keeps its place,
but the hold has no effect in those cycles (see V1 below).

``hold_q`` is read with the stage offsets of the multicast reservation. E at *t-1* reads it as R
wrote it in *t-2*, and M1 at *t* and M2 at *t+1* read a copy one cycle later (``hold_stage_q``),
so M2 of allocation *n* follows the hold of M1 of allocation *n+1*.

**Requests (E).** For a held output the holder's input picks only among its flagged heads that are
ready and fit, round robin over its VLs with the pointer it already keeps per output, and sets the
request's ``starving`` bit. Without a flagged head it picks as usual and the bit is clear. Either
way it asks for no next entry behind the picked head on a held output, because that entry is not
flagged. Its other outputs are picked as usual.

**One flagged head per cycle.** E at *t* cannot see whether the starving request in M1 at *t*
commits, and if it picks the same queue again, M1 at *t+1* finds that queue committed and has no
next entry to take. E therefore leaves out the queue of its own starving request now in M1
(``uc_req_q``) whenever another flagged head of the input for *o* is ready and fits, and picks the
next one round robin. When the request in M1 does not commit (the input or the output is not
offered yet), the request behind it has passed a head that is still queued, and committing it
would let the pointer, which moves on commits, skip that head. M1 therefore voids a starving
request when the input's request of the cycle before (``uc_old_q``) was starving on another queue
of the same output, that queue was not committed in either of the two cycles before, and that
request was not itself voided this way (``passed_q`` and ``repeated_q`` in ``gd_alloc_match``). A
commit two cycles before shows as a repeat of the request of the cycle before, which M2 can cause
by committing a request that M1 did not. The voided request still closes *o*
and still takes the input's other requests out of the round. M2 keeps it void as well, because M2
runs the same request one cycle later and would commit it ahead of the passed head. E then picks the
passed queue again, so the commits follow the pointer and a held output takes a flagged head in
every cycle in which the holder's input is offered. The cost is two 256-bit registers and one gate
ahead of each round's requests, which have not been synthesized, and one cycle at most when the
holder's input becomes offered in the cycle of a voided request.

For example, input 1 holds output 2 with flagged one-cell heads in queues A, B and C, and the
pointer rests on A. E at *t-1* picks A. E at *t* leaves out A and picks B, and E at *t+1*, which
sees A in the ``deq_o`` register, leaves out B and picks C. M1 commits A at *t*, B at *t+1* and C
at *t+2*. Had output 2 still been busy at *t*, A would not commit there, M1 at *t+1* would void
B, E at *t+1* would pick A again, and A would commit at *t+2*, one cycle later.

**Rounds (M1 and M2).** Each round decides from the requests that it runs whether a hold closes
*o*. Output *o* is *closed* in a round when it has a holder and the holder's request for *o* among
that round's requests (``uc_req`` in M1, ``uc_old_q`` in M2) has ``starving`` set. A closed output
is offered to no other input, for unicast or multicast, except to the multicast holder's multicast,
and the requests kept off it do not set ``refused_q``. An output whose holder has no starving
request in that round (a discard pending, only unflagged heads left, or a head that has just
stopped fitting) goes through the ordinary round. At the holder's input,
when its closed output is live in the round (offered, open and requested), the requests of that
input for every other output, and its multicast unless the input is the multicast holder, are
taken out of the round.

A held output is therefore granted only to its holder, or to the multicast holder's multicast, in
a round that carries the holder's starving request. Assertions in ``gd_alloc_match`` and
``gd_alloc_ucres`` check this, that no input holds two outputs, and that a hold ends in the cycle
after its holder has no flagged head that is ready and fits.

**Multicast.** The multicast reservation goes first. An output in the multicast holder's mask stays
open to its multicast whatever the unicast holds, and the multicast holder's multicast is never
taken out for its own input's hold, so the two cannot wait on each other.

**No new packet over an old one.** Only a head that is ready and fits keeps a hold, and the hold
ends as soon as it is not. Such a head commits once its input is offered, which needs only packets
that are already granted and have their credit to end, so a hold never waits on a token and cannot
build the deadlock of U2. An output that waits for its picked input waits for holds that end on
their own, so no cycle of waits forms. A new holder can keep an old packet of another input off
its output only for the time of the bound below.

Handover between holds
~~~~~~~~~~~~~~~~~~~~~~

R decides in one cycle that a hold ends and who holds the output next, but the rounds see the new
holder two cycles later. Say input 1's last flagged head for output *o* commits in M1 at *c*. R
sees the commit in voq's registered flags in *c+2* and hands *o* to input 0, E reads that hold in
*c+3* and M1 closes *o* for input 0 in *c+4*. M1 at *c+1* is still closed by input 1's request
from E at *c*, which was formed before the commit. M1 at *c+2* and *c+3* run with input 1's hold
and requests from E at *c+1* and *c+2* that have no starving bit, so without more the output would
go through ordinary rounds in those cycles, and a stream of another input would commit an
unflagged packet between the two flagged heads. ``pass_q`` closes *o* at *c+2* (see Registered
flags), and the compares below close it from *c+3*.

We therefore also close *o* in a round whenever ``hold_q[o]``, as R wrote it in the cycle before,
is valid and differs from the hold of the round (``hold_stage_q[o]``). M2 at *t* runs requests
that E formed at *t-2*, one R hold older than its own, so M2 is also closed when
``hold_stage_q[o]`` is valid and differs from its value in *t-1*, which ``gd_alloc_match`` keeps
(``prev_held_q``, ``prev_holder_q``). In such a round *o* is offered to nobody, except to the
holder of the round when its request still has ``starving`` set (a holder that let go after
``NUM_VLS`` commits can commit once more) and to the multicast holder's multicast. The new
holder's request in that round was formed without its hold and cannot be told from an unflagged
one, so *o* idles for two cycles at a handover in M1 and for three in M2, one more in each than
with combinational flags.

For example, input 1 holds output 5 and its last flagged one-cell head commits in M1 at 100, and
input 0 is busy on another output until about 130. In 101 R sees the commit in ``deq_q`` and input
0's flag for 5, keeps input 1's hold and sets ``pass_q[5]``. In 102 voq's registered flag of input
1 for 5 is clear and R hands 5 to input 0 (at 101 with combinational flags). M1 and M2 at 102 are
closed by ``pass_q``, and at 103 by the first compare. M2 at 104 runs requests from E at 102,
formed with input 1's hold, so input 0's request has no ``starving`` bit, and the second compare
keeps out an unflagged packet of a third input there. From 104 on M1 and from 105 on M2 are closed
by input 0's hold alone, when its starving request reaches them, and otherwise run the ordinary
rounds (*S* in the bound).

A hold taken on an output that has no holder closes it in the same way. A flag that R sees in
cycle *f* gives a hold in *f+1*, and M1 and M2 at *f+1* are already closed, so an ordinary
commit can still be made on *o* in M1 or M2 at *f* and never later while the holder's starving
request reaches the rounds. This departs from the plan in two points:

* M1 at *f* is not closed, because the flags would reach the rounds through R's pick in the same
  cycle.
* An output whose picked input holds another output gets no holder, so it runs the ordinary rounds
  while the flagged head waits, as before (*J* in the bound).

Bound
~~~~~

Let *P* be the longest time that one packet holds an output at the link rate. A 200 Gb/s link
takes 69.4 bytes, or 0.543 flit, per cycle, so *P* is 60.8 cycles at MTU 4096 (33 flits) and
9.2 cycles for the packets of at most 600 bytes (5 flits) of ``top_reconf_hoq_full``.

Take a flagged head H that stays ready and fits, on output *o*. Holds on *o* go round robin over the
inputs, and each input's hold serves its flagged heads for *o*, so H commits within the holds of
*N* inputs, its own included, with *N* at most ``NUM_PORTS``. When the first of them takes effect,
*o* can still carry two packets of other inputs (the one in service and a pending one). From then
on it carries only the holders' flagged heads and one copy for each multicast holder whose mask
holds *o*, except in the cycles in which a holder forms no starving request for it. Once *o* is
offered to a holder, the holder's input is offered within one packet of its own on another output
and then takes *o*, because it holds no other output. Each holder commits its first head within
*P + 5* cycles (4 from R to M1 and from the commit to the grant, and 1 for voq's flag register),
and its further heads follow one per packet. So H commits at most

   W = (F + 2 + M) P + N (P + 5) + 2 S + J + 1

cycles after its flag, where *F* is the number of flagged heads committed on *o* ahead of H in
those holds (at most *N* (``NUM_VLS`` + 1), because a holder can commit once more in the cycle
after it lets go), *M* the multicast copies, and *S* the cycles in which a holder formed no
starving request for *o* although its flagged head was ready and fit. *S* is not limited by the
reservation. A run of discards on the holder's input lasts as long as its marked heads, at least
three cycles each when they come from one queue.

The last two terms are the one-cycle waits of R for an input whose flag may be stale (Registered
flags). Such a wait needs a commit on *o* in the cycle before the pick. Inside a run of holds
that cycle is closed by the old holder's starving request or by ``pass_q``, unless it is a cycle
of *S*, so the waits add at most one cycle to the first hold and one to each cycle of *S*.

*M* counts the reservations that *o* serves in those holds. No reservation is taken on *o* while
another input's unicast hold is on it (Multicast reservation (R)), so a reservation can arise on
*o* only before the first hold or in a cycle without a holder between two holds, which comes
only after such a wait. *M* is therefore at most 1 plus the number of those waits, and at most
*N* + 1. The cycles in which *o* waits for a picked input that holds another output are in *J*.

*J* is the time in which *o* waits without a holder for a picked input that holds another output.
The input takes the outputs that wait for it round robin, so each wait lasts at most *N* - 1 of its
holds, each at most (``NUM_VLS`` + 3) *P* + 5 cycles plus its own *S* (106.2 cycles at 600
bytes), because a hold now ends one cycle later on its holder's stale flag.
*o* is not idle in that time, but its flagged heads are not helped. *J* is 0 when no candidate of
*o* holds another output at the time of its pick, and in the worst case, where every pick of *o*
waits this long, it is far past the lifetime.

In ``top_reconf_hoq_full`` (unicast only, so *M* and *S* are 0) a head is marked at the earliest
512 cycles after its flag. With *P* = 9.2, *J* = 0 and all 16 inputs holding, W is 504.2 cycles at
*F* = 28 and 513.4 at *F* = 29, so the bound meets that lifetime while no head has more than 28
flagged heads ahead of it on its output (30 with combinational flags). Where every one of the 128
queues of an output is flagged at once, W reaches about 1,427 cycles for those packets and about
8,957 cycles at MTU 4096, 17 cycles more than with combinational flags. The hold bounds the wait but
adds no bandwidth, and an output that is offered more than it carries still drops.

Runs
~~~~

The tests below run in ``make test``. The hold counts and waits of ``top_reconf_hoq_full`` were
taken with a probe bound to ``gd_alloc_ucres`` outside the repository. Tests without
``HOQ_LIMIT`` flag no head and form no hold.

=====================================  ========================================================
Test                                   Result
=====================================  ========================================================
``top_reconf_hoq_full``, seeds 1 to 3  pass, no HOQ drop (196 with seed 1 before), 642, 624 and
                                       612 holds, 1,083, 1,037 and 1,052 flagged heads
                                       committed, the longest 266, 311 and 258 cycles after
                                       its flag (512 from flag to mark)
``top_reconf_hoq_net``, ``_small``     pass
``top_drop_hoq_*`` (``HOQ_LIMIT`` 1)   pass
``top_uniform90_full``                 0.9988 of offered accepted, as before
``top_perm58_full``, ``_net``          0.9934 and 0.9919 packet per port per cycle, as before
                                       (missed target, listed known)
``alloc_full``, ``alloc_small``,       pass, with ``starve_i`` low
``alloc_vl_full``
``alloc_between_holds_full``,          pass, the two flagged commits 3 to 6 cycles apart with
``_small``                             no unflagged commit between them
``alloc_starve_cells_full``            pass, eight flagged one-cell heads of one input among 15
                                       streams, the last 9 cycles after its flag (bound 14),
                                       and a backlog of one-cell packets on all 128 queues of
                                       one output, 2,545 flagged heads committed, the longest
                                       158 cycles after its flag (bound 226, and 269 with 1,498
                                       committed before one flagged head per cycle)
``alloc_starve_full``                  pass, the backlog of packets of one to four cells at
                                       387 cycles at most (bound 712, 377 before)
=====================================  ========================================================

After the close at a handover, ``top_reconf_hoq_full`` was run again with seeds 1 to 3 and passed,
and ``top_uniform90_full`` and ``top_perm58_full`` gave the figures above. The hold counts and
waits of the table were not taken again. The same holds after one flagged head per cycle, with
``top_perm58_net`` at 0.9919 and ``top_uniform90_net`` at 0.9995 accepted.

Two flagged one-cell heads in one queue, for two VLs of one output, are served by the hold one at
a time, because the second only becomes head, with a new timer, when the first has left. The
second then competes in the ordinary rounds against the streams on the other VL, which is where
the handover to the inputs kept out (Holds and the late checks) lets it in. With that rule,
``top_starve_cells_shared_full`` and ``_small`` pass, the second packet leaving 25 cycles after
the return with two stream packets between the two. Before it, the second packet waited behind 19
and 41 stream packets. After that change ``alloc_starve_full`` and ``alloc_starve_cells_full``
gave the figures of the table, ``top_reconf_hoq_full`` passed with seeds 1 to 3 (its hold counts
were not taken), ``top_uniform90_net`` accepted 1.0010 and ``top_perm58_net`` gave 0.9919.

After the record kept each input's place until it commits (Holds and the late checks), both
``top_starve_cells_shared`` tests still pass with the second packet 25 cycles after the return,
``top_starve_cells_full`` and ``_small`` pass, ``top_reconf_hoq_full`` passes with seeds 1 to 3
(hold counts not taken), ``top_perm58_full`` gives 0.9934 and ``top_perm58_net`` 0.9919,
and ``top_uniform90_full`` accepts 1.0004 and ``top_uniform90_net`` 0.9989.

With the registered flags, candidate and load figure (RTL of commit 524991b and its tests), the
allocator, request stage and top-level runs below pass with the bounds restated above, apart from
the listed known failures.

=====================================  ========================================================
Test                                   Result
=====================================  ========================================================
``top_reconf_hoq_full``, ``_s2``,      pass
``_s3``
``top_uniform90_full``                 0.9988 of offered accepted, as before
``top_perm58_full``, ``_net``          0.9934 and 0.9919 packet per port per cycle, as before
                                       (missed target, listed known)
``top_uniform90_net``                  0.9995 accepted
``top_latency_net``                    16 cycles at most, 16.0 on average
``alloc_starve_full``                  pass, the backlog of packets of one to four cells at
                                       390 cycles at most (bound 729)
``alloc_starve_cells_full``            pass, the eight flagged heads at 10 cycles at most
                                       (bound 16), the one-cell backlog at 159 (bound 243)
``alloc_between_holds_full``           pass, the two flagged commits 4 to 6 cycles apart with
                                       no unflagged commit between them
``alloc_full``                         pass, the multicast behind its own input's stream
                                       granted within 24 cycles (bound 27)
``alloc_hold_skip_full``, ``_small``   pass, 7 one-cycle waits for a stale flag over the 9
                                       offsets
``alloc_mcres_small``                  pass, 16 checks
=====================================  ========================================================

With the handover to the inputs kept out merged in beside the registered flags, candidate and load
figure, the runs below pass, apart from the listed known failures (``alloc_credit_hold_*`` and
``top_perm58_*``). Every other ``alloc_*`` test at both sizes, ``voq_small``, ``voq_full``, the
``voq_req_*`` tests, ``top_smoke_small``, ``top_uc_random_small``, ``top_reconf_small``,
``top_mc_gated_small``, ``top_mc_copy_fall_small`` and the ``top_adaptive_*`` tests of the small
and network builds pass as well.

=====================================  ========================================================
Test                                   Result
=====================================  ========================================================
``top_uniform90_full``, ``_net``       1.0004 and 0.9989 of offered accepted
``top_perm58_full``, ``_net``          0.9934 and 0.9919 packet per port per cycle (missed
                                       target, listed known)
``top_latency_net``                    16 cycles at most, 16.0 on average
``top_starve_cells_shared_full``,      pass, the second packet 26 cycles after the return with
``_small``                             two stream packets between the two (bound 31.4)
``top_starve_cells_full``, ``_small``  pass
``alloc_kept_out_full``, ``_small``    pass, at most 3 grants of others between two grants of
                                       one input (bounds 6 and 2), the output hold beside a
                                       recorded input 4 cycles after its flag (bound 9), the
                                       reservation 20 to 21 cycles after showing (bound 24),
                                       idle at most 2 cycles beside a claim or a discarded
                                       head and 7 beside the head short of pool credit
``alloc_starve_full``                  pass, the backlog at 390 cycles at most (bound 729)
``alloc_starve_cells_full``            pass, the eight flagged heads at 10 cycles at most
                                       (bound 16), the one-cell backlog at 159 (bound 243)
``alloc_between_holds_full``           pass, the two flagged commits 4 to 6 cycles apart with
                                       no unflagged commit between them
``alloc_full``                         pass, the multicast behind its own input's stream
                                       granted within 24 cycles (bound 27)
``alloc_hold_skip_full``, ``_small``   pass, 7 one-cycle waits for a stale flag over the 9
                                       offsets
``alloc_vl_full``                      pass, the VL 1 packet beside two VL 0 streams after 4
                                       stream grants and 8 cycles at most (bound 4 grants)
=====================================  ========================================================

Heads short of credit
~~~~~~~~~~~~~~~~~~~~~

The output hold alone takes only heads that are ready and fit. A flagged head that is short of
credit would get nothing from it, and while one-unit heads of other inputs take each returned
unit, it would never fit and would be marked at the lifetime (U2, and V3 for heads on other VLs of
the output that share the pool). The credit hold below answers that case.

Credit hold
~~~~~~~~~~~

A credit hold keeps one output channel (*o*, *h*) for a flagged head H that is ready but short of
credit. While it stands, no head but the holder's flagged ones is requested on (*o*, *h*), and a
packet of another VL *u* of *o* is requested only while it cannot lower H's credit, that is within
*u*'s own reserve or within the part of the pool that VL *h* cannot use under its ``VL_CAP``. Every
returned unit that H can use therefore stays for H. The output is not closed and its VL choice is
not forced, so the other VLs go on being served. Once H fits, it is an ordinary flagged head of
the holder and closes the output the way the output hold does.

We do not add a second kind of claim beside the output hold. Each output keeps one claim register,
``hold_q[o]``, owned by one input and taken through R's existing pick. What the claim does depends on
the holder's flagged heads for *o*:

* while one of them is ready and fits, the claim acts as the output hold described above;
* while none fits and one is short, the claim becomes a credit hold on that head's output VL *h*.

An output therefore carries at most one claim of either kind by construction, and a credit hold
always starts as an output hold of the same input.

**Reach.** A credit hold is worth keeping only for a head that its channel can take once the
channel's own credit has come back. tx works out, for each VL *v* of its output, the reach figure

   R[v] = min(VL_CAP, pool - sum over u != v of res[u])

in cells (units over ``CELL_UNITS``, rounded down), from the reserves and pool of the receiver's
last advertisement and the ``VL_CAP`` register, and registers it. Above the largest packet's cells
the figure saturates, which changes no compare. It is zero while the link is down and before POOL,
and it changes only at an advertisement, a write of ``VL_CAP`` or a link change. gd_switch gives every voq the figures
of every output (``reach_o`` of tx, ``reach_i`` of voq), and none of them pass through alloc. In
the request stage a flagged head that is ready but does not fit counts as short only when its own
charge in cells is at most R of its channel. Only such a head makes the holder's report ask for a
credit hold, keeps a standing credit hold on its VL, and shows its flag to R while it is short. A
flagged head beyond its reach shows its flag to R only while it fits, as before the credit hold was
built. It takes no claim of either kind, waits on the ordinary rounds and is marked at its lifetime
if it never fits. A credit hold whose head falls beyond its reach (the receiver advertised a smaller
pool) ends when the report stops naming it, the usual end of a credit hold.

A receiver that keeps the reserve rule (interface specification, Credits) has every reserve at
least the largest packet, so every head is within its reach there. At full size with the switch's
own defaults R is 442 units on every VL, 376 above the largest packet. The figure matters toward a
receiver that advertises less. For example, the receiver of output 2 advertises a pool of one
largest packet less one cell and no reserve, with ``VL_CAP`` the same figure, input 3 streams
one-cell packets to output 2 on VL 0, and input 1's largest head for (2, VL 0) is flagged. It is
beyond its reach, so output 2 keeps carrying input 3's stream while input 1's head waits for its
lifetime. A one-cell flagged head of input 0 for output 2 is within its reach, so it takes the
claim, an output hold while it fits and a credit hold while it is short, and in ``alloc_starve_*``
it commits 3 cycles after its flag (bound 9). A head beyond its reach that fits now and then, by
contrast, shows its flag only in those cycles and otherwise waits in the ordinary rounds' round
robin, so the output hold's bound does not cover it (design review, CR9). The figure is compared
per head, so a head queued under an older, larger MTU is judged by its own charge too.

The claim's kind, ``fresh_q`` and the pick that passes over a credit holder are in
``gd_alloc_ucres``, the report and the bar in each input's request stage (``gd_voq_req``), C's zero
rule in ``gd_alloc``, the hold-back of a multicast candidate in ``gd_alloc_mcres`` and tx's room and
reach in ``gd_tx_credit``. gd_switch gives each tx its output's held VL from the claim broadcast, and
every voq the reach figures of every output.

**Room of the other VLs.** tx keeps ``out[v]`` per VL, the receiver's reserves ``res[v]`` and its
pool, and its credit figure is::

   head[v]  = max(0, res[v] - out[v])
   free     = pool - sum over u of max(out[u], res[u])
   avail[v] = min(VL_CAP - out[v], free + head[v])

A packet of charge *c* on VL *u* takes ``max(0, c - head[u])`` units from ``free`` and leaves
``out[h]`` alone. H's figure ``avail[h]`` is therefore untouched by it as long as that take is no
more than the pool that VL *h* cannot use anyway::

   spare[h] = max(0, free + head[h] - (VL_CAP - out[h]))
   room[u]  = head[u] + spare[h]

While H waits on the pool, ``spare[h]`` is zero and ``room[u]`` is *u*'s exact headroom under its
reserve. While H waits on ``VL_CAP``, the other VLs may also take the pool above what VL *h* can
hold. A first form of this design compared ``avail[u] - avail[h]`` in the allocator instead. That
figure cut VL *u* by ``head[h]``, so with a pool full of new packets at closed gates an old packet
of VL *u* that fits its own reserve waited on VL *h* (CH2), and a debit of VL *u* still in flight
was taken off both terms and cancelled in the difference (CH1).

tx is told the held VL of each output (``held_i`` and ``held_vl_i`` of gd_tx, from ``credit``,
``room`` and ``vl`` of ``hold_o`` in gd_switch), and for a credit-held output it sends ``min(avail[u],
room[u])`` for every VL *u* other than *h*, and ``avail[h]`` as before. ``head[u]`` is worked out
per cycle from ``out``, ``res`` and the debits of the last two cycles on VL *u* only, so it reflects
every debit in the same cycle as ``avail`` does, and the allocator's subtract of the debit in flight
covers it as it covers ``avail``. A return that tx has not yet counted only makes ``head[u]`` low.
``spare[h]`` comes from the exact pipeline with the pool part of every debit of the window taken
off. A debit on another VL lowers ``free``, and so ``spare[h]``, by exactly its pool part, and a
debit on *h* lowers both terms of ``spare[h]`` alike and leaves it as it was, so taking its pool
part off too only makes the figure low. The part of a debit that its own reserve pays is off
``head[u]`` already and must not come off ``spare[h]`` as well. Taking the whole debit off both,
as an earlier form did, lowered ``room[u]`` by up to twice the debit, below the figure E had judged
against, and a second-round commit judged on the old figure then went past the credit
(``a_credit_not_negative`` and ``a_debit_fits`` in ``top_stress_flap_full`` with the shallow-queue
rule of the second permutation attempt). Two commits on two other VLs cannot both spend the same
spare units, because the allocator takes every debit in flight off every VL of the output and tx
takes the pool part of every debit of its window off ``spare[h]``.

tx forms the room from the claim of two cycles before (``HELD_LAG``, two registers in gd_tx on
``held_i`` and ``held_vl_i``). A request that E judged against the plain figure in the last cycle
before the bar commits in M1 one cycle later or in M2 two cycles later, and its debit reaches tx one
cycle after its commit. With the lag those debits still meet the plain figure they were judged
against. Without it, tx's room met them, and the room of a VL over its reserve can be zero while its
plain figure is two cells, so ``a_debit_fits`` and ``a_credit_not_negative`` fired in
``top_credit_hold_vl_small`` (Cycle by cycle).

For example, take the case of CH1. VL 0 is held for a 10-unit head, VL 1 has 2 units of reserve
left (``head[1]`` = 2) and the pool is what VL 0 waits on, so ``spare[0]`` = 0 and VL 1's figure is
2. Input 0's one-cell VL 1 head commits at 100. C at 101 takes its 2 units off VL 1's figure, which
leaves 0, and tx's figure for VL 1 is 0 from then on, so input 1's VL 1 head waits for a return on
VL 1 instead of taking two pool units.

The window of tx's exact figure changes too. A debit of VL *u* lowers the figure of another VL only
by the units it takes from the pool, ``max(0, c - head[u])`` with ``head[u]`` as tx knows it at the
debit, so tx keeps that part beside each debit of the window and takes the whole charge off VL *u*
and only the pool part off the others. A stream of other VLs within their reserves then no longer
keeps H's figure low for the seven cycles of the window.

tx's part is built in ``gd_tx_credit``: the room of the other VLs while a VL is held, the pool part
of each debit in the window, and ``a_held_debit_in_room``. ``tx_credit_small`` and
``tx_credit_full`` hold a VL drawn at random at each of three caps (one that leaves no spare pool,
one that leaves much, and one that leaves a few units), send a packet every eighth cycle and then
one in every cycle, and check every figure against the credit rule and the room worked out by the
testbench, and that no debit of another VL lowers the held VL's credit. Four faults planted in a
copy of ``gd_tx_credit`` (no room, no pool part, no window on ``spare``, no debit in the headroom)
each failed both tests. They also check in every cycle of a steady hold that no figure falls by
more than the debit of the cycle before, with a phase that holds a VL and sends the other VLs debits
that their headroom pays. The earlier form of the spare pool, which took such a debit off twice,
fails ``tx_credit_small`` on that check and passed the tests without it.

**Credit in cells.** This part is built (Credit loop). ``avail_i`` and ``credit_o`` carry cells, and
every compare gives the same answer as it did in units. It freed one bit per VL on each of the two
ports, 256 bits in all, and ``make alloc-ports`` counts 15,683 bits. The unit targets of ``make
synth`` gave ``gd_voq_req`` 50,284 cells and a worst slack of -56.0 ps, from ``debit_i`` through the
now narrower debit subtract into ``uc_req_q`` (50,511 and -196.0 ps before), and ``gd_alloc``
92,026 cells and -166.1 ps into ``late_old_q`` (91,710 and -335.1 ps before). The allocator's
change touches only stage C, so its gain on ``late_old_q`` is not explained by it and may not hold
in another run.

**Figures in C.** C registers the credit as today, one figure per output and VL less the debit in
flight, and only adds this rule. tx forms ``avail_i`` from the claim of ``HELD_LAG`` + 1 cycles
before, which C keeps (``formed_q`` and ``formed_vl_q``, three deep). C registers zero for VL *u* of *o* when the claim of this cycle is a credit
hold with ``room`` on a VL *h* other than *u*, or the holder's report in ``short_i`` names such a VL
*h* with ``room``, and tx did not form the figure under a credit hold with ``room`` on that same
*h*. The report is what R reads in the
same cycle, so the second term covers the claim that E will see with this figure, and a room
formed for another held VL is not used, because its ``spare`` may be larger. Every figure that E
compares for another VL of a credit-held output is then tx's room or zero, from the first cycle
of the bar and across a change of the held VL within a claim (CH6). A zero that comes from a
report which R ignores or blocks costs the other VLs one cycle.

**Report (E).** Each request stage registers one report for the output that its input holds (an
input holds one at most, so the report does not name the output):

* ``{1, room, h}`` when the claim is already a credit hold on *h* and one of the input's flagged
  heads on (*o*, *h*) is still ready;
* otherwise ``{1, bar, h}`` when the claim is a credit hold on *h*, the input has other flagged ready
  heads for *o*, and the figures that E judges may still be tx's room;
* otherwise ``{1, room, v}`` when none of its flagged ready heads for *o* fits and one is short, with
  *v* the lowest output VL among the short ones;
* otherwise no report.

A head counts as ready here only while its output link is up and it fits or is short within its
reach (Reach), so the first rule keeps a credit hold only for a head that fits or can still come to
fit. The report is registered in E beside the requests (``short_q``), from the same judgement, and
leaves voq as ``short_o``.

The second rule is there for a holder with flagged heads on several VLs. Under a credit hold on *h*
the other VLs' figures are tx's room, which says nothing about whether the holder's own heads there
would fit. So when H has gone, the claim keeps the bar on *h* but no longer asks tx for the room
(``room`` clear), and E judges the other heads once its figures are plain again. That is the case
when the claim asked for the room in none of the last ``HELD_LAG`` + 2 cycles (four) and the report
of the cycle before did not ask for it either, which E keeps in five flops. Without this rule every further
head of the holder waited for its own credit hold, six cycles each, and ``top_starve_cells_full``
gave its eighth head 60 cycles after the return against a bound of 42.4.

**Starving flags.** The per-output flag that voq gives R becomes "flagged and ready, and fitting or
within its reach". A head short of credit within its reach is therefore a candidate for the claim,
and a holder whose flagged head stops fitting keeps its claim instead of losing it (the second half
of U2).

**R.** R keeps the claim per output:

=====================  ===========================================================================
Register               Contents
=====================  ===========================================================================
``hold_q[o]``          valid, holding input, ``credit`` (the claim bars a channel), ``room`` (tx
                       sends the other VLs their room) and the VL
``fresh_q[o]``         the claim got a new holder in the cycle before, so the holder's report
                       does not yet reflect it
``count_q[o]``,        as for the output hold
``ptr_q[o]``,
``in_ptr_q[i]``
=====================  ===========================================================================

A claim is taken and released by the output hold's rules, on the changed flags. A holder lets go
when it has no flagged ready head for *o* left, or after ``NUM_VLS`` data commits on *o*. An output
without a holder picks its next candidate round robin, and each input that holds no other output
takes one of the outputs that picked it. An output whose pick holds an output hold elsewhere waits
for it and keeps its pointer there, as before. An output whose pick holds a credit hold elsewhere
does not wait, because a credit hold can last as long as the downstream takes to return a packet's
charge. R leaves an input whose claim is a credit hold (in ``hold_q``) out of every other output's
pick, so such an output picks its next candidate in the same cycle, and the input gets its turn
there when the pointer comes round again (CH4).

In every cycle R copies the holder's report into ``credit``, ``room`` and the VL, with these
exceptions:

* R ignores the report while ``fresh_q[o]`` is set.
* R neither sets ``credit`` on *o* nor keeps it across a handover while *o* is in the mask of the
  standing multicast reservation or of any input's multicast candidate (``mc_cand_i``). Every
  candidate of the cycle can become the reservation that R writes in it, so this also covers a
  reservation and a credit hold that would start together (CH5).
* When a credit hold ends and the same cycle hands *o* to a new holder, the new claim keeps
  ``credit``, ``room`` and *h* until the new holder's report is read, unless the rule above blocks
  it.

The third rule keeps the channel barred between two credit holds. If the new holder does not need
it, the channel stays barred for two cycles more than needed.

R picks no multicast candidate whose mask holds an output with a standing credit hold. Its pick
waits until that credit hold ends, and the second rule then keeps ``credit`` from coming back on
the output until the reservation has taken it.

**Bar (E).** Every request stage decodes, from ``hold_o``, the channels that another input's credit
hold bars (``credit`` set, holder not this input), and on the holder's own input the heads on
(*o*, *h*) that are not flagged. A barred head forms no request and no VL request. The bar is
applied where the link state is applied today (``uc_head_up``), so a barred head still counts as
waiting for its head-of-queue timer, its starving flag and the load flags. It still shows to R as
flagged and ready, which makes it a candidate for the claim when the claim ends.

A multicast head with a copy on a barred channel forms no request either, but it still counts
toward ``MC_WAIT_CYCLES`` while its copies are ready and fit apart from the bar, and it can become
a candidate. R holds the pick of such a candidate as above, and the candidate keeps ``credit``
off its outputs, so it takes the reservation when the credit hold it waits for ends (CH3).

**Rounds.** M1 and M2 are unchanged. A held output is closed in a round only when that round carries
the holder's starving request, whatever kind the claim has. A credit holder whose H is still short
forms no starving request, so the output goes through the ordinary rounds for its other VLs. The
handover compare of the rounds (``hold_next_i`` against ``hold_i``) reads the valid bit and the
holder only, so that a change of kind alone does not close the output.

**End.** A credit hold ends when R stops reading a report for it. That happens when H commits (its
flag leaves with the dequeue), is discarded, or stops being ready because a gate closes or its
link goes down. The claim as a whole ends when the holder has no flagged ready head left for *o* or
after ``NUM_VLS`` commits. If the claim continues after its credit hold ends, it acts as an output
hold again, or as a credit hold on the next short head's VL once the holder reports one.

Cycle by cycle
""""""""""""""

Take a claim that R gives to input *p* for output *o* in cycle *f* (the cycle in which *p*'s
flagged, ready, short head H first shows in the flags). The credit hold then takes effect as in
the table.

=====  ============================================================================================
Cycle  Events
=====  ============================================================================================
f      R picks *p* for *o*. ``hold_q[o]`` = {*p*, output hold} from *f+1*.
f+1    ``fresh_q[o]`` is set, so R ignores *p*'s report. E of *p* sees the claim, finds H short and
       nothing of its own fitting, and registers the report {1, room, *h*}. *p* forms no starving
       request for *o*, so *o* is not closed.
f+2    R reads the report and writes the credit hold on *h*, in ``hold_q[o]`` from *f+3*. C sees
       the same report, and ``avail_i`` was formed under the output hold, so C registers zero for
       every other VL of *o*.
f+3    E of every other input bars (*o*, *h*) and finds no credit on the other VLs of *o*. tx
       registers the credit hold, which it uses two cycles later. C registers zero once more, from
       a figure formed under the output hold. The last requests formed without the bar (E at
       *f+2*) run in M1 at *f+3* and in M2 at *f+4*. M2 skips an output committed in either cycle
       before it, so they commit at most two packets on *o*, and only with credit that E at *f+2*
       saw. Their debits reach tx at *f+4* and *f+5*, where tx still sends plain figures.
f+4    C registers zero, from a figure formed under the output hold.
f+5    tx forms the room figures. C registers zero once more.
f+6    C registers tx's room figures for the other VLs of *o*.
f+7    E judges the other VLs of *o* against their room.
x      First cycle in which ``avail_i[o][h]``, less the debit leaving, covers H's charge. C
       registers it.
x+1    E of *p* judges H ready and fitting. H is now a flagged fitting head on the held output, so
       *p* forms a starving request for *o*, and its report still names *h*.
x+2    M1 closes *o* for *p*'s starving request and H commits once *p* and *o* are offered.
x+3    ``deq_o`` carries H. voq drops the flag of H's queue from now, but R still reads the
       flag and the report of *x+2*, so it keeps the credit hold and sets ``pass_q[o]`` if
       another input flags *o*.
x+4    R reads *p*'s starving flag for *o* without H and releases the claim (unless another
       flagged head of *p* is ready). ``pass_q[o]`` closes *o* in both rounds. The other
       inputs' E stops applying the bar at *x+5*.
=====  ============================================================================================

Before *f+3* the claim acts as an output hold whose head does not fit. The rounds treat it as no
claim, except for the close at a new holder (Handover between holds), which keeps *o* idle in M1 at
*f+1* and in M2 at *f+1* and *f+2*. The other VLs of *o* get no credit in E from *f+3* to *f+6*.

The merged RTL had tx form the room at *f+3*, as the credit hold did before the flags were
registered. In ``top_credit_hold_vl_small`` the close at the new holder idled M1 at *f+1*, and a
stream input then committed one-cell VL 1 packets at *f+2* and *f+3* on requests judged against the
plain figure of two cells. The second debit reached tx at *f+4*, where tx already sent VL 1 its room,
zero after the first, so ``a_credit_not_negative`` and ``a_debit_fits`` fired. Such a pair could
come with combinational flags too, but the streams of that test then committed in alternate cycles
there. ``alloc_credit_hold_*`` now holds the shortest case: a one-cell VL 1 head judged against a
plain figure of two cells in the cycle before the bar, with a room of zero, whose debit the
testbench checks against the figure that its own credit model sends for the cycle.

Between *f+7* and *x* the returns on (*o*, *h*) and the pool build up for H. The allocator still
takes each debit in flight off every VL of *o*, H's included, for the one or two cycles until tx's
figure holds it. While another VL of *o* commits in every cycle, H therefore needs up to two such
debits more than its charge, and where ``avail[h]`` cannot rise that far it waits until the other
VLs pause. The credit hold does not bound that case.

For a credit hold handed over from another input at *c* (the first holder's H committed at
*c-1*), ``hold_q[o]`` keeps ``credit`` and *h* with the new holder from *c+1*, ``fresh_q`` is set at
*c+1* and the new holder's report is read at *c+2*. The other inputs never see the channel open.

When H on *h* commits and the holder has a flagged head left on another VL, its report keeps the
bar on *h* alone (``room`` clear), so (*o*, *h*) stays barred while tx sends plain figures for every
VL of *o*. E of the holder judges its other heads against plain figures from the fifth cycle after
R wrote the bar alone. Heads that fit form starving requests and close the output. If none fits,
the report names the lowest short VL *h'* with ``room``, R writes the credit hold on *h'* in the
next cycle, and E frees (*o*, *h*) in the same cycle as it bars (*o*, *h'*). C saw that report a
cycle earlier and registered zero for every VL but *h'*, because tx formed those figures without
the room under *h'*. It does so again in the next three cycles, so the other VLs are judged against
their room under *h'* from the fifth cycle on (CH6). While the bar stands alone, the other VLs of *o* are
judged against plain figures, so for those few cycles a head of another input on a third VL can
take pool units that a short head of the holder will wait for.

Ports
"""""

=============================  =================  ===========  ===================================
Port                           Module             Bits         Change
=============================  =================  ===========  ===================================
``avail_i``                    gd_alloc           1,152        cells instead of units
``credit_o``                   gd_alloc           1,024        cells instead of units,
                                                               zero where tx's figure was formed
                                                               under another claim
``credit_i``                   gd_voq_req         1,024        cells, debit taken off in cells
``hold_o``                     gd_alloc           80 to 160    ``uc_hold_t`` gains ``credit``,
                                                               ``room`` and ``vl``
``hold_i``                     gd_voq_req         80 to 160    the same broadcast
``held_i``, ``held_vl_i``      gd_tx              new, 4       a credit hold on its output and
                                                               its VL, from ``hold_o``
``short_i``                    gd_alloc           new, 80      per input, valid, ``room`` and VL
                                                               of the report (``uc_short_t``)
``short_o``                    gd_voq_req         new, 5       the report register
``starve_i`` / ``starve_o``    both               unchanged    flagged and ready with the link
                                                               up, fitting or within its reach
``reach_o``                    gd_tx,             new, 48      reach figure of each VL in cells
                               gd_tx_credit                    (``flits_t``), saturated above the
                                                               largest packet
``reach_i``                    gd_voq,            new, 768     the reach figures of every output,
                               gd_voq_req                      from every tx through gd_switch
=============================  =================  ===========  ===================================

``gd_alloc_elig`` takes its credit in cells and loses its own shift. ``gd_alloc_ucres`` takes
``short_i``, the reservation's mask and the candidates' masks, ``gd_alloc_mcres`` takes the credit
holds, ``gd_alloc_match`` compares only the valid bit and the holder of ``hold_i``, and gd_switch
and the allocator's unit harness connect ``short`` and tx's held VL. tx gets its held VL from
the ``hold_o`` broadcast, so ``gd_alloc`` needs no port for it. The reach figures run from tx to the
voqs and do not pass through ``gd_alloc``. The allocator's unit harness drives ``reach_i`` of its
request stages from the testbench's own credit model of each output (Reach). The bit counts of the
table are at full size, where a figure takes 6 bits. ``make alloc-ports`` counts
15,843 port bits (15,683 + 80 + 80), 157 under the limit of 16,000, which leaves room for the 16
bits that the registered starving flags, multicast candidate and load figure will add.

Multicast and other claims
""""""""""""""""""""""""""

The multicast reservation keeps its precedence over the unicast claim, as it has over the output
hold. The credit kind is never set or carried over on an output in the mask of the reservation or
of a multicast candidate, so a reservation that comes first, or together with the credit hold,
takes the credit that it was judged with and the credit hold follows its commit. The credit kind of
a short head waits for every multicast candidate on its output, which the bound counts in *M*. A
multicast head that meets a credit hold already standing on one of its outputs was meant to keep
counting toward its wait, become a candidate and take the reservation once that credit hold has
ended, ahead of the next credit hold on the output (CH3). Since the flags were registered it is no
candidate while another input's claim stands on its outputs, so this does not hold in the RTL
(Registered flags and the credit hold).

Registered flags and the credit hold
""""""""""""""""""""""""""""""""""""

The starving flags leave voq from ``starve_q`` (Starvation reservation, Registered flags) with
the credit hold's meaning, flagged and ready with the link up, fitting or within its reach. The report leaves
from ``short_q``, and both are formed in the same cycle from the same flags less the queue in
``deq_i``, so R never reads a flag and a report that belong to different commits. Both are one
cycle old when R reads them, so both miss the commit in R's own ``deq_q``, and the rules of the
registered flags cover it for the claim of either kind.

* R takes a claim one cycle after voq forms the flag, as for the output hold. The cycle table
  above counts from *f*, the cycle in which R reads the flag, and ``fresh_q`` still keeps R from
  reading the report until the new holder's E has seen the claim, so the credit kind starts at
  *f+3* as before.
* An output's round robin first passes over every input that holds a credit hold elsewhere
  (CH4), and the wait for a stale flag (``skip_q``) applies to the input that it then reaches.
  The output therefore never waits for a credit holder, and waits one cycle at most for an input
  whose flag may be stale.
* ``pass_q`` follows any commit or discard of the holder on *o* in ``deq_q`` while another input
  flags *o*, whatever the kind. When H commits, R keeps the credit hold for one cycle more on the
  stale flag and report, and ``pass_q`` closes *o* in that cycle, so the bar ends one cycle later
  than with combinational flags.
* A credit hold that ends hands its kind to the next holder only when R takes one in the same
  cycle. When the round robin reaches an input with a stale flag first, R takes no holder in
  that cycle, the kind is lost, and the next holder must build the credit hold again from its
  own report.

The multicast pick is made in two steps. R first passes over every candidate whose mask holds an
output under a credit hold, the holder's own input included, as the credit hold requires, and
the pointer can move past it. Of the candidates that remain, the first one that R reaches is
taken unless it has left, lost its readiness or met another input's hold since voq registered
it, in which case R takes no holder and keeps the pointer (the late pick). A credit hold thus
never makes the reservation wait, but a plain hold that arose since the candidate was registered
does. The credit kind is blocked by the registered candidates, which include every candidate that
R may pick in the cycle, so a reservation and a credit hold still never stand on one output.

voq offers no multicast queue whose copy set meets another input's hold, of either kind. A
multicast head whose copy lies on another input's credit-held output is therefore no candidate
while that claim stands, does not block the credit kind, and waits until the output has no claim
of another input. Where the claims of other inputs follow each other on the output without a gap,
the credit kind is handed from holder to holder and the head waits for all of them. The answer to
CH3 therefore does not hold in this RTL. Its case runs alone in ``alloc_credit_hold_mc_small`` and
``_full``, listed as known failures, and the rest of ``alloc_credit_hold_*`` passes.

We looked at keeping such a head a candidate beside a credit hold (the rule above would then apply to
output holds alone) and at letting it go ahead of the claim handed on when the credit hold ends.
The review of that change (design review, CR5 and CR6) showed that it does not give CH3 and that it
ties outputs together, so it is not built. At the handover the new holder's claim is an output hold
(the candidate keeps the credit kind off), which takes the head out of the candidates again, and
the next holder's report then sets the credit kind. A candidate with a copy on another output also
keeps the credit kind off that output, so a short head there can starve behind the streams while
the candidate waits. In the full-size case the head also becomes a candidate only three cycles
after the first head has committed, and it no longer fits then, because that commit took the VL's
credit. The fix that the review proposes is a pending multicast record in R: the first candidate
passed over for a standing credit hold is recorded, no credit kind starts or carries over on its
outputs while it is recorded, and it is taken ahead of the pointer once no credit hold stands on its
mask. It is not built (Known issues).

On the RTL of the merge (commit bafd96b) the runs below were made with ``dv/run_tests.sh``. Every
other ``alloc_*`` test, ``voq_small``, ``voq_full``, the ``voq_req_*`` and ``tx_*`` tests,
``top_smoke_small``, ``top_uc_random_small``, ``top_reconf_small``, ``top_credit_hold_small``, the
``top_starve_cells_*`` tests and the ``top_adaptive_*`` tests of the small and network builds
pass.

======================================  ====================================================
Test                                    Result
======================================  ====================================================
``top_uniform90_full``, ``_net``        1.0004 and 0.9989 of offered accepted
``top_perm58_full``, ``_net``           0.9934 and 0.9919 packet per port per cycle (missed
                                        target, listed known)
``top_latency_net``                     16 cycles at most, 16.0 on average
``top_reconf_hoq_full``                 pass, seed 1
``top_credit_hold_full``                pass, the short head at the pins 683 cycles after
                                        its arrival
``top_credit_hold_vl_full``             pass, 679 cycles
``top_credit_hold_vl_small``            fail, ``a_credit_not_negative`` and ``a_debit_fits``
                                        as the credit hold starts (Known issues)
``top_starve_cells_full``               pass, the last of eight heads 33 cycles after the
                                        return (bound 42.4)
``top_starve_cells_shared_full``        pass, 28 cycles after the return with four stream
                                        packets between the two heads (bound 31.4)
``alloc_credit_hold_full``, ``_small``  fail, the multicast beside two credit holds commits
                                        after both heads (Known issues)
``alloc_starve_full``, ``_small``       fail in the case of a head that can never fit, as
                                        before the merge (Known issues)
``alloc_mcres_small``                   pass, 18 checks
======================================  ====================================================

With tx's two-cycle lag, the reach figure and CH3 in a test of its own (RTL of commit 3e49677),
``make lint elab alloc-ports`` passes with 15,859 port bits on ``gd_alloc`` (the reach figures do
not pass through it), and the runs below were made with ``dv/run_tests.sh``. Every other
``alloc_*`` test at both sizes, ``voq_small``, ``voq_full``, the ``voq_req_*`` and ``tx_*`` tests,
``top_smoke_small``, ``top_uc_random_small``, ``top_reconf_small``, the ``top_starve_cells_*``
tests at both sizes and the ``top_adaptive_*`` tests of the small and network builds pass as well.

======================================  ====================================================
Test                                    Result
======================================  ====================================================
``top_uniform90_full``, ``_net``        1.0004 and 0.9989 of offered accepted
``top_perm58_full``, ``_net``           0.9934 and 0.9919 packet per port per cycle (missed
                                        target, listed known)
``top_latency_net``                     16 cycles at most, 16.0 on average
``top_reconf_hoq_full``                 pass, seed 1
``top_credit_hold_full``, ``_small``    pass, the short head at the pins 683 cycles after
                                        its arrival (743 small)
``top_credit_hold_vl_full``,            pass, 679 cycles (741 small)
``_small``
``top_starve_cells_full``               pass, the last of eight heads 35 cycles after the
                                        return (bound 42.4)
``top_starve_cells_shared_full``        pass, 28 cycles after the return with four stream
                                        packets between the two heads (bound 31.4)
``alloc_credit_hold_full``, ``_small``  pass. The 10-unit head among streams commits 21 to
                                        24 cycles after its flag (23 to 26 small), the CH1
                                        case 41 cycles after its flag (39 small) with one VL 1
                                        head before it, and the case of a head judged before
                                        the bar commits on its plain figure 2 cycles after
                                        the claim, within the figure tx sends
``alloc_credit_hold_mc_full``,          fail, listed known: the multicast commits after both
``_small``                              heads (CH3)
``alloc_starve_full``, ``_small``       pass: the head beyond its reach takes no claim,
                                        output 2 idles in none of 193 cycles, and the one-cell
                                        flagged head commits 3 cycles after its flag (bound 9)
``voq_req_credit_full``, ``_small``     pass, 467 barred heads and 94 reports checked (166
                                        and 33 small), with reach figures below a head's charge
``tx_credit_full``, ``_small``          pass, every reach figure checked against the
                                        testbench's own, above and below the largest packet
======================================  ====================================================

The case of a head judged before the bar, with the testbench's check of each debit against its
figure, fails on the RTL of commit 59efd93 at both sizes (run on a copy outside the repository),
through that check and ``a_credit_not_negative``.

After the merge of main's stress cases (commit c47013d), ``make lint elab alloc-ports`` passes
again with 15,859 bits, and the ``top_stress_*`` tests of the small and network builds (three
seeds each), ``top_stress_flap_full``, every small ``alloc_*`` test, ``alloc_starve_full``,
``alloc_starve_cells_full``, ``alloc_hold_count_full`` and ``alloc_credit_hold_full`` pass, with
``alloc_credit_hold_mc_*`` failing as listed. The merge changed no RTL but an assertion that only
the coverage build leaves out, so the other runs above were not repeated.

Bound with credit holds
"""""""""""""""""""""""

A credit hold changes the bound of the output hold (Starvation reservation, Bound) in two terms.
Each holder of *o* ahead of H whose claim turns into a credit hold keeps *o* for its flagged heads
until the downstream has returned its short head's charge on (*o*, *h*). The allocator does not
bound that time. An output that waits for a picked input no longer waits on a credit hold, so *J*
counts only output holds, each at most (``NUM_VLS`` + 3) *P* + 4 cycles plus its own *S*, as before.
H then commits at most

   W = (F + 2 + M) P + N (P + 4) + S + J + Q

cycles after its flag, with *Q* the sum of those credit waits over the holders of *o* up to and
including H's own, and *M* including the copies of the multicast candidates that keep the credit
kind off *o*. With *Q* = 0, which holds while no flagged head is short of credit, W is the figure
of the output hold (505.6 cycles in ``top_reconf_hoq_full`` at *F* = 30). How many credit holds
that test forms, and how long they last, has not been measured. Each credit
hold in the worked example below adds about 25 cycles of *Q*.

An input skipped by an output's pointer because of its credit hold elsewhere gets that output's
next turn when the pointer comes round again, so its flagged head for that output waits one more
round of the output's holds for each skip.

The credit hold adds no dependency between VLs only where every reserve of the receiver covers
the largest packet of its VL, as the reserve rule of the interface specification (Credit) requires
of the switch's own inputs. A VL *u* packet larger than ``res[u]`` fits ``room[u]`` only when
``spare[h]`` makes up the rest, so on an output whose pool H waits on it waits until H commits. The
tests' receivers, with a reserve of one cell per VL, are outside that rule.

Worked example
""""""""""""""

This is the case of ``alloc_credit_hold_*`` and ``top_credit_hold_*``, stepped through by hand.
The runs below give the measured figures. Output 5 gets back one unit every second cycle, inputs 0 to 2 stream one-cell packets
(2 units) to it, and input 7's 10-unit head H for it is flagged, with ``HOQ_LIMIT`` of 4 (512 cycles
from flag to mark). The streams take every cell as soon as it shows, so ``avail_i[5][0]`` is below
2 units when H is flagged at *f*.

In the unit case the streams and H are on VL 0, and VL 0 is at its ``VL_CAP``. R gives output 5 to
input 7 at *f*, and input 7's report makes it a credit hold on (5, VL 0) in ``hold_q`` from *f+3*.
The last stream packet commits at *f+3* or *f+4* and its debit is in ``avail_i`` by *f+6*, when the
channel holds about 1 unit or less. H needs about 10 returns, which take about 20 cycles, so *x* is
about *f+25*, H commits at *x+2*, about *f+27*, and its grant is on ``grant_o`` one cycle later. The
streams request again from E at *x+4*. With the second short head of input 6 (partner 3), the claim
passes to input 6 at *x+3* with the credit hold carried over, the channel starts from about zero
again, and input 6's head commits about 22 cycles after H. The multicast of input 4 (partner 1)
has its copy for output 5 on VL 1. VL 0 waits on its cap, so ``spare[0]`` is the whole pool, the
copy's room is ample, and it commits through the ordinary rounds, since no stream requests output
5 while the bar stands. Its commit comes before it waits long enough to become a candidate. The
flagged one-cell head of input 6 on VL 1 (partner 2) meets input 7's claim and gets no claim of its
own, but its room is ample for the same reason and it is the only request on output 5, so it
commits within a few cycles.

The case of CH1 runs in ``alloc_credit_hold_*`` too. Output 5 holds VL 0 for a 10-unit head that
waits on the pool, VL 1 has one cell of reserve left, and inputs 0 and 1 each have a one-cell VL 1
head for output 5. Exactly one of the two commits before the flagged head, because VL 1 gets no
return in that time and ``spare[0]`` is zero, and the other follows it.

In ``top_credit_hold_*`` the receiver advertises a reserve of one cell per VL and a pool of 32
cells. With the streams on VL 0 (over its reserve) H waits on the pool, ``free`` must reach 10
units, and H commits at about *f+27* as above. In the ``_vl`` tests the streams are on VL 1 and H
on VL 0, which uses none of its reserve, so ``avail[0]`` = ``free`` + 2, ``spare[0]`` is zero and
VL 1, over its reserve, has no room. The streams stop from E at *f+3*, ``free`` must reach 8 units,
and H commits at about *f+24*. H then reaches the pins after the usual pipeline from grant to
output. All of these are far inside the 512 cycles from flag to mark.

Timing
""""""

None of the new logic lies on the path that misses today, from ``uc_req_i`` through round 1 into
``late_old_q``. M1 and M2 read no new field of the requests, and their handover compare reads fewer
bits of registers than before.

=====================================  ===================================================  ========
New logic                              Path                                                 Stage
=====================================  ===================================================  ========
zero rule per output and VL            ``short_i`` (a voq register) through a 16-way        C
                                       select by holder and a VL compare into ``credit_q``
                                       (+1208.9 ps in the first build)
room figure, pool part of each debit   ``out``, ``res`` and the two last debits into        tx
                                       ``avail_q``, an 8-way select of ``spare[h]`` beside
                                       the exact pipeline
report update and carry-over           ``short_i`` and the candidates' and reservation's    R
                                       masks into ``hold_q``, beside the existing pick
bar decode and one AND per head        ``hold_o`` (registers) into the readiness after the  E
                                       credit select, in parallel with the compare
report pick                            head judgement into ``short_q``, beside the          E
                                       request pick and shorter than it
=====================================  ===================================================  ========

The C path gains a select and a compare and loses nothing, which we expect to fit in its margin.
The debit subtract in E becomes one bit narrower. None of this has been synthesized.

Assertions
""""""""""

======================================  ==============  ===========================================
Assertion                               Module          Checks
======================================  ==============  ===========================================
``a_credit_hold_channel``               gd_alloc_match  From the third cycle of an unchanged credit
                                                        hold on (*o*, *h*), every commit on
                                                        (*o*, *h*) is the holder's and comes from
                                                        a starving request.
``a_credit_kind_valid``                 gd_alloc_ucres  ``credit`` is set only on a valid claim,
                                                        and it is never set anew or carried over on
                                                        an output in the mask of the reservation or
                                                        of a multicast candidate.
``a_credit_from_report``                gd_alloc_ucres  ``credit`` or its VL changes only from
                                                        the holder's report or a carry-over.
``a_no_wait_on_credit``                 gd_alloc_ucres  An output without a holder never picks an
                                                        input whose claim is a credit hold.
``a_held_figure``                       gd_alloc        Every figure C registers for a VL *u* of
                                                        an output whose claim R writes as a credit
                                                        hold with ``room`` on another VL *h* (the
                                                        claim E will judge it under) is zero or
                                                        was formed by tx under a credit hold with
                                                        ``room`` on *h*.
``a_reserved_copy_not_held``            gd_alloc        The reservation and a credit hold never
                                                        stand on one output. This is stronger than
                                                        a copy on a channel barred for three
                                                        cycles, and it holds because the credit
                                                        kind is blocked on every candidate's mask.
``a_credit_carried_over``               gd_alloc_ucres  A new holder has ``credit`` only when the
                                                        claim before it was a credit hold on the
                                                        same VL.
``a_held_debit_in_room``                gd_tx_credit    A debit on a VL *u* of an output whose
                                                        credit hold on another VL *h* has stood for
                                                        the four cycles before does not lower
                                                        ``avail[h]`` as worked out from tx's
                                                        ``out``, ``res`` and pool of that cycle.
``a_one_hold_per_input``                gd_alloc_ucres  unchanged
``a_reach_covers_reserve``              gd_tx_credit    While the pool covers every reserve, each
                                                        VL's reach figure is at least its own
                                                        reserve under the cap, so a receiver that
                                                        keeps the reserve rule gives every head
                                                        its reach.
``a_short_has_reach``                   gd_voq_req      A report that asks for a new credit hold
                                                        names a head within its reach figure.
======================================  ==============  ===========================================

The four cycles of ``a_held_debit_in_room`` run from the request stage's judgement to the debit's
arrival in tx (E, M1 or M2, the debit register), counted on the credit hold as tx sees it, two
cycles after the claim. The check works ``avail[h]`` out directly from the
state of the cycle, as ``a_pool_rule`` does, not from the figure tx sent. The allocator's unit
testbench checks the rule itself with its own credit model, which plays tx and knows ``head[u]``,
``free`` and the cap: no commit on another VL of a credit-held output may lower the held VL's
``avail`` once the hold has stood for four cycles. Its model takes the claim ``HELD_LAG`` cycles
late, as tx does, and it also checks every debit against the figure that it sends for the debit's
cycle, which is tx's ``a_debit_fits``.

Runs
""""

The tests below run in ``make test``. The figures of the unit cases are cycles from the flag to
the commit, and those of the top-level cases are cycles at the pins.

======================================  ====================================================
Test                                    Result
======================================  ====================================================
``alloc_credit_hold_full``,             pass. The 10-unit head among one-cell streams commits
``_small``                              20 to 21 cycles after its flag (22 to 24 small),
                                        beside a multicast (7 cycles after it showed, bound
                                        23), a flagged head on another VL (5, bound 7) and a
                                        second short head (20). The CH1 case commits exactly
                                        one of the two VL 1 heads first, and the flagged head
                                        41 cycles after its flag (39 small). Beside a credit
                                        hold elsewhere the other inputs' flagged heads commit
                                        within 39 cycles (bound 83, 3 and 23 small). The
                                        multicast beside two credit holds commits 22 cycles
                                        after it showed, between the two heads (26 small). A
                                        credit hold that moves to a second VL lets no stream
                                        packet in between the two heads.
``top_credit_hold_full``, ``_small``    pass, the short head at the pins 683 cycles after its
                                        arrival (741 small), flagged from 513, marked from
                                        1,025
``top_credit_hold_vl_full``,            pass, 679 cycles (739 small)
``_small``
``top_starve_cells_full``, ``_small``   pass, the last of eight heads 33 cycles after the
                                        return (bound 42.4), 24 of two small (bound 31.4)
``top_starve_cells_shared_full``,       pass, 27 cycles after the return with four stream
``_small``                              packets between the two heads (bound 31.4)
``voq_req_credit_full``, ``_small``     pass, 474 barred heads and 107 reports checked
                                        (152 and 53 small)
``top_reconf_hoq_full``                 pass, seed 1 only
``top_uniform90_full``                  1.0004 of offered accepted, as before
``top_perm58_full``                     0.9934 packet per port per cycle, as before (missed
                                        target, listed known)
``alloc_starve_full``, ``_small``       fail in the case of a head that can never fit (known
                                        issues)
======================================  ====================================================

In the first form of the report, without the bar alone, ``top_starve_cells_full`` failed with
its eight heads six cycles apart (the last 60 cycles after the return). On that first form, three
planted faults, each run in a copy outside the repository, were caught by
``alloc_credit_hold_small``: without the report in C's zero rule ``a_held_figure`` fired, without
the candidates' masks in the credit kind the multicast came after both heads, and with tx's room
left out of the testbench's credit model its debit check and the CH1 case failed. Two faults in
``gd_voq_req`` (no bar on unicast heads, no short report) each failed ``voq_req_credit_small``.
They were not planted again in the final form. The other tests of the allocator, voq and tx that
passed before still pass at both sizes, and ``top_perm58_net`` (0.9919, listed known),
``top_uniform90_net`` (0.9989 accepted) and ``top_latency_net`` (16 cycles at most) give their
figures of before.

Reviews and departures
""""""""""""""""""""""

V3 is answered by the room figure. VL 2 is over its reserve, so ``head[2]`` is zero, and while H
waits on the pool ``spare[1]`` is zero too, so the one-unit VL 2 heads get no credit on output 5 and
wait. Each return on VL 2 goes to ``free``, and H fits within about 20 cycles of the last debit.

V4 cannot arise. Input 3's output hold and input 7's credit hold would be the same claim register
of output 5, so input 7 gets its claim only after input 3's claim has ended. A head is barred only
by another input's credit hold, and the holder's own flagged heads are never barred, so R never
keeps a claim for a head that its own input has left out. The flagged head of another input on the
barred channel shows to R as a candidate, which is what makes it the next holder.

DR17 is answered for the credit hold in the same way. The credit hold and the output hold are one
claim. The credit kind never starts or carries over on an output in the mask of the multicast
reservation or of a candidate for it, and R picks no candidate whose mask holds an output with a
standing credit hold, so the reservation and a credit hold never stand on one output. Neither waits
on the other: the candidate waits for H, and H waits only on its channel's returns.

The review of this design (design review, Credit hold design) found CH1 to CH7, answered here as
follows:

====  ==========================================================================================
Case  Answer
====  ==========================================================================================
CH1   No difference of two figures is taken. Each other VL gets tx's room, which a debit of
      another VL lowers only through ``spare[h]`` and the allocator's subtract of every debit in
      flight, never back up (Room of the other VLs).
CH2   Other VLs are judged against ``room[u]``, which is *u*'s exact headroom while H waits on the
      pool. The claim of no dependency needs every reserve to cover the largest packet of its VL
      (Bound with credit holds).
CH3   Not answered in the RTL. The candidate rule of the registered flags takes such a head out
      of the candidates, and the change that kept it in was not built (Registered flags and the
      credit hold, design review CR5 and CR6). ``alloc_credit_hold_mc_*`` is a known failure.
CH4   An output does not wait for a picked input that holds a credit hold elsewhere, and W is
      restated with *Q* (R, Bound with credit holds).
CH5   R blocks the credit kind on the mask of every multicast candidate of the cycle, not only the
      reservation it read (R).
CH6   C's zero rule reads the holder's report, so the freed VL is judged against zero until its
      room reaches E (Figures in C, Cycle by cycle).
CH7   The worked example says 10 returns in about 20 cycles.
====  ==========================================================================================

The departures of the credit hold from the plan are listed with the others (Departures from the
plan).

How the reviews are answered
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====  ==========================================================================================
Case  Answer
====  ==========================================================================================
U1    A hold belongs to an input and serves all its flagged heads for the output, round robin
      over its VLs, one per cycle, before the next input's turn.
U2    The credit hold keeps the channel's returns for a flagged head that is short of credit
      (Credit hold).
U3    A hold closes its output only in a round whose requests hold a starving request of the
      holder for it, so output 5 goes through the ordinary rounds during input 3's discards.
      The bound counts that time as *S*.
U4    The bound is given at the link rate and compared with the lifetime of the test.
V1    As for U3. The closing follows the requests of the round itself, not a suspension that R
      derived from older requests, so an allocation without the holder's request never idles
      the output and one with it is always closed.
V2    An input holds one output at most (W1), so two held outputs of one input cannot block
      each other.
V3    The heads of other VLs get only their room, which cannot lower H's credit (Credit hold).
V4    The output hold and the credit hold are one claim register per output, and only another
      input's credit hold bars a head (Credit hold).
W1    One hold per input, with holders picked in one separable round. A picked input that holds
      another output keeps its place, and the wait is *J* in the bound.
W2    Only a request with ``starving`` set closes a held output.
W3    ``starve_i`` reflects every dequeue on ``deq_o`` up to the cycle before, as ``head_i``.
W4    The flag needs a timer of at least two ticks, and the hold is meant for ``HOQ_LIMIT`` of 4
      and above.
====  ==========================================================================================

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

**A late old tail under a new grant.** This example uses the early offer of Current RTL. Input 9
serves a three-flit packet P on output 5. Input 0 is idle and has one-cell packets A, B and C
queued for outputs 2, 5 and 7.

=====  ===========================================================================================
Cycle  Events
=====  ===========================================================================================
t      A commits.
t+1    A is taken. P has one flit left to issue after this cycle, so output 5 is offered to input 0,
       and B commits into the pending slot that A leaves.
t+2    A issues and ``done_i[0]`` is high, but P's last flit slips and ``done_i[9]`` is low, so B
       is held back and ``grant_o[0].valid`` is low. Input 0 is offered because A ends, and round 1
       accepts C. The first late check kills C, because B is not taken.
t+3    P's last flit issues, ``done_i[9]`` is high and B is taken. C is requested again and
       commits.
=====  ===========================================================================================

Had C committed at *t+2*, it would have replaced B, which ``deq_o`` had already popped and
``debit_o`` had charged to output 5, and B would never have been read. A discard on input 0 at
*t+2* is killed the same way, and so is any commit while input 0's read engine is idle and B waits.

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

These are the changes of the pipelined allocator against the one-stage RTL. Since E moved into voq,
``third_i`` and ``starve_i`` go to the request stage of each input instead of alloc, together with
``head_i``, ``next_i``, ``hoq_discard_i`` and the copy VLs of the multicast heads, and ``grant_o``
carries only valid, discard and mask (see Request stages at the inputs).

================  ==========================================================================
Port              Change
================  ==========================================================================
``third_i``       new input from voq: the third entry of every unicast queue (valid, length,
                  output VL, bank, discard)
``deq_o``         from a register, one cycle after the commit, with a new ``discard`` bit
``grant_o``       fields from the pending grant register, ``valid`` as given under Holds
``debit_o``       unchanged (from a register, the commits of the cycle before)
``busy_o``        from the hold state registers: outputs held by a pending or in-service packet
``done_i``        read only by the hold state registers and the late checks
``starve_i``      new input from drop: one starving flag per unicast queue of every input
================  ==========================================================================

Current RTL
-----------

The RTL builds every stage of the pipeline above. C registers ``credit_q``, room, link state and
token hold, V registers the VL choice, and R the reservation from ``mc_ready_q`` and the ``deq_o``
register. E judges the heads with the entry shift for the queue committed in the cycle before and
registers the requests, which are kept one more cycle for M2. M1 and M2 run one round each
(``gd_alloc_round``), with the bypass, the late checks and the M2 filter in ``gd_alloc_match``.
The pending grant, the packet in service, ``serv_end`` and ``refused_q`` are in
``gd_alloc_hold``. ``grant_o`` is the pending grant register with ``valid`` as given under Holds,
and ``deq_o``, ``debit_o``, ``late_old_o`` and ``busy_o`` come from registers.

Two details of E and of the commit are there for timing only. E never looks up an SL. A unicast
entry selects its credit and gate by the output VL in its descriptor, and a multicast copy by the
output VL that voq read into its head flops (see Request stages at the inputs), each with an 8-way
AND-OR over the output's eight VLs. At the commit,
the descriptor and charge of every request (per input and output for unicast, per input for
multicast and discard) are selected from the registered request fields while the rounds run, so
an accept only picks one of them with its one-hot output mask.

The RTL differs from the description in these points:

* An output held only by another input's packet in service is offered to a new source once that
  packet has at most one flit left (``near_end``), one cycle before ``serv_end``. The new source's
  pending grant is then held back, not killed, until ``done_i`` of the old source: ``grant_o.valid``
  also needs every other input's packet in service on the grant's outputs to end in that cycle.
  This replaces the second late check, and an output changes source without an idle cycle when
  the old packet ends on time. The price is the other inputs' ``done_i`` on ``grant_o.valid``, and
  an input whose pending grant waits on a stalled packet elsewhere commits nothing until that
  packet ends. With the idle cycle, ``top_uniform90_full`` accepted only 0.9670 of the offered
  load (see below).
* Since a pending grant can now wait on another input, the first late check is the take itself.
  It kills every commit, data or discard, on an input whose pending grant is not presented valid
  on ``grant_o`` in that cycle. A check on the input's own read engine and ``done_i`` alone would
  let a commit overwrite a grant held back by another input's late tail (see the worked example
  below). We find the inputs that each pending grant waits on from registers, by comparing the
  grant's outputs with every other input's in-service outputs, so the other inputs' ``done_i``
  reach ``grant_o.valid`` and the first late check through one AND and a ``NUM_PORTS``-wide OR.
  That is the depth of the holder select of the second late check that this replaces.
  ``gd_alloc_hold`` built alone at full size with the unit target of ``make synth``
  (``build/synth/gd_alloc_hold/netlist.v``) takes 433 ps from ``done_i`` to ``in_late_o``
  (slack +678.6 ps against the port budgets) and has 1,125 square micrometres of cells. With the
  OR over the outputs taken after ``done_i``, as first built, it took 944 ps (+166.8 ps) with
  921 square micrometres.
* We did not take the cheaper form that leaves such an input unoffered and keeps only its own
  ``done_i`` in the late check. Registered state cannot tell an old tail that ends on time from
  one that slips, so the input would sit out the cycle after every commit made through the early
  offer. With one-cell packets the input then goes a cycle without a grant at each such handover,
  which is the kind of idle cycle that the early offer removes.
* ``serv_end`` is decoded from a flit count register and the in-service flag, not kept as a flag
  of its own. The count steps only in cycles in which every output of the packet has room
  (``room_i``), because the read engine issues a flit only then. It still steps when the read
  engine waits for its bank or for a cell not yet written, and the take on ``done_i`` and the
  first late check cover those slips as before.
* An input is offered only when a commit made now can be taken in the next cycle. With its
  pending slot empty, that is when its packet in service has at most one flit left (``near_end``)
  or it has none. With a grant pending, the grant must be taken in this cycle and be a single
  flit (or a discard). The one-flit flag of the pending grant is a register written beside it,
  and the flags of the requests are formed from their descriptors beside the rounds, so the offer
  still reads registers only.
* ``refused_q`` is set only by a request on the output's chosen VL (or a multicast), so that an
  input whose VL does not have its turn does not take the output from the holder.
* A data commit is killed when drop marks its queue's live head in that cycle, also when the commit
  is for the entry behind a head that leaves in that cycle.

The last two points came from a count of where the output cycles go under the backlog that the
held reconfiguration of ``top_watchdog_full`` leaves, taken with a probe bound to ``gd_alloc_hold``
(outside the repository) on the RTL before them, seed 1, cycles 20,000 to 23,000. Of the 48,000
output-cycles, 29,065 had a packet in service, 8,349 were free, 4,707 held a pending grant that
was taken in that cycle, and 5,879 held a pending grant that waited. In 5,222 of those the grant
waited for its own input's packet in service to end. Commits made while the input's packet had
two or more flits left by the count waited 2.35 cycles on average to be taken, and commits made
with none left by the count 1.93 cycles, against 0.97 for commits on an idle input. The probe did
not separate, among the latter, the packets held by tx backpressure from the commits made beside a
multi-flit grant taken in the same cycle. So the extra held cycle per commit is mostly an output held idle by a
grant committed ahead of its own input's packet, as the input offer and the cycle count allowed.
With both points, the same probe and window counted 7,625 commits against 6,913, 32,393
output-cycles in service, 1,351 held by a waiting grant (877 of them for the grant's own input)
and 9,539 free. Whether ``top_watchdog_full`` now passes was not known when this was written.
``alloc_full`` ended with every check passed and ``top_latency_full`` passed at 16 cycles.

The allocator unit test follows the new timing: it pops its queue model on ``deq_o``, charges
the credit model from the same cycle, expects the grant in order once the read engine model is
free, and checks every commit against the room, link, gate and credit of the cycles the stages
read them. It runs in ``make test`` as ``alloc_full`` and ``alloc_small`` with every case but the
VL weights, and as ``alloc_vl_full`` and ``alloc_vl_small`` with the VL weight cases alone. The
table gives the cases of the review rows, with the same results at both sizes.

==============================================  ================================  ==============
Case                                            Result                            Bound
==============================================  ================================  ==============
random traffic with reset, discards, marks and  passes, no failed check or        none
link drops                                      assertion
pair taken by the next first round (DR1)        0 to 0, then 0 to 1, as the       the matching
                                                model, all four in 4 cycles       model, 4 cycles
pair left free by round 1 (DR1)                 0 to 0, then 0 to 1 and 1 to 2,   the matching
                                                as the model, all four in 4       model, 4 cycles
                                                cycles
two sources for output 5 (DR12)                 240 grants to each output in 400  at least 100
the same on one cell of credit for output 5     every commit within the credit    credit model
                                                model, 41 to 44 per input
long head behind a stream (DR13), either        3 cycles                          8 cycles
input, ample credit
the same with credit for the head and four      3 cycles, all of them with        8 cycles with
cells                                           credit                            credit
stream and a waiting input (A1)                 5 cycles                          5 cycles
idle output beside a late tail (A2)             3 cycles                          4 cycles
two VLs from one input to one output (A4)       1000 grants in 1000 cycles, 500   998, 450
                                                per VL
permutation, both shifts                        one grant per input per cycle     one
multicast for outputs 2 and 3 among two         24 cycles at most                 35 cycles
unicast streams on each
VL weights 4 and 1 cells, two inputs            turns of 3 and 2 packets against  turns within
                                                4 and 1, 428 grants in 600        one packet of
                                                                                  the rule, no
                                                                                  idle cycle in
                                                                                  a turn, one
                                                                                  per handover
VL weights 1 and 2 cells, two inputs            turns of 2 and 3 packets against  as above
                                                1 and 2, 429 grants
VL 1 high, limit 0, two inputs                  turns of 2 and 2 packets against  as above
                                                1 and 1, 400 grants
VL 1 high, limit 2 cells, two inputs            turns of 2 and 3 packets against  as above
                                                1 and 3, 428 grants
one VL 1 packet of a third input beside two     4 stream grants and 8 cycles at   4 grants
inputs streaming on VL 0, weights of one cell   most, and never granted in 400
                                                cycles before the handover to
                                                the inputs kept out
backlogs of two inputs on VL 0 and one on VL    at most 3 grants of others        6 for VL 0, 2
1, weights of one cell (SS1)                    between two of one input, 0       for VL 1
                                                grants in 600 cycles for one
                                                VL 0 input before the fix (small
                                                size only)
recorded head discarded before the handover,    idle at most 2 cycles, first      2 idle, 4 after
with and without a link fall (SS2)              commit 2 cycles after the link    the link
                                                comes back
recorded MTU head short of pool credit while    idle at most 7 cycles (9 before   9 cycles
its input reads elsewhere, 8-flit VL 0 stream   the fix, small size)
(SS3, SS6)
output hold or multicast reservation beside a   hold 4 cycles after the flag,     9 and 24
recorded input (SS4, SS5)                       multicast 20 to 21 after          cycles, 3 idle
                                                showing, idle at most 2 (3 and
                                                19 to 20 before the registered
                                                flags and candidate)
==============================================  ================================  ==============

The bound of the stream case was 4 and is now 5, because Worked examples gives the waiter's grant
at *h+4*, one cycle later than the one-stage RTL, and the test measures the dequeue, which leaves
with the grant.

The two pair cases start from reset, when every round-robin pointer is at zero, and compare the
commits of the first two cycles with a model of the rounds under Rounds. With inputs 0 and 1 both
requesting outputs 0 and 1, round 1 gives output 0 to input 0 and leaves input 1 and output 1
free. Beside round 2, the first round of the next allocation gives output 1 to input 0, whose
request still stands, so the filter drops round 2's grant of output 1 to input 1, as in the first
worked example. When input 0 also requests output 2 and input 1 requests only output 2, the next
first round takes output 1 for input 0 and leaves output 2 alone, so round 2 commits input 1 to
output 2 in the same cycle.

The VL weight cases feed VL 0 and VL 1 of output 0 from two inputs, so that each turn is one
input's run and every change of VL is an output handover. The interface specification gives the
rule (a VL keeps its turn until it has sent its weight), Known weaknesses allows a turn to
drift by one packet and a handover between two streaming inputs to cost one idle cycle, and an
input keeps its own pace of one packet per cycle. The test checks exactly these, and all four
cases pass (``alloc_vl_full``, ``alloc_vl_small``). Two effects of the test's traffic keep the
turns off the rule by one packet. At a handover the new VL's input is kept out for one cycle by
the old input's pending grant, so the old input commits once more off the chosen VL, and the turn
that ends there runs one packet long. The testbench also keeps at most three packets queued per
input, counting those committed and not yet dequeued, so E sees no fourth entry and a run of one
queue breaks after three commits in a row. V had counted the choice that feeds the fourth commit,
so a turn of 4 cells ends after 3 packets and the idle cycle falls at the handover.

Before the turn state was kept on the commits alone, both the 4 and 1 case and the case with
VL 1 high and a limit of 2 cells failed. The state took its new-turn flag from V's previous
choice, which belongs to a later allocation than the commit being charged, and it counted one
cell ahead where three cycles of commits were unseen, so VL 0 sent turns of 6 packets against 4
and VL 1 turns of 5 against 3.

The top-level tests below are those of ``make test``, run by name on the RTL as it is, with the
debit VL queue in tx that is described after the table.

==================================  ==================================  ====================
Test                                Result                              Target
==================================  ==================================  ====================
``top_latency_*``                   16 cycles at every size, passes     at most 20 cycles
``top_smoke_*``                     pass at every size                  pass
``top_uniform90_full``              0.9982 of offered accepted, no      at least 0.99, no
                                    drops (0.9998 before)               drops
``top_uniform90_net``               1.0015 of offered accepted          as above
``top_uniform90_small``             0.7765 (0.82 before)                as above
``top_perm58_full``, ``_net``,      0.9941, 0.9903 and 0.9728 packet    1 packet per port
``_small``                          per port per cycle (0.9987, 0.997   per cycle
                                    and 0.998 before)
``top_uc_random_*``,                pass at every size, except          pass
``top_reconf_*``, ``top_link_*``,   ``top_token_delay_long_net`` and
``top_token_*``,                    ``top_reconf_hoq_full`` (both
``top_mc_gated_*``                  listed known)
``top_reconf_hoq_full``             301 heads dropped as HOQ (about     no HOQ drop
                                    150 before), listed known
==================================  ==================================  ====================

The VL choice was then changed to keep its turn state on the commits alone (see VL choice), and
the tests that it affects were run again by name.

==================================  ==================================  ====================
Test                                Result                              Target
==================================  ==================================  ====================
``top_vl_arb_net``                  every share within 0.002 of the     within 0.03
                                    rule, passes (phase 2 failed
                                    before, VL 3 at 0.386 against
                                    0.222)
``top_vl_arb_full``                 every share within 0.005 of the     within 0.03
                                    rule, passes (VL 1 starved in
                                    phase 2 before)
``top_watchdog_net``                passes                              pass
``top_watchdog_full``               fails, the last reconfiguration     within 3000 cycles
                                    takes 3694 cycles (3737 before)
``top_uniform90_net``               1.0024 of offered accepted          at least 0.99, no
                                                                        drops
``top_perm58_net``                  0.9919 packet per port per cycle,   1 packet per port
                                    listed known                        per cycle
``top_latency_net``                 16 cycles                           at most 20 cycles
``alloc_full``, ``alloc_small``     pass                                pass
``alloc_vl_full``,                  pass (see the unit table)           pass
``alloc_vl_small``
==================================  ==================================  ====================

The watchdog run is not held up by the VL choice. Its time follows the old packets queued ahead of
the tokens (see the known issues).

tx used to take the output VL of the flits it saw issued from the last debit, which was right
while an output was held from the grant until ``done_i``. Now an input commits its next packet to
the same output while the current one is in service, so the next debit can arrive before the
current packet's flits are issued. tx therefore keeps the VLs of the debits in grant order, and
the first issued flit of each packet takes the oldest. The read engine marks that flit on its
issue, so the queue keeps step with a packet cut short at arrival, which issues fewer flits than
its charge. By the hold rules above an output has at most two debited packets whose first flit
has not been issued (the pending grant and the packet just taken by the read engine), and tx
asserts that bound. A token of VL *v* also waits for the debited packets of *v* in that queue, as
the interface specification (Output channels) asks of every flit granted to the port.

With the idle cycle at every output handover of the design above, ``top_uniform90_full``
accepted only 0.9670 of the offered load. A 256-byte payload takes three 128-byte flits, so a
handover added a third to the packet's time on the output, while the network build's five
64-byte flits hid most of it. The early offer described at the top of this section removed the
idle cycle and brought the rate to 0.9982.

The permutation rate fell at every size, and a probe bound to E and M1 (outside the repository)
counted where the cycles go. At the small size the NICs entered only 11,783 of 12,000 packets in
the window, and in nearly every input cycle without an accept E saw an empty queue, so the loss
is on the ingress credit loop, which one more cycle of buffer residency lengthens. At the network
size all 15,000 packets entered, and the 145 lost in the window match about 280 cycles in which M1
found a queue committed in the cycle before with no next entry judged, because E had seen only
two entries in that queue. A queue that runs that shallow loses one cycle each time it is
refilled. Only the late check on ``done_i`` killed accepts at the small size (about 2% of them),
and none at the network size.

The second attempt at the permutation rate was a shallow-queue rule in E's pick, built and
measured on a branch and not taken into the RTL (see below for why). The rule keeps a stream of one-cell packets going when
an input spreads it over several VLs of one output, as under permutation traffic. If M1 takes the
queue of the request that it holds now, E's next request for that queue needs the entry behind
the one taken, and M1 finds none when voq showed E too few entries. E checks that from voq's
flops. The entry needed is the third where M1 also held a request for that queue in the cycle
before (M1 may then take it twice in a row), and the second otherwise. A queue that does not show
it is *shallow* for that cycle, and E then

* starts the round robin just past the shallow queue, so it is picked only when no other queue of
  the input has a ready head for the output, and
* leaves the chosen VL for every ready head when the shallow queue has the only ready head on it.

Behind a one-cell commit of the shallow queue, M1 grants the other queue when its head fits after
one more cell (see Credit loop), where without the rule the output idled for a cycle. Behind a
longer packet the request is void as before, while the output carries that packet. Every input of the rule is a
flop (the valid bits of the second and third entries in voq, the registered request and the one
before it, 4 bits per output kept in ``prev_head_q`` and ``prev_vl_q``), so it adds nothing to
the path from ``deq_i`` into the requests but one input to the gate that drops the shallow queue
from the chosen VL's heads.

For example, input 2 sends one-cell packets to output 5 on VLs 0 and 3, and output 5 has chosen
VL 0. The requests in M1 in cycles 39 and 40 are both for the VL 0 queue, which shows two entries
in voq's flops in cycle 40. If M1 takes the queue in both cycles, nothing is left for 41. E in
cycle 40 therefore asks for the VL 3 queue, and M1 grants it in 41 behind the commit of 40.

A probe bound to E and M1 (outside the repository) took every output cycle of the
window without a commit in either round and recorded what stopped the grant: no request, a
request for a queue committed in the cycle before with no next entry judged, credit (a head short
in E or the bypass behind another queue's commit), a late check, or anything else. The table gives
the packets the outputs carried in the window (``top_perm58_*``) and the probe's idle cycles.
Only the two kinds in the table were ever seen, and every idle cycle of the second kind had
another queue of the same input with a ready head that fit in E.

=======  ===========================  ==========================  ======================
Build    Without the rule             Round robin part alone      With the rule
=======  ===========================  ==========================  ======================
full     47,682 of 48,000 (0.9934),   not run                     48,000 (1.0000), none
         319 idle, all with no next                               idle
         entry
network  14,879 of 15,000 (0.9919),   14,966 (0.9977), 33 idle,   15,000 (1.0000), none
         120 idle, all with no next   all with no next entry      idle
         entry
small    11,651 of 12,000 (0.9709),   11,945 (0.9954), 55 idle,   12,000 (1.0000), none
         349 idle, 83 with no next    all with no next entry      idle
         entry and 266 late checks
         on ``done_i``
=======  ===========================  ==========================  ======================

With the round robin part alone, the shallow queue held the only ready head on the output's chosen
VL in every remaining idle cycle, which is why the rule also leaves the chosen VL there. At the
small build 11,741 packets entered the window without the rule and all 12,000 with it, and no late
check killed an accept. The probe did not look at the ingress side, so how the idle output cycles
held back the small build's ingress credit loop is not settled.

Every term of the rule is a flop, and the path from ``deq_i`` into the requests keeps its gates
but for one input to the gate that drops the shallow queue from the chosen VL's heads. voq built
alone with the recipe of the unit target of ``make synth`` (``build/synth/gd_voq/netlist.v``, two
threads) misses by 448.3 ps without the rule and by 307.2 ps with it, both into ``short_q`` of the
request stage (from ``debit_i`` and from ``deq_i``). Its worst path from ``deq_i`` into
``uc_req_q`` has -288.5 ps and -192.0 ps, and -198.1 ps with the round robin part alone. The
spread is that of the synthesis runs, so these figures show no path made longer but claim no gain.
The rule adds 64 flops per input at full size.

The tests below were run by name on the RTL with the rule (``make test`` list, two jobs).

====================================  ====================================  ====================
Test                                  Result                                Target
====================================  ====================================  ====================
``top_perm58_full``, ``_net``,        1.0000 packet per port per cycle at   1 packet per port
``_small``                            every size, pass                      per cycle
``top_uniform90_full``                0.9995 of offered accepted, no drops  at least 0.99, no
                                                                            drops
``top_uniform90_net``                 1.0015 of offered accepted            as above
``top_latency_net``                   16 cycles                             at most 20 cycles
``top_vl_arb_full``, ``_net``,        every share within 0.006 of the rule  within 0.03
``_small``                            at full size and 0.002 at the others
``top_smoke_small``,                  pass                                  pass
``top_uc_random_small``,
``top_reconf_small``
every ``alloc_*``, ``voq_*`` and      pass, but ``alloc_credit_hold_mc_*``  pass
``voq_req_*`` test                    (listed known, the same check fails
                                      as without the rule)
====================================  ====================================  ====================

The rule has these weaknesses of its own:

* E calls a queue shallow from its own requests, not from the commits. Where M1 did not take the
  queue in the cycle before, a queue that needed only its second entry can be passed over for one
  cycle, and a queue that M2 took there is not seen as shallow, so the output can still idle for
  a cycle.
* Where M1 does not take the shallow queue after all, its VL loses the cycle that went to another
  VL of the input.
* It departs from the plan, which runs every round within the chosen VL, because a request stage
  asks for a head off its output's chosen VL when the only ready head on the chosen VL is in a
  shallow queue.

With the rule, ``top_stress_flap_full`` first failed on a figure of tx, which under a credit hold
took a debit of another VL off both that VL's headroom and the held VL's spare pool. tx now takes
only the pool part off the spare pool (Credit hold, Room of the other VLs), and with that the test
passes with the rule as well.

The rule stays out of the RTL because a review of it, by a reviewer given only the requirements
and these sections, found that it can starve a queue. Input 2 has one packet Q on VL 0 for output
5, which has chosen VL 0, and a backlog of 2-cell packets R on VL 3 for the same output. E asks
for Q in the cycle after R's commit, M1 voids it because the output still carries R, and E then
calls Q shallow and, Q being the only head on VL 0, asks for R off the chosen VL, which M1 grants
once the output is free. The pattern repeats while R has packets, so Q waits until its lifetime,
and the starvation hold does not help because it keeps choosing VL 0 while R is the held input's
only request when the output frees (design review, PR1, high). The same phase can lock another
input out of an output that a third input fills with 2-cell packets (PR2, medium). The fix the
review proposes is to call a queue shallow only when M1 can take it (the output not held for a
longer packet and the input's commit of the cycle before not a multi-cell packet of another
queue, both from registers), and never to pass over a flagged queue. It has not been built.

voq keeps the first three entries of every queue in flops and shows the third on ``third_i``,
refilled from the descriptor array in the cycle after a pop, as the second entry was before. The
voq unit test checks the head, second and third entry of every queue against its model in every
cycle. The third entry costs voq 6,713 flops per input. Built alone with the unit target of
``make synth`` (``build/synth/gd_voq/netlist.v``), voq grows from 12,913 to 16,874 square
micrometres of cells, and its worst slack falls from +369.2 ps to +273.6 ps, on a path from
``rt_i`` into the second-entry flops in both builds. ``deq_o`` carries the ``discard`` bit, set for
a commit from the discard slot, and drop counts a head discard only on a dequeue with that bit.

The pipelined ``gd_alloc`` has been synthesized once (see Timing). The figures below are of the
one-stage RTL that it replaces.

With two rounds, before the reservation read registered inputs, the one-stage ``gd_alloc`` missed by 1957.6 ps
from ``done_i`` and by 1653.9 ps between its registers, both on paths through the rounds and the
dequeue into the reservation state. The one-stage RTL, built alone with the unit target of
``make synth`` (``build/synth/gd_alloc/netlist.v``), missed by 1931.4 ps from ``done_i`` and by
1564.1 ps between registers, from the registered dequeue that the reservation reads (134,358
square micrometres), and by 1845.3 ps from ``done_i`` in a later run with three threads (136,874
square micrometres). Both paths end in a turn register of the VL choice. The figures under Timing
below are otherwise of the one-round build.

Timing
------

The current RTL, built with the unit target of ``make synth`` (``build/synth/gd_alloc/netlist.v``,
two threads) against the SDC that counts the port delays from a 230 ps clock tree, misses by
171.2 ps (total negative slack 24,452 ps) with 93,122 cells on 11,916 square micrometres. The
table gives the worst endpoint of each register group. Every path but the one into the VL choice
runs from a request of a request stage through the bypass, round 1, the late checks and the
commit select. The worst starts at the starving bit of input 13's request for output 15.

============================  ===========  ====================================
Registers (``make synth``)    Worst slack  From
============================  ===========  ====================================
``late_old_q``                -171.2 ps    ``uc_req_i`` (starving bit)
``debit_q``                   -148.5 ps    ``uc_req_i``
``last_one_q``                -127.8 ps    ``uc_req_i``
V, ``vl_q``                   -120.9 ps    ``vl_high_i``
hold state, ``pend_one_q``    -119.5 ps    ``uc_req_i``
hold state, ``refused_q``     -92.8 ps     ``pend_q`` of the hold state
M1, ``out_ptr_q``             -88.7 ps     ``uc_req_i``
hold state, ``pend_flits_q``  -87.0 ps     ``uc_req_i``
============================  ===========  ====================================

Synthesis estimates that the buffering and sizing of layout meet the clock with 34 ps to spare.
The layout of this netlist is given in Gaida-SW, section Layout.

We tried four rewrites of the commit that keep the ports the same cycle for cycle, each built
the same way. None came closer than the RTL above, so none of them is in the RTL.

===  ===============================================================  =========  ======  =====================
No.  Rewrite                                                          Slack      Cells   Worst endpoint, from
===  ===============================================================  =========  ======  =====================
1    charge, one-cell flag and old-token check of every request       -196.4 ps  99,828  ``debit_q``, ``pend_q``
     formed per input and output beside the rounds and selected per
     output, and the VL arbiter's configuration registered in alloc
2    as 1, with the charge selected per input and the configuration   -269.1 ps  98,816  ``debit_q``, ``pend_q``
     not registered
3    as 2, with the charge, VL and old-token flag of each output      -174.4 ps  94,579  ``refused_q``,
     taken from the accepts ahead of the late checks, so that only                       ``uc_req_i``
     the valid bits wait for them
4    as 3, with the holder's starving bit read one-hot by the         -289.1 ps  95,339  ``out_ptr_q``,
     registered holder instead of by index                                               ``uc_req_i``
===  ===============================================================  =========  ======  =====================

The endpoints that no rewrite touched moved by up to 200 ps between these runs (M1's
``out_ptr_q`` from -88.7 ps in the current RTL to -289.1 ps in rewrite 4), so one run of a small
rewrite says little about it. With the configuration registered (rewrite 1) the VL choice still
missed by 148.3 ps, now from ``debit_q`` through the turn update, so that register alone does not
close V. Every worst path runs through the front of M1 (the request, the bypass and the hold
offers) and round 1, and that part has not been shortened.

The pipelined ``gd_alloc`` was first built with the unit target of ``make synth``
(``build/synth/gd_alloc/netlist.v``), with the credit lookup by bank and SL and the descriptor
select beside the rounds but before the charge select of Current RTL. It misses by 383.9 ps (total
negative slack 104,400 ps) at 268,259.8 square micrometres of cells, about twice the one-stage
build. The RTL before the starvation hold, with the charge select, credit in cells and the input
offer of the hold state, was built again the same way and misses by 292.1 ps (total negative
slack 97,280 ps) at 253,056 square micrometres and 2,046,901 cells. Its worst paths end in
``late_old_q``, from ``deq_q`` and from ``pend_q`` of the hold state. The table below is of the
first build.

With the record of inputs kept out (Holds and the late checks), the unit target of ``make synth``
(``build/synth/gd_alloc/netlist.v``, two threads, the SDC with the 230 ps clock tree) misses by
181.3 ps (total negative slack 35,545 ps) with 95,237 cells on 12,172 square micrometres. The
worst path still runs from ``uc_req_i`` through round 1 into ``late_old_q``. The RTL without the
record missed by 171.2 ps with 93,122 cells on the same SDC. The record's own register ends no
path among the worst 30, but ``last_vl_q``, which takes the VL of each commit, ends paths from
``uc_req_i`` at -164.7 ps, and a path from ``left_q`` of the hold state through the input offers
and the restriction into ``pend_one_q`` misses by 147.0 ps. Built the same way without the input
offers in the restriction (not in the RTL), the allocator missed by 198.4 ps from ``vl_high_i``
into V and by 127.5 ps into ``late_old_q``, so these unit figures move by tens of picoseconds
between small changes of the RTL.
The allocator with both the record and the registered flags has not been synthesized, so neither
this figure nor the one of the registered flags below is of the current RTL.

The same netlist was then timed stage by stage, to the registers of each stage in turn.

=========================================  ===========  =========================================
Registers (``make synth``, gd_alloc)       Worst slack  Worst path
=========================================  ===========  =========================================
C, ``credit_q``                            +1208.9 ps   from ``avail_i``
V, ``vl_q``                                -20.5 ps     from ``cfg_i`` (VL weights)
R, ``res_vl_q``                            +15.6 ps     from ``cfg_i``
E, ``uc_req_q``                            -72.2 ps     from ``sl2vl_i``
E, ``mc_req_q``                            -303.7 ps    from ``head_i`` through the multicast
                                                        judgement on every output and the pick
E, ``disc_req_q``                          -304.0 ps    from ``hoq_discard_i`` through the
                                                        lowest marked queue
E, ``vl_req_q``                            -101.5 ps    from ``head_i``
E, ``mc_ready_q``                          +277.3 ps    from ``head_i``
M1 and M2, ``debit_q``                     -383.9 ps    ``left_q`` of the hold state through the
                                                        offers, a round, the commit select and
                                                        the charge add
M1 and M2, ``last_one_q``                  -305.3 ps    the same start
M1, round-robin pointers                   -151.3 ps    the same start
hold state, ``pend_q``                     -121.0 ps    the same start
M1 and M2, ``deq_q``                       +180.1 ps    the same start
=========================================  ===========  =========================================

V now applies the debit of the cycle before and up to two one-cell steps of the rule ahead of
its choice, where this build read registered sums. That puts a 9-bit add and two steps of an
increment and a compare on its path, which has not been synthesized since. The other hold state registers and ``grant_o`` were not timed apart. They are not among the
report's 200 worst endpoints, so they are better than -190.5 ps. Paths from ``done_i`` were not
separated from the worst path into each register.

Since that build, E compares credit in cells, because every charge is whole cells. Credit
beyond what the largest head could need (64 cells at full size) is folded into one flag per
output, bank and SL ahead of the lookups, so a head's lookup reads 11 bits instead of 13 and a
next entry's 12. Each lookup decodes the bank and SL once and reads its entry as an AND-OR, so
that a descriptor bit of ``head_i`` drives only the decoder and not every lookup bit. The discard
slot takes the lowest marked queue from a tree of pairwise picks instead of a carry chain over all
137 queues. The outputs of E are unchanged (the old and new eligibility logic were proved equal at
the small and network builds), and none of this has been synthesized yet.

The last 0.9 ns of the worst path lie behind the commit select, mostly in the charge add. The RTL
now works out the charges beside the rounds (Current RTL), which takes that add off the path, but
it has not been synthesized since. The figures below are of the one-stage RTL.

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

The one-stage ``gd_alloc`` has 132,259 square micrometres of cells, and each matching stage copy
about 5,000 to 5,600. Synthesis stretches a path that meets until it just fills the period, so
the one-round copy was built a second time with the clock at 2.0 ns (a copy of the constraints
with only the period changed). One round with its bypass and pointer update takes about 2.0 ns
between registers.

Two rounds fit between registers only without the commit logic, and not with it. The descriptor
select, the debits, the hold state, the pointers and the late checks sit behind the last accept,
and the pointer update alone already misses in the one-round copy. This is why the second round
runs in M2.

The one-stage build's paths give the pieces of the estimates below. These are estimates by
addition, not measurements of the new stages, which have not been synthesized.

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

E from ``head_i`` is the tightest. In the one-stage build the SL-to-VL lookup spends about 0.8 ns
in buffering the high fan-out descriptor bits. If E misses, the output VL should be looked up at
enqueue and carried in the descriptor, which is safe because the map entry of a queued packet's
bank is not written while the packet waits (table writes are refused while a reconfiguration
runs, and go only to the bank that no queued packet uses while idle). Only ``BANK_SWAP`` breaks
this, and it is meant for bring-up before traffic.

Read against the RTL as built, the estimates are weakest in these places:

* E from ``head_i`` has 1.95 ns after the port budget for the entry shift, the SL-to-VL lookup,
  the credit select by output VL, the compare, the chosen-VL compare, the 8-way pick and the field
  select. Each map bit of ``sl2vl_i`` drives about 400 lookups in the sixteen request stages. The
  RTL now reads every output VL ahead of E, at route for a unicast packet and into voq's head
  flops for a multicast one (see Current RTL), which removes the SL-to-VL lookup from this path.
* The M1 and M2 figures add 0.3 to 0.5 ns to the measured round, but the commit behind the round
  picks a descriptor, adds up the charge and ORs the debits of sixteen inputs, and the M2 filter
  waits on the OR of all M1 accepts. The RTL now selects descriptors and charges beside the rounds
  (see Current RTL), so the commit only picks one.
* The late checks were estimated before ``grant_o.valid`` and the take came to depend on the
  other inputs' ``done_i`` through their in-service outputs (see Current RTL). ``done_i`` now
  reaches the commit registers through that OR, the take, the kill and the commit select, and
  ``grant_o.valid`` through the OR and the take, with both port budgets on the second path.
* E from registers subtracts the debit from ``credit_q`` a second time ahead of the compare.

Paths between units
~~~~~~~~~~~~~~~~~~~

The switch-wide run of ``make synth`` (RTL of commit e30b666, nets of more than 64 pins taken as
ideal) found three paths that leave one unit through logic fed by its inputs, where the next
unit's input budget takes them to come from a register. We cut each at the sending unit with a
register, as in the table.

====================  =====================================  ==========  ========================
Signal                Register                               Slack (ps)  Receiver sees
====================  =====================================  ==========  ========================
``starve_o`` (voq)    ``starve_q`` in ``gd_voq_req``, 16     -887.1      voq's flags of *c-1*
                      bits per input
``mc_cand_o`` (voq)   ``mc_cand_q`` in ``gd_voq_req``, 70    -143.7      voq's candidate of *c-1*
                      bits per input
``occupancy_o``       ``occupancy_q`` in ``gd_alloc``, 32    -151.6      heads judged in *c-2*
(alloc)               bits
====================  =====================================  ==========  ========================

The slack is that of the path before the change. alloc also gains ``pass_q`` and ``skip_q`` (16
bits each) and ``fresh_q`` (1 bit). The candidate's ``ready`` bit is a select of voq's own
registers by registers, as the discard marks are, and adds 16 port bits (15,955 in ``make
alloc-ports``). Each cut path now ends in the sending unit's register, within that unit's own
input budget (``deq_i`` into ``starve_q`` and ``mc_cand_q``, ``wanted_i`` into
``occupancy_q``), and starts again from a register into the receiver. The new terms in alloc
read ``deq_q``, ``hold_q`` and ``res_q``, which are alloc's own registers, beside the ports.

``make synth`` on the RTL of commit 524991b, with two threads, times the linked switch at
-447.9 ps with the nets of more than 64 pins between units taken as ideal (-887.1 ps before). The
worst path now stays inside alloc, from the unicast holds (``hold_q`` of ``u_ucres``, 56 loads)
through the handover close and the commit into ``late_old_q``. None of the endpoints of the three
cut paths (``hold_q`` and ``ptr_q`` of ``u_ucres``, ``res_q`` and ``ptr_q`` of ``u_mcres``,
route's ``rt_o``) and none of the new registers (``starve_q``, ``mc_cand_q``, ``occupancy_q``)
is among the 200 worst endpoints of that run, which reach down to -333.0 ps. The run gives no
slack for them one by one. In the same run alloc alone misses by 197.7 ps (93,733 cells), from
``hold_stage_q`` into ``late_old_q``, and voq alone by 306.5 ps (153,475 cells), from ``deq_i``
into ``uc_req_q``.

The starving flags and the candidate are described under Starvation reservation (Registered flags)
and Multicast reservation (R). The load figure needs only a note here. route reads ``occupancy_o``
in the fourth cycle after a packet's sop flit. Before, the figure of cycle *c* counted the
request stages' flags registered at the end of *c-1* from the heads judged there. Now alloc
registers that count at the end of *c-1*, so route in *c* sees the heads judged in *c-2*. The
link state in the figure is ``up_q`` of *c-1*, which is ``link_up_i`` of *c-2* as before. route
also reads ``up_o`` (``up_q`` of *c*, so ``link_up_i`` of *c-1*) and puts a group output whose
link is down behind every live output, so a dead output never wins a tie against a live one that
scores 3. The interface specification (Adaptive groups) states both.

For example, a unicast head of input 3 for output 7 becomes ready in E at cycle 50, and input 3
was the only one. ``wanted_q`` shows it in 51, alloc registers a figure of 1 at the end of 51, and
route sees 1 in 52, where it saw 1 from 51 before. A packet whose adaptive choice falls in 51 now
sees 0 for output 7 where it saw 1, so it takes output 7 over a lower slot that scores 1, where
it took the lower slot before. If output 7's link falls in 60, route leaves 7 out from 61 and its
figure is 3 from 62.

The testbench bounds that follow the design's formulas were restated with it: *P* + 5 per holder
and the terms 2 *S* + 1 in ``starve_bound`` and ``hold_bound`` (which has no *S*),
(``NUM_VLS`` + 3) *P* + 5 for a hold of another output in
``hold_time``, one more cycle for R to read the candidate in ``mc_bound`` and in the case of the
multicast behind its own input's stream (26 cycles), and in ``alloc_between_holds_*`` a second
flag that shows by the cycle of the first flagged commit, or a window that opens four cycles after
a later flag.

Known weaknesses
----------------

These follow from the design by reasoning. The cases measured so far are under Current RTL.

* The idle cycle at an output handover may cost throughput under uniform traffic. A 256-byte
  payload makes a 3-flit packet, and 90% of 200 Gb/s is 0.226 packet per cycle per output. If
  every packet on an output comes from a new source, each takes 4 cycles, so the output is busy
  about 91% of the time, against 68% in the one-stage RTL. The uniform throughput test decides.
* E from ``head_i`` is estimated at the clock period (see Timing).
* After BANK_SWAP with packets still queued behind disabled ports, a firmware write to the new
  shadow bank's SL-to-VL map reaches a multicast packet that is not yet head of its queue, but
  not a multicast head or a queued unicast packet of the same channel and SL, so they can leave
  on different output VLs.
* The discard marks into the late checks and the candidate's ``ready`` bit cross from voq to
  alloc as a select of registers by registers. The starving flags, the multicast candidates and
  the load figure leave registers (see Timing, Paths between units).
* The VL choice counts the two commits made beside it as one cell each after a one-cell commit,
  and none after a longer packet. A turn can therefore run one packet past its weight when an
  input commits two longer packets back to back, and end one packet short when an expected
  one-cell commit does not come.
* A multicast holder that stops being eligible keeps its outputs closed for up to four cycles.
* A starving hold ends one cycle after the combinational flags would have ended it, and its output
  idles in that cycle when another input flags it (``pass_q``), so each handover costs two idle
  cycles in M1.
* An output without a holder waits one cycle for an input whose flag may be stale. Where that
  input committed on the output in two cycles in a row, it can take a hold whose flagged heads
  have all left, and the output then idles for up to two cycles in M1 before R lets it go.
* A multicast head waits for its reservation while any output of its mask is under another
  input's unicast hold, and new holds can keep arising there while flagged heads remain. Its
  wait is bounded by the flagged heads on its outputs, not by ``MC_WAIT_CYCLES``, and it can
  reach the lifetime where an output is overloaded with flagged heads.
* A request behind a one-cell commit of another queue of its input is judged with one cell taken
  off, so it can wait one cycle when the credit is within one unit of its charge.
* ``refused_q`` takes an output from a streaming input as soon as another input waits, at the
  cost of one idle cycle per handover. Two inputs that both stream to one output therefore share
  it with an idle cycle between their turns.
* After a one-cell commit, V counts its two choices in flight as commits on their VLs even where
  the output is held by the committing input's pending grant and no input that asks for the
  chosen VL can take it. ``waiting_q`` gives such an input the next handover, but only an input
  that was kept out counts, so the turn itself is still short by those cycles.
* A recorded input whose request disappears still steers the handover for one cycle, because the
  record reads the requests through its register, so the output can idle for that cycle.
* A credit hold does not make sure that H ever fits when every other VL of its output commits in
  nearly every cycle, because the allocator takes each debit in flight off every VL of the output,
  H's included. A head whose charge equals its reach figure then never sees its charge and keeps
  the channel barred until its lifetime (design review CR3). Leaving the other VLs' debits off the
  held VL's figure once the hold has stood four cycles would answer it, and is not built.
* A holder with short flagged heads on two VLs keeps the bar on the first VL alone and then moves the
  credit hold to the second, so a multicast candidate on that output waits through every credit
  wait of the one claim (design review CR7).
* An input that loses its place to an output hold or the multicast reservation waits again until
  it is kept out on the chosen VL, so in the cycles after the claim it competes in the ordinary
  round robin.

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
  idle for one cycle. The one-stage RTL changes source with no idle cycle.
* Grants reach the read engine one cycle later than in the one-stage RTL, from a pending grant
  register, so the unloaded latency is expected to rise by one cycle.
* The multicast holder drops its reservation up to four cycles after it stops being eligible
  everywhere, not in the same cycle, because the reservation reads registered readiness through
  voq's registered candidate.
* Every wire between voq and alloc starts and ends at a flop, as planned, but the starving flags
  and the multicast candidate do so one cycle later than the request stage forms them. A starving
  hold is taken and released one cycle later, the flagged wait bound grows by one cycle per
  holder and by the one-cycle waits for a stale flag, and a multicast holder is taken one cycle
  later.
* The load figure for the adaptive choice is registered in alloc, so route sees heads judged two
  cycles before its choice. route also reads alloc's registered link state and puts an output
  whose link is down behind every live one.
* The credit compare subtracts the actual charge of every commit, as planned. A request whose
  input gave the same output to another of its queues in the cycle before is granted only when
  that commit was one cell and its head fits after one more cell, and otherwise judged again in
  the next cycle. No compare uses an MTU margin.
* An output held by one input's stream of packets is taken from that input once another input's
  request is kept out (``refused_q``), which the plan does not need because it frees outputs in
  the cycle of ``done_i``.
* While the stream runs off the output's chosen VL, the handover goes only to the inputs that
  were kept out on the chosen VL and can take the output in that cycle (``waiting_q``), not
  through the round robin of the plan, so that an input on the chosen VL is not passed over by
  another stream at every handover. Output holds and the multicast reservation go first (see
  Holds and the late checks).
* A commit to an output whose link is down in that cycle is killed, because the credit seen by E
  is up to two cycles old.
* voq shows three entries of each unicast queue instead of two, because the dequeue leaves from a
  register and a queue that is granted in every cycle is then popped one cycle later.
* A multicast queue or the discard queue of an input is granted at most every third cycle.
* ``deq_o`` carries a discard bit, and drop counts a head discard only on a dequeue that has it.
* ``busy_o`` marks the outputs held by a pending or in-service packet, all from registers.
* ``ALLOC_ITERS`` is 2 only. The plan allows 2 to 3, but a third round would run beside two
  other allocations and need a filter against both.

The credit hold departs from the plan in these points:

* A credit hold is not a claim of its own. It is the output's one unicast claim acting for a holder
  whose flagged heads are all short, so it starts as an output hold and turns into a credit hold
  two cycles later, and R takes claims round robin among the flagged inputs when the output has
  none, not in the order in which the heads became short.
* Once H fits, the output is closed to everyone but the holder in every round that carries the
  holder's starving request, as for any flagged head of a holder.
* Other VLs of a credit-held output are judged against a room that tx works out, their headroom
  under their reserve plus the pool that the held VL cannot use under its ``VL_CAP``, instead of
  the plan's compare in the allocator. tx is told each output's held VL, and ``avail_i`` and
  ``credit_o`` carry cells to pay for the claim's fields. The room reaches E four cycles after the
  bar, because tx takes the claim two cycles late, and the other VLs get no credit in between.
* tx takes a debit of one VL off the figures of the others only by the units it draws from the
  pool. This is built, and it raises the figures that tx sends while debits are in its window.
* The holder's own unflagged heads on the held channel are barred too.
* Once the held head has gone, a holder with flagged heads on other VLs keeps the bar on the held
  channel without the room for about five cycles, so that its other heads are judged against
  plain figures (Report).
* The credit kind waits for every multicast candidate and reservation on its output, and a
  multicast candidate waits for a credit hold that stands on one of its outputs.
* An output does not wait for a picked input that holds a credit hold elsewhere, so that input
  loses its turn there.
* A carried-over credit hold can bar the channel for two cycles for a new holder that does not
  need it.
* A short head takes a claim only within its channel's reach figure, which tx sends every voq, so
  a head that its receiver can never take does not bar its channel.
* Only the credit kind ends when the link goes down. The claim itself ends, as for the output hold,
  when no flagged ready head is left. The per-output flag that R reads counts a head as ready only
  while its link is up, now that it no longer needs the head to fit.
