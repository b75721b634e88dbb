Allocator
=========

The allocator matches input ports to output ports once per cycle, one whole packet per grant. Each
allocation runs two rounds of separable matching. The first round commits its grants in the cycle
after the requests are registered, and the second runs one cycle later over the ports that the
first left free, beside the first round of the next allocation. Output holds, credit holds, a
switch-wide multicast reservation and a pending record sit on top of the rounds, and a starving
multicast head is served copy by copy, so that no head waits past its lifetime only because the
round robin never reached it.

A grant *commits* in the cycle in which it is written into the dequeue, debit and grant registers
and into the hold state. A commit is final, and a grant that a round finds but does not commit has
no effect outside the allocator. Below, cycle *t* is the cycle of the first round of allocation
*n*. Its requests were formed in *t-1*, and its second round runs in *t+1*.

Pipeline
--------

Every stage runs in every cycle. The table follows allocation *n*.

======  =======  =============================================  ============  ===========================
Stage   Cycle    Work                                           Runs in       Registers written
======  =======  =============================================  ============  ===========================
C       t-2      credit per output and VL less the debit        alloc         ``credit_q``, room, link
                 leaving now, room, link state, token hold                    state, token hold
V       t-2      output VL choice per output                    alloc         ``chosen_vl_q``
R       t-2      output and credit holds, multicast             alloc         ``hold_q``, ``res_q``,
                 reservation, pending record                                  ``pend_q``
E       t-1      head judgement, one request per input and      voq           request registers,
                 output, multicast and discard picks, VL                      ``vl_req_q``,
                 requests, starving flags, multicast candidate                ``starve_q``,
                                                                              ``mc_cand_q``
M1      t        discard slot, first round, late checks,        alloc         dequeue, debit, grant,
                 commit                                                       hold state, pointers
M2      t+1      second round over the ports left free, filter  alloc         the same as M1
                 against M1 of allocation *n+1*, commit
======  =======  =============================================  ============  ===========================

C, V and R feed E with registered values only, and E feeds M1 and M2 with registered requests.
Every signal between voq and alloc, and from alloc to route, leaves its unit from a register, apart
from the discard marks and the candidate's ready bit, which are selects of registers by registers.
``grant_o``, ``deq_o`` and ``debit_o`` come from registers.
``hold_o`` and ``debit_o`` each leave a copy of their register that drives nothing else, because
the claims and the debit have many loads inside the allocator and the ports leave little time.

A packet whose head first shows on ``head_i`` in cycle *h* is judged in E at *h*, commits in M1 at
*h+1*, is on ``grant_o`` and ``deq_o`` at *h+2*, and has its first flit issued by the read engine
at *h+3*. A packet that loses the first round and wins the second adds one cycle.

The design has exactly two rounds (``GD_ALLOC_ITERS`` = 2), and other values are refused at
elaboration. A third round would run beside two other allocations and need a filter against both.

Credit loop
-----------

Credit is counted in 64-byte units, and the allocator works in cells of two units, because every
charge is a whole number of cells. ``debit_o`` in cycle *c* carries the commits of *c-1*, and tx's
figure ``avail_i`` in *c* reflects every debit up to *c-1*, so it reflects the commits up to *c-2*.
gd_switch drops the low bit of tx's figure on its way in. Stage C registers, for every output *o*
and VL *v*::

   credit_q[o][v] = min(CREDIT_MAX, max(0, avail_i[o][v] - debit_o[o].units / 2))

and E takes the debit leaving in its own cycle off once more::

   credit_e[o][v] = max(0, credit_q[o][v] - debit_o[o].units / 2)

so ``credit_e`` in *t-1* reflects every commit up to *t-2*. Both subtractions take the whole
charge of the grant off every VL of the output, because tx may draw any debit from the shared
pool. The exception is a debit of another VL under a credit hold, which both leave off the held
VL's figure when alloc marks it free (see Credit hold). ``CREDIT_MAX`` is 255 cells at full size,
at least four MTU packets, so the clamp never fails a compare that the true credit passes.

The only commits that E cannot see are those of *t-1*, which run beside it. The hold rules allow
two commits on an output in consecutive cycles only from the same input, or from two inputs behind
a single-flit grant (see Holds and the late checks). A request in M1 therefore needs a credit
bypass only when the output had a commit in *t-1*:

* If its own queue was committed in *t-1*, M1 grants the queue's next entry, which E judged to fit
  after the head (``charge(head) + charge(next) <= credit_e``). This is exact.
* If another queue of the input, or another input, took the output in *t-1* with a one-cell
  packet, the request is granted only if its head fits after one more cell (``head_fit_after``).
* If another queue took the output with a longer packet, or a multicast of the input took it, the
  request is void for this round and is formed again one cycle later.
* A multicast request is void when any input committed to an output of its mask in *t-1*.

M2 grants only on ports that had no commit in *t-1* or *t*, so E's judgement is exact there
without a bypass. No compare uses a worst-case MTU margin.

When an output's link goes down, tx clears its counters and leaves out any debit presented while
the link is down. The allocator kills a commit to an output whose ``out_up_i`` is low in that
cycle. The assertion ``a_credit_not_negative`` checks, while the link is up, that ``debit_o`` never
exceeds ``avail_i`` on its VL.

Requests (E)
------------

E runs in the request stage of each voq (``gd_voq_req``, which holds ``gd_alloc_elig`` and
``gd_alloc_req``). It judges each unicast queue's head and the entry behind it against the token
gate, the link state and ``credit_e``, and registers one request per output. A unicast entry
carries its output VL in the descriptor (``desc_t.outvl``), which route reads from the SL-to-VL map
of the bank it routed with, and an 8-way select by that VL gives the entry's credit and gate. A
multicast packet carries its SL and bank instead. voq reads its sixteen copy VLs from the map as
the packet becomes head and keeps them beside the head flops (``copy_vl_q``), so each copy is judged
by its own VL with the same select. For example, a packet on SL 5 of bank 1 for outputs 2 and 9
loads ``SL2VL[1][2][5]`` and ``SL2VL[1][9][5]`` as it becomes head.

``deq_o`` is registered, so voq pops a queue one cycle after its commit and ``head_i`` in *c*
reflects the commits up to *c-2*. For the queue committed in *c-1*, E uses the entry behind the head
as the head and the third entry as the one behind it, so voq shows three entries of every unicast
queue and whether it has a fourth. An entry whose output link is down forms no request, but still counts as waiting for its
head-of-queue timer, starving flag and load flags, so a head behind a dead link ages out.

A unicast request carries the picked queue, whether its head and next entry are ready and fit,
``head_fit_after``, the cells and banks of both, their output VLs and the starving bit. Its ``mc``
bit names a multicast queue instead, for a copy of a split head (see Split service), and such a
request has no next entry. M1 works out whether the next entry is on the chosen VL from the
choice that E saw. E judges only the head of a multicast queue and of the discard slot, and forms
no such request for a queue committed in the cycle before. M1 voids one whose queue was committed
in the cycle before M1, so a multicast or discard queue is granted at most every third cycle.

VL requests
~~~~~~~~~~~

For each output, E registers a VL request vector (``vl_req_q``) with a bit for every VL on which
the input can still give the output a packet when the choice made from it takes effect. V's choice
reaches E two cycles after the VL requests it was made from, and by then the requests in flight
have taken their entries, so E looks past them. The request now in M1 takes its queue's head as E
sees it, and the request formed now takes that queue's head or, behind the first one on the same
queue, its next entry. A request counts as in flight only when it is on the output's chosen VL
and its output is free for its slot, because a request off the chosen VL commits only when no
other input asks on it. A queue whose head is ready and fits then counts on the VL of its first
entry past those taken: the head, the entry behind it, or the live third entry behind a ready and
fitting second one. The third entry counts on the second one's VL, and no credit is compared for
it. Behind a dequeue E knows only that it exists (voq's ``fourth_i``). An input's only queue with
a ready head for the output counts on its head whatever is in flight, because the choice cannot
move the output to another head of this input, and a backlogged VL that dropped out would lose its
turn in V.

For example, input 0's queue A (VL 0) holds a0 and a1 for output 2, queue B (VL 1) holds b0 to b3,
and V chose VL 0. At *t* E sees a0 in the request in M1 and takes a1 in its own, so it counts only
VL 1, and V chooses VL 1 for E at *t+2*, which asks for b0 while a1 commits at *t+1*.

A request to an output that is busy for a longer packet does not count, so its VL stays counted
and the output's choice holds while the head waits. Otherwise a lone one-cell head beside its own
input's stream of long packets would drop out of the VL requests whenever it is requested, and the
choice would move back to the stream's VL as the output frees (design review, DR21). alloc
registers ``slot_busy_o`` for this: the outputs that the packets committed up to the cycle before
hold past the next cycle (a packet in service then with more than one flit left, or a grant still
pending then), and those that lack room, link or token state for it. E adds the commit of the
cycle before from ``debit_i``. A one-cell commit frees its output for its own input in the next
slot and for every input one slot later, and a longer one holds it for both. E cannot see the
commits of its own cycle, so a request formed behind another input's commit in that cycle can
count one cycle early.

The pick among the queues of one input for one output is round robin, from a pointer that moves
past the queue committed in the cycle before, over the heads on the output's chosen VL, or over
every ready head when none is on it. A head that the request now in M1 takes, with no ready
entry behind it, is passed over while another head of the input for that output is ready,
because a request for it would be void in M1. E never passes over a ready head for any other
reason, so the order among the eligible heads stays the arbitration's.

Multicast readiness and the grant descriptor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

E also registers the readiness of every multicast head (``mc_ready_q``, ready and fitting on every
output of its mask), which drives the wait counters of the multicast reservation.

The read engine takes the granted descriptor from its own voq. A commit in *t* is on ``deq_o`` in
*t+1*, when the head of the committed queue is still the committed packet, and voq loads it into
one descriptor register per input (``grant_desc_q``). ibuf gets the live select in the cycle of
``deq_i`` and the register after it, so a grant that waits for the read engine keeps its
descriptor after the queue has moved on.

VL choice (V)
-------------

Each output chooses its VL from the registered VL requests with the weighted high/low rule of the
interface specification, and registers the choice for E of the next cycle. An output with no
request on the chosen VL takes one on another VL. V keeps, for each class, the VL that has the
turn, and for every VL the units it has sent toward its turn, together with the high units sent
since the last low packet. It reads the commits from the ``debit_o`` register with their VL and
units, and each commit counts toward its own VL, whichever VL holds the turn.

V in cycle *c* chooses for M1 in *c+2*, and sees every commit up to *c-1*. Once the output's last
packet has ended, it can take a commit in each of *c* and *c+1*, so V counts its own two choices of
*c-2* and *c-1* as one cell each on their VLs. While a longer packet holds the output it counts
none, and the high units count the two choices only right after a one-cell commit. A turn ends when
this count reaches the VL's weight, or when the VL asks no more and has no choice or commit in
flight. It then passes round robin to the next VL of the class that asks. The ending VL's count
drops by what V counted ahead, so it is back at zero once those two choices have committed. Where
the slot of such a choice passes without a commit of that VL, as at the end of a burst, the cell is
given back and the count is again zero. A commit of the VL after its turn ended (an uncounted
choice, or a packet longer than the cell counted) leaves the count above zero, so the next turn is
shorter by that much and the shares hold over many turns. While the turn's VL lacks a request but
still has a choice or commit in flight, we keep its turn and give that slot to another VL, round
robin from the last choice, because the request stage drops a VL as soon as the requests in
flight take its last entries, and a packet that arrives behind them shows only later.

For example, with weights of 4 and 1 cells and one input streaming one-cell VL 0 packets from *k*,
V in *k+2* counts the commits of *k* and *k+1* and its choices for *k+2* and *k+3*, so VL 0 has sent
4 cells and V chooses VL 1 for *k+4*. If VL 1's first packet commits at *k+5* instead, after one
more VL 0 packet, that packet counts toward VL 0's next turn, which then ends a cell early.

Rounds (M1 and M2)
------------------

A round is a round-robin grant at each output over the inputs that request it on its chosen VL (or
else on any VL), followed by a round-robin accept at each input. A multicast request is accepted
only when every output of its mask granted it in the same round. Each output keeps one grant
pointer per VL and grants from the pointer of its chosen VL, so inputs that stream on one VL take
turns however the commits of other VLs left the output. A commit moves the pointer of its own VL
and that of the chosen VL. Pointers move on first-round commits only.

In M1 the discard slot goes first. Round 1 then runs over every input and output that the hold
state offers, with the bypass above, and outputs reserved for a multicast are open to the holder's
multicast only. Its accepts go through the late checks and commit.

M2 uses the same requests of allocation *n* one cycle later, over the ports that round 1 left
unmatched (or matched by an accept that was killed), that had no commit in *t-1* or *t*, and that
the hold state and the claims of M1 of allocation *n+1* allow. A round-2 accept commits only if its
input and every one of its outputs are untouched by M1's accepts and discard slot in *t+1*. The
filter compares against M1's accepts before the late checks, and a multicast accepted in round 2 is
dropped whole when any output is taken. An input whose round-1 accept was killed takes part in
round 2 without the outputs of that accept. The commits of M1 and M2 in one cycle are therefore
disjoint in inputs and outputs, and each output has at most one debit per cycle.

Holds and the late checks
-------------------------

Per input the hold state (``gd_alloc_hold``) keeps the pending grant (``pend_q``), waiting for the
read engine, and the packet in service (``busy_q``) with a flit count from which the last flit is
decoded. ``grant_o`` shows the pending grant straight from ``pend_q``, valid from the cycle after
the commit until the cycle in which the read engine takes it. The grant is *taken* in the first
cycle in which the read engine is idle or ends its packet (``done_i``), and no other input's packet
in service on the grant's outputs goes on past that cycle:

::

   take[i]     = pend_q[i].valid && (!busy_q[i] || done_i[i]) && !wait_out[i]
   wait_out[i] = some k != i with (pend_q[i].mask & serv_mask_q[k]) != 0 and !done_i[k]

The read engine decides the take itself and loads the grant only then. Each ibuf registers the
outputs of its data packet in service (``serv_o``, cleared in the cycle after its ``done_o``),
and every ibuf gets the masks and ``done_o`` of all inputs, so it forms the outputs held past this
cycle itself. The allocator works out the same take from ``done_i`` and its own copy of the packets
in service (``serv_mask_q``, zero for a discard), for its registers and the late checks below.
Neither side sends its take to the other, so ``done_i`` ends in the allocator's registers. Both
copies are set by the same take from the same grant and cleared by the same done, and an input's
own mask is set only while its own packet goes on, when neither side takes. The two takes therefore
agree in every cycle. ``a_takes_agree`` checks this in every top-level simulation, and the allocator
and ibuf testbenches check each take against their own model of the other side. On a take
the pending grant becomes the packet in service. The count steps only in cycles in which every
output of the packet has room, as the read engine does.

An input is offered to the rounds only when a commit made now can be taken in the next cycle: with
its pending slot empty, when its packet in service has at most one flit left (``near_end``) or it
has none, and with a grant pending, when that grant is taken in this cycle and is a single flit or
a discard. An output is offered to input *j* when it is held by nobody, only by *j*'s own packets,
or only by another input's packet in service with ``near_end`` or single-flit pending grant that
the read engine can take in this cycle (the early offers). The new source's grant is then held
back until the old packet's ``done_i``, so an output changes source without an idle cycle when the
old packet ends on time. Behind a pending grant, the input of that grant keeps the output while it
asks for it again on the chosen VL with a packet of more than one cell, because E judged that
packet to fit behind its own commit and a one-cell commit of another input could leave it short.
The requests it defers count as kept out (see Taking an output from a stream). One-cell packets of
several inputs take the output in turn, one each.

The late checks kill an accept, after the round and before the commit registers, when:

* its input has a pending grant that is not taken in this cycle;
* one of its outputs has another input's pending grant that is not taken in this cycle;
* one of its outputs has ``out_up_i`` low;
* it is a data grant of a queue that drop marks (``hoq_discard_i``) in this cycle, also when it is
  for the entry behind a head that leaves;
* it is a round-2 accept that the filter removes.

The first check applies to the discard slot too. A commit over a grant not yet taken would lose the
packet behind it, already dequeued and debited. The second keeps one pending grant per output, in
commit order, and costs a slot whenever the old grant's read engine slips. Both checks see
``done_i`` through the take of every input, which lengthens the path from ``done_i`` to the commit
registers by a NUM_PORTS-wide OR per output and per input. ``a_no_commit_over_pending`` and ``a_pending_kept``
check that this never happens, against the allocator's own take. A killed accept leaves no trace,
and its request is formed again in the next E.

Taking an output from a stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An input that streams packets to one output would keep it, because its own next packet is always
offered first. Each output therefore has a flag ``refused_q``, set when a request of another input
on the output's chosen VL was kept out by the hold or deferred behind the holder's single-flit
grant, and cleared when the output commits to another input. While it is set the output is not
offered to the holder's own packets, so the other input wins it at the next handover.

When the stream runs off the chosen VL, a third input on the stream's VL could win every handover.
Each output therefore records the inputs kept out on its chosen VL (``waiting_q``, one bit per
input), when the chosen VL differs from the VL of the output's last commit. While the output is
held and a recorded input is offered, the output is offered to the recorded inputs alone, in turn.
A recorded bit clears when its input commits to the output or no longer asks for it on any VL, when
the link is down, or when R puts a claim on the output. Output holds and the multicast reservation
therefore go ahead of the record.

For example, inputs 0 and 1 have backlogs of VL 0 packets for output 5 and input 3 a backlog of
VL 1 packets, with weights of one cell. While input 3 streams, V turns to VL 0 and both 0 and 1
are recorded. Input 0 wins the handover and input 1 keeps its place. While input 0 streams, V turns
to VL 1 and input 3 is recorded beside input 1, so the next two handovers go to 1 and 3.

Both rules close the output to the holder as a whole, but the holder can also have a packet that
was kept out. When the chosen VL differs from the VL of the output's last commit, which is the
holder's own last packet, the holder's unicast requests on the chosen VL are offered as though the
holder had been kept out on that VL (the turn offer). They are offered over ``refused_q`` and beside
the recorded inputs, and they take their place in the chosen VL's round robin like any other
request. The holder's requests off the chosen VL, those on the VL of its last packet and its
multicast requests stay closed. Both rounds apply the turn offer. M2 compares the choice and the
last VL of its own allocation's cycle (*t*), because its requests were judged against that choice.
The last VL cannot have changed by *t+1*, as M2 only takes ports with no commit in *t-1* or *t*.

M1 gives no turn offer while the holder's single-flit grant leaves and the holder asks again on the
chosen VL with a packet of more than one cell. The turn offer would then open the keep behind that
grant, which defers every other input on the VL, and the holder would win the VL's turn with no
round robin. The holder is refused in that cycle as before, the other inputs on the VL take the
output, and the holder meets them at the next early offer.

A stream on one VL never gets the turn offer, because its next packet is either off the chosen VL
or on the VL of the last commit, so ``refused_q`` hands such a stream over as before. A holder that
sends on several VLs wins at most its place in each VL's round robin, because its commit moves that
VL's pointer past it, and a third input on the stream's VL is still offered nothing while a
recorded input is offered.

For example, input 2 streams 2-cell VL 1 packets to output 3 and input 0 streams 2-cell VL 0
packets to it, with weights of one cell, and a lone one-cell VL 0 packet L joins input 2's VL 0
queue. The two inputs take turns at the handovers. When input 0's packet ends, V has given the turn
to VL 1 and input 2 takes the output with a VL 1 packet. When that packet ends, V has chosen VL 0
and E asks for L. Without the turn offer input 2 would be refused there and only the recorded input
0 offered, and at input 2's next turn V would again have chosen VL 1, so L would wait for its
starving flag, more than 500 cycles. With it, L competes with input 0 on VL 0, whose pointer stands
past input 0 after its last commit, and L commits at that handover. V chose for the cycle after L
while input 2's 2-cell packet still held the output, so that choice counts nothing and stays on
VL 0, which is now also the last VL. Input 2 gets no turn offer and asks only with its VL 1 stream,
which the refusal closes, and input 0 takes the output directly behind L's single-flit grant. Input
0 thus gives up one packet for L.

Wait on a free output
~~~~~~~~~~~~~~~~~~~~~

The rules above bound the wait of a ready unicast head by the VL arbitration. Take a head H of
input *j* on VL *v* for output *o* that stays ready and fits, where no hold, reservation or pending
multicast record stands on *o*, and *j* has no discard pending and sends to no other output. *K* is
the number of other inputs asking for *o* on *v*, and *A* the number of packets that the weighted
rule of the interface specification sends on other VLs between two turns of *v*. Packets are
counted from the cycle in which E first sees H, and *j*'s own packets ahead of H in its queue are
not counted.

H commits at a handover at which V has chosen *v* and no input ahead of *j* on *v*'s pointer asks
on *v*, unless the output is offered to the recorded inputs alone and *j* is not among them. That
happens when the last commit was on *v* as well, because *j* is then kept out without being
recorded, and an input recorded earlier on another VL takes the output. Its commit moves *v*'s
pointer past it, which can put every other input on *v* ahead of *j* again. The last VL then
differs from *v* until the next commit on *v*, and V chooses *v* again while a packet of more than
one cell still holds the output, so *j* is recorded before that commit and no such handover can
pass it again. With packets of more than one cell on the other VLs this therefore happens at most
once in a wait. With one-cell packets *j* may not be kept out while such a packet holds, and each
recorded input can take one such handover.

Without that handover, *o* starts at most 2 + K + (K + 1) A other packets before H. The 2 covers
the packet in service and the one committed behind it, each other input on *v* wins *v* at most
once before *j*, and at most *K* + 1 gaps between turns of *v* pass. The handover adds its own
packet, *K* more wins on *v* and *K* + 1 more gaps, so

   B = 3 + 2 K + 2 (K + 1) A

other packets start before H. With two VLs of weight one cell and packets of two cells or more,
*A* is 1, so B is 5 for a lone head and 9 beside one other input on *v*. The bound is loose. For
example, VL 0 has a weight of two 2-cell packets and VL 1 of one, input 1 streams VL 0, inputs 0
and 3 stream VL 1, and input 2 gets one VL 0 head. Input 0 takes a VL 0 handover while input 2
stands first on VL 0, input 1 then wins VL 0 again, and the head commits after 5 other packets.

Discard slot
------------

A head marked by drop, or any entry on the discard queue, goes to the discard slot of its input. E
picks one per input (the discard queue first, then the lowest marked queue), and a pending discard
holds back the other requests of that input. M1 grants it ahead of round 1 when the input is offered
and the first late check passes. A discard takes the input's pending slot and the read engine, and
no output. M2 has no discard slot. ``deq_t`` carries a ``discard`` bit, and drop counts a head
discard only on a dequeue that has it, because it can mark a head in the cycle in which its data
grant commits.

Multicast reservation
---------------------

Each voq keeps one wait counter per multicast queue. A head that is ready and fits on every output
of its mask counts up, and past ``MC_WAIT_CYCLES`` (16) it is waiting. A queue whose copy set meets
another input's hold, of either kind, does not wait. Each voq offers R one registered candidate
(``mc_cand_q``): its lowest waiting queue at or past R's pointer, or else its lowest waiting queue.
R takes the lowest input with a candidate at or past the pointer, or else the lowest with one, so
the pick is the round robin over every multicast queue of the switch.

There is one holder in the switch at a time, and a new holder is chosen only when there is none.
Its outputs are closed to every other request as they free, and its multicast is never taken out
for its own input's output hold. The holder lets go in the cycle after its queue commits, or two
cycles after its readiness falls. R reads a candidate one cycle old, so it takes no holder and keeps
its pointer when the candidate has left, is no longer ready or meets a new unicast hold, and voq's
next candidate is then taken one cycle later.

A reservation that R writes in *t-2* is used by E in *t-1* (the holder's input requests only the
reserved queue, and V forces the holder's VL on its outputs) and by M1 in *t* through a copy one
cycle later. M2 of allocation *n* follows the reservation of M1 of allocation *n+1*. A holder that
stops being eligible keeps its outputs closed for at most four cycles, and a new holder reaches M1
three cycles after its wait counter shows full.

A multicast head waits while another input's unicast hold is on any output of its mask, so no
reservation is taken over an older hold. R passes over every candidate whose mask holds an output
under a credit hold, and the credit kind is never set or carried over on an output in the mask of
the reservation or of any registered reservation candidate, so a reservation and a credit hold
never stand on one output.

**Pending record.** A multicast head that is ready and fits on every output of its mask, but meets
other inputs' claims there, and every one of them is a credit hold on the channel of its own copy,
is offered to R as a pending candidate (``mc_cand_q.pend``) when its input has no reservation
candidate and no split head. It needs no wait threshold. R keeps one record in the switch
(``pend_q``: input, queue and output). When there is none, it records the first pending candidate
in the order of the reservation, with the lowest output whose channel a credit hold of another
input bars, and passes ``pend_o`` to every request stage. The recorded input splits the head at
once, its copies on free outputs go as flagged heads, and its copy on the recorded output flags
that output while it waits. When the claim there ends, the output's next claim goes to the
recorded input ahead of the round robin, unless that input holds a credit hold elsewhere. The
record ends when the copy has that claim or is sent, when the copy stops being ready for any
reason but the claim (its link, FAULTY, its token gate), or when the head leaves. No record is
made on an output whose claim came from a record (``rec_claim_q``), so a flagged head there waits
behind one recorded copy at most. A pending candidate never blocks the credit kind and is never
reserved.

For example, flagged unicast heads A and B of inputs 7 and 6 wait for credit on (5, VL 0), and A
holds it. Multicast M of input 4 for outputs 5 and 2 on VL 0 fits but is barred on (5, VL 0). R
records it for output 5, input 4 splits M, and its copy on output 2 commits at once. When A
commits and R ends A's claim, output 5 goes to input 4, whose copy becomes a credit hold if it is
short, and M leaves between A and B.

Starvation reservation
----------------------

The rounds alone do not bound the wait of a unicast head, because a head takes part only when its
input is offered, E picks its queue and V has chosen its VL. An input whose head has waited long
therefore holds the head's output until its flagged heads have left (an output hold). R (``gd_alloc_ucres``) keeps
one claim per output.

drop flags a unicast head as starving once its HOQ timer reaches
``max(2, HOQ_LIMIT - HOQ_LIMIT / 4)`` ticks of 256 cycles, and clears the flag with the timer. At
``HOQ_LIMIT`` = 4 a head is flagged after 513 to 768 cycles and marked no earlier than 512 cycles
after its flag. With ``HOQ_LIMIT`` = 0 no head is flagged. voq registers, per output, whether one
of its flagged heads is ready with its link up and fits or is short within its reach
(``starve_q``), and R reads that flag one cycle later.

=======================  ========================================================================
Register                 Contents
=======================  ========================================================================
``hold_q[o]``            valid, holding input, ``credit``, ``room`` and the VL of a credit hold
``count_q[o]``           the holder's data commits on *o* in this hold, below ``NUM_VLS``
``ptr_q[o]``             round-robin pointer over the inputs
``in_ptr_q[i]``          round-robin pointer over the outputs
``pass_q[o]``            the holder had a commit or discard on *o* in ``deq_q`` while another
                         input flagged *o*
``skip_q[o]``            *o* waited in the cycle before for an input whose flag may be stale
``fresh_q[o]``           the claim got a new holder in the cycle before
=======================  ========================================================================

**Holder.** An input holds one output at most. The holder lets go when it has no flagged head for
the output left, or after ``NUM_VLS`` data commits on it in this hold. Outputs without a holder
pick in one round of a separable match: each picks its next candidate round robin, and each input
that holds no other output takes one of the outputs that picked it. An output whose pick holds an
output hold elsewhere keeps its pointer on that input and runs the ordinary rounds meanwhile. An
output whose pick holds a credit hold elsewhere does not wait and picks its next candidate.

**Stale flags.** R's flags miss the commit in R's own ``deq_q``. When an output's round robin first
reaches an input whose commit or discard on that output is in ``deq_q``, the output takes no holder
in that cycle and keeps its pointer, so R judges the input on exact flags one cycle later. It waits
this way for one cycle at most (``skip_q``). A holder whose last flagged head commits at *c* keeps
the hold in *c+1* on its stale flag, so R sets ``pass_q`` in *c+1* when another input flags the
output, and both rounds close the output in *c+2* as at a handover.

**Requests.** On a held output the holder's input picks only among its flagged heads that are ready
and fit and sets the request's ``starving`` bit. It asks for no next entry behind such a head. E
leaves out the queue of its starving request now in M1 when another flagged head of the input for
that output is ready, so a held output can take a flagged head in every cycle. M1 voids a starving
request that passed a head whose own request did not commit (``passed_q``, ``repeated_q``), so the
commits follow the pointer.

**Rounds.** An output is closed in a round when it has a holder and the holder's request in that
round has ``starving`` set. A closed output is offered to nobody else except the multicast holder's
multicast, and the holder's requests for other outputs are taken out of that round. A holder with no
starving request in a round (a discard pending, only unflagged heads, or a head short of credit)
leaves the output to the ordinary rounds.

**Handover between holds.** The rounds see a new holder two cycles after R decides it, and the new
holder's first request was formed without the hold. Both rounds therefore also close an output
whenever the hold of the round differs from the hold R wrote in the cycle before, and M2 also when
it differs from the hold of the cycle before it. The output is then offered only to the old holder's
starving request and to the multicast holder. For example, input 1's last flagged head for output 5
commits at 100 and input 0 flags 5. R keeps input 1's hold in 101 and sets ``pass_q[5]``, and hands
5 to input 0 in 102. The rounds are closed by ``pass_q`` at 102 and by the compares at 103 and (in
M2) 104, and from then on by input 0's own starving request.

**Deadlock.** Only a head that is ready keeps a claim, and a ready head commits once its input is
offered, which needs only packets that are already granted and have their credit to end. A hold
therefore never waits on a token, and no cycle of waits forms.

Bound
~~~~~

Let *P* be the longest time one packet holds an output at the link rate. A 200 Gb/s link takes 0.543
flit per cycle, so *P* is 60.8 cycles at MTU 4096 (33 flits) and 9.2 cycles for packets of at most
600 bytes (5 flits). A flagged head H that stays ready and fits commits at most

   W = (F + 2 + M) P + N (P + 5) + 2 S + J + 1

cycles after its flag, where *N* is the number of holding inputs (at most ``NUM_PORTS``), *F* the
flagged heads committed ahead of H (at most *N* (``NUM_VLS`` + 1)), *M* the multicast copies (at
most *N* + 1), *S* the cycles in which a holder formed no starving request although its head was
ready, and *J* the time the output waits for a picked input that holds another output. Each hold of
another output lasts at most (``NUM_VLS`` + 3) *P* + 5 cycles plus its own *S*. The allocator does
not limit *S* or *J*.

For example, with unicast only (*M* = *S* = 0), *P* = 9.2, *J* = 0 and 16 holding inputs, W is 504.2
cycles at *F* = 28, within the 512 cycles from flag to mark. Where all 128 queues of an output are
flagged at once, W is about 1,427 cycles at 600 bytes and 8,957 at MTU 4096. The hold bounds the
wait but adds no bandwidth, so an output that is offered more than it carries still drops.

Credit hold
-----------

A flagged head H that is ready but short of credit gets nothing from an output hold, and while
one-cell heads of other inputs take each returned unit it would never fit. The claim of its output
then becomes a credit hold on the channel (*o*, *h*) of H's output VL. While it stands, no head but
the holder's flagged ones is requested on (*o*, *h*), and a packet of another VL *u* is requested
only within the room that cannot lower H's credit. The output is not closed and its VL choice is not
forced, so the other VLs go on being served. Once H fits, it closes the output as any flagged head
of the holder does. An output carries one claim, of either kind, and a credit hold always starts as
an output hold of the same input.

**Reach.** tx works out, for each VL *v* of its output, the reach figure

   R[v] = min(VL_CAP, pool - sum over u != v of res[u])

in cells, from the receiver's last advertisement and ``VL_CAP``, and sends it to every voq
(``reach_o`` of tx, ``reach_i`` of voq). It is zero while the link is down and before POOL. A short
head counts toward a claim only when its charge is at most the reach of its channel, so a head that
its receiver can never take does not bar the channel. A receiver that keeps the reserve rule of the
interface specification has every head within reach. At full size with the switch's defaults R is
442 units on every VL.

**Room.** tx keeps ``out[v]`` per VL and the receiver's reserves ``res[v]`` and pool, and its figure
is::

   head[v]  = max(0, res[v] - out[v])
   free     = pool - sum over u of max(out[u], res[u])
   avail[v] = min(VL_CAP - out[v], free + head[v])

A packet of charge *c* on VL *u* takes ``max(0, c - head[u])`` from ``free``, so H's figure is safe
while that take is no more than the pool that VL *h* cannot use:

::

   spare[h] = max(0, free + head[h] - (VL_CAP - out[h]))
   room[u]  = head[u] + spare[h]

For a credit-held output tx sends ``min(avail[u], room[u])`` for every VL *u* other than *h*, and
``avail[h]`` as before. tx's figures lag its counters by a few cycles, and it takes the debits
of that window off them. A VL's own debits come off whole. Another VL's debit comes off
``spare[h]`` by the units it draws from the pool, and off each other VL *v* only by the part of
that draw beyond ``spare[v]``, because pool that *v* cannot use under its cap costs *v* nothing.
This keeps the held VL's figure steady while the other VLs commit within their room. tx forms
the room from the claim of two cycles before (``HELD_LAG``), so a request judged against the plain
figure just before the bar still meets the plain figure when its debit arrives.

**Figures in C.** C registers zero for VL *u* of *o* when the claim, or the holder's report of this
cycle, is a credit hold with room on a VL *h* other than *u*, and tx did not form the figure under
a credit hold on that same *h*. Every figure that E compares for another VL of a credit-held output
is then tx's room or zero, also across a change of the held VL within a claim.

**Report.** The holder's request stage registers one report (``short_q``) for the output that its
input holds:

* ``{room, h}`` while the claim is a credit hold on *h* and a flagged head on (*o*, *h*) is still
  ready;
* otherwise ``{bar, h}`` while the claim is a credit hold on *h* and the input has other flagged
  ready heads for *o*, until E's figures are plain again, so that those heads are judged against
  plain figures and not against tx's room;
* otherwise ``{room, v}`` when none of its flagged ready heads fits and one is short within reach,
  with *v* the lowest output VL among the short ones.

R copies the report into ``hold_q[o]`` in every cycle, except that it ignores it while
``fresh_q[o]`` is set, never sets or keeps the credit kind on an output in the mask of the
reservation or of a reservation candidate, and lets a new holder keep a handed-over credit hold until
its own report is read.

**Bar.** Every request stage decodes from the claims the channels that another input's credit hold
bars, and on the holder's own input its unflagged heads on (*o*, *h*). A barred head forms no
request and no VL request, but still counts as waiting for its timer and flags.

**End.** A credit hold ends when R stops reading a report for it: H commits, is discarded, or stops
being ready. The claim as a whole ends as an output hold does, and may turn into an output hold
again or into a credit hold on the next short head's VL.

The table follows a claim that R gives to input *p* for output *o* in cycle *f*.

=====  ============================================================================================
Cycle  Events
=====  ============================================================================================
f      R picks *p* for *o*, as an output hold.
f+1    ``fresh_q[o]`` is set. E of *p* finds H short and registers the report {room, *h*}.
f+2    R writes the credit hold on *h*. C sees the same report and registers zero for the other
       VLs of *o*.
f+3    E of every other input bars (*o*, *h*). The last requests formed without the bar commit at
       most two packets on *o*, with credit that E saw.
f+5    tx forms the room figures.
f+7    E judges the other VLs of *o* against their room.
x      ``avail_i[o][h]`` less the debit leaving covers H's charge.
x+2    M1 closes *o* for *p*'s starving request, and H commits once *p* and *o* are offered.
x+4    R reads *p*'s flag without H and ends the claim, and ``pass_q[o]`` closes *o* for a cycle.
=====  ============================================================================================

The other VLs of *o* get no credit in E from *f+3* to *f+6*.

**Debits of other VLs.** A commit on another VL *u* that E judged against tx's room comes out of
*u*'s own reserve or the pool above *h*'s cap, so it takes nothing that H can use. alloc marks its debit free
(``debit_free_o``, registered beside ``debit_o``) when C's figures of three and four cycles before
the debit were both formed by tx under a credit hold on the same *h*, and C and every request stage
then leave it off *h*'s figure. A debit judged on a plain figure may have drawn on the pool, so it
is still taken off *h*. That covers the debits in flight when the hold starts. H therefore fits as
soon as its own credit is back, even when its charge equals its reach and another VL commits in
every cycle.

Split service
-------------

A multicast head that drop flags, or that the pending record names, is served copy by copy. Each
input has one split head at most, and its request stage keeps the head's queue, remaining set,
charge, bank and copy VLs in flops. voq keeps the remaining set in the head's own mask too, so
drop and the grant descriptor see it. A head that drop flags while another of its input is split
is not split, keeps its ordinary multicast service, and its head-of-queue timer stands still until
the split head leaves.

Copies are requested one at a time. A copy is ready when its output is in the remaining set with
its link up (and not FAULTY for an old packet) and, for a new packet, every channel of the
remaining set has sent its token. The head asks for the copy on the output that its input holds,
else for the lowest ready copy whose output no other input claims. That copy takes the ninth place
beside the eight unicast queues of its output in E's round robin, is flagged there, and is judged
and arbitrated as a flagged unicast head: it takes an output hold or a credit hold on its own
channel, and a holder asks only for it there. It commits alone (``ACC_UC``) with its own debit.
Because an input holds one output at most, the split head holds one output at a time, and no
claim of it waits on a channel other than its own.

The dequeue decides whether the head stays. In the cycle of ``deq_i``, when the copy set left
after the committed copy, taken with the links and FAULTY that E uses in that cycle, is not empty,
the dequeue keeps the head: voq takes the copy off the head's mask and does not pop it, drop sees
no pop (``pop_o``), the departure FIFO takes no entry, and the grant's ``keep`` bit tells the read
engine to read without freeing cells, returning credit or reporting a departure. Otherwise the
commit was the last copy and everything happens as for any packet. E judges the remaining set less
the committed copy in that same cycle, and M1 voids a split request whose queue was committed in
the cycle before, so no copy is granted twice. Reads of one input are serial, so the copies never
interleave, and each read follows the writer as any read does.

A split head whose remaining links all fall after a copy was sent is marked by drop (``trim_o``),
discarded without an input count, and voq counts its lost copies as DEAD_LINK. A head that reaches
its lifetime with copies left is discarded as HOQ after any copy read in flight, and the copies
sent stand.

For example, a 33-cell multicast M for outputs 1 and 3 of the small build, where output 3 returns
one unit every second cycle to another input's one-cell stream, never fits on output 3. drop flags
it, its copy on output 1 commits as soon as output 1 is free, and its copy on output 3 takes a
credit hold on its channel and commits once 66 units are back (``top_mc_short_small`` in
``make test``: 721 and 793 cycles after arrival, against a mark from 1,025).

Ports
-----

Every output of gd_alloc is a register. At full size its ports carry 15,935 bits, of which the
largest groups are:

=====================================  ====================  ======
group                                  bits                  total
=====================================  ====================  ======
unicast requests                       256 x 29              7,424
VL requests per input and output       256 x 8               2,048
multicast candidates                   16 x 73               1,168
credit from tx, in cells               16 x 8 x 9            1,152
credit seen, per output and VL         16 x 8 x 8            1,024
discard marks of the requested queues  16 x 34               544
multicast requests                     16 x 27               432
``debit_o``                            16 x 20               320
grant (valid, discard, mask)           16 x 18               288
starving and load flags                256 + 256             512
=====================================  ====================  ======

The head, next and third entries of the queues go to the request stage in voq, not to alloc, and
the reach figures run from tx to the voqs without passing through alloc.

Reset
-----

Every register is reset. ``credit_q`` is zero after reset, so the first request that fits is
formed in the second cycle after reset, commits in the third, and its grant is presented in the
fourth. ``grant_o``, ``deq_o`` and ``debit_o`` are low until then. The allocator is reset only
with the whole switch, together with the read engines, voq and tx.

Worked examples
---------------

Each example assumes ample credit, open token gates and links up unless it says otherwise.

**Two sources for output 5.** Input 0 has one-cell packets for outputs 2 and 5, and input 1 for
output 5. At *t* M1 grants both 2 and 5 to input 0, which accepts 2, and 5 is left unmatched. At
*t+1* M2 accepts 1 to 5, while M1 of the next allocation offers 5 to input 0 again. If input 0 wins
it there, the filter drops 1 to 5, so output 5 has one source and one debit.

**Back-to-back one-cell packets.** Queue *q* of input 0 holds P1, P2, P3 for output 2. M1 commits P1
at *t*. At *t+1* ``deq_o`` carries P1 and M1 grants P2, the next entry that E judged to fit after
P1. At *t+2* E has shifted to P2 and P3, M1 grants P3, and the late check passes on ``done_i[0]``.
If P1 slips at *t+2*, P3's accept is killed and P2 stays pending.

**The last credit.** Output 0, VL 0 has one cell of credit, and inputs 1 and 15 each have a
one-cell packet for it. Both fit in E at *t-1*, and M1 at *t* commits input 1. At *t+1* M2 skips
output 0 (a commit in *t*) and M1 finds it held by input 1's pending grant. At *t+2* E has taken the
debit off, so input 15 waits for credit.

**A long packet behind one-cell packets.** Input 3 streams one-cell VL 0 packets to output 5 and has
a 4 KB VL 1 packet for it. When V picks VL 1, M1 finds that input 3 committed another queue to
output 5 in the cycle before, so the request is void once, and in the next cycle E judges the 4 KB
packet on exact credit with its charge of 66 units.

**A discard behind a pending grant.** Input 2 has grant Q pending while its read engine serves a
one-cell packet P, and E forms a discard request D. tx has no room, so P does not issue and Q is not
taken, and the first late check kills D, which would otherwise overwrite Q. In the next cycle P
issues, Q is taken and D is requested again.

**Two VLs from one input to one output.** Input 0 has queues A (VL 0) and B (VL 1) of one-cell
packets for output 2, and each VL may send one packet per turn. M1 commits A's head at *t* and V
turns to VL 1. M1 at *t+1* sees a one-cell commit of another queue to output 2 and B's head fits
after one more cell, so B commits. Output 2 gets one packet per cycle, alternating between the VLs.

Known weaknesses
----------------

* The VL choice counts the two commits made beside it as one cell each unless a longer packet
  committed just before, so a single turn can run one packet past its weight or end short of it.
  The difference is carried into the VL's next turn.
* A pending grant that its read engine takes a cycle late, because the read slips or tx's backlog
  has reached its cap, also kills the accept of the next source on its outputs, so the output
  loses two slots where the slip costs one. It shows wherever the backlog reaches a cap on a link
  that takes a flit in every cycle, such as one-flit packets of more than 106 bytes at the reset
  caps of the full-size switch.
* A request behind a one-cell commit of another queue of its input can wait one cycle when the
  credit is within one unit of its charge.
* An input with a pending grant that waits on a stalled packet of another input commits nothing
  until that packet ends.
* A multicast head waits for its reservation while another input's unicast hold is on any output of
  its mask, so its wait is bounded by the flagged heads on its outputs, not by ``MC_WAIT_CYCLES``.
* A recorded input whose request disappears still steers the handover for one cycle.
* A VL request counts a queue's third entry without a credit compare and on the VL of the entry
  ahead of it, so V can choose a VL whose next head does not fit. E then asks on another VL.
* A request off the chosen VL never counts as in flight, so its VL stays counted while its last
  entry commits, and V can choose that VL for a slot in which E finds no head on it.
