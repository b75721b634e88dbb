Protocol models
===============

The token protocol and the reconf pipeline are model-checked in Murphi with
rumur before the reconf RTL is written. There are two models in dv/model.
gd_token.m works at the message level across a small network, and
gd_reconf_pipe.m follows one switch's reconf path cycle by cycle. Each is
built and run as ``rumur --output X.c X.m``, ``cc -O2 -mcx16 -o X X.c
-lpthread`` and ``./X``, which is what ``make model`` does. Both use rumur's
default deadlock detection (a state with no successor other than itself is an
error) and a liveness property, which rumur checks as "from every reachable
state a finished state can still be reached". A finished state restarts the
scenario, so a legal end is never taken for a deadlock.

Each model has a ``MUTANT`` constant that is 0 in the shipped file. The other
values are deliberate protocol faults, each one a first draft of a rule that
the design review or the modelling changed. They are there to show that each
check can fail, and a run with any of them must end in the error listed below.

Token protocol model
--------------------

Switches have a NIC on port 0 and two neighbour ports. Links between
switches are FIFOs of two messages carrying start tokens, reconfiguration
tokens with an epoch, and data packets tagged with the epoch of the function
that routes them. Links between a NIC and its switch have no delay. Every
input channel buffers two packets and its VOQs let a packet pass earlier ones
of the same channel that wait for another output, so new packets can leave an
input before its token is processed. Data credits are the sender's count of
packets in flight plus those buffered. The dependency masks are computed in
the model from the old routing table by walking every source and destination
pair, which is what the test code does for the network tests.

The switch follows the plan's rules: IDLE or ACTIVE toward current plus one,
start tokens flooded on every live port, duplicates ignored, a
reconfiguration token of epoch current plus one starting an IDLE switch, the
start token on a port ahead of any reconfiguration token, inactive input
channels processed once their old count is zero, dead output channels counted
as sent, per-bank classification of queued packets (old means the current
function), and completion swapping the roles. Firmware starts switch 0, and
starts the next reconfiguration only when every switch is IDLE.

The checks are:

- a packet routed by one function is never routed by another at a later
  switch, which also gives old, token, new on every channel between switches;
- at the NIC, every channel delivers old packets, then the token, then new
  packets, with no packet delivered twice or to the wrong NIC;
- no queued packet belongs to any function but the current one or, while
  ACTIVE, the next;
- every packet is delivered or dropped for a dead link once the network is
  quiet;
- no token is sent without its token credit;
- any message a state does not expect (a second token on a channel, a token
  or start of the wrong epoch) is an error;
- no deadlock, and every reconfiguration can complete.

.. list-table:: Configurations of gd_token.m
   :header-rows: 1

   * - TOPO
     - functions
     - VLs
     - packets
     - reconfigurations
     - link failure
     - states
     - time
     - result
   * - 3 (shipped)
     - avoid S1-S2, then avoid S0-S2 twice
     - 1
     - 1
     - 2
     - S0-S2, any time before the first completion
     - 962,226
     - 93 s
     - no error
   * - 3
     - as above
     - 2
     - 1
     - 1
     - as above
     - over 18.6 million
     - over 580 s
     - stopped, no error seen
   * - 3
     - as above
     - 2
     - 1
     - 1
     - none
     - over 10.8 million
     - over 400 s
     - stopped, no error seen
   * - 3
     - as above
     - 1
     - 2
     - 2
     - as above
     - over 11 million
     - over 280 s
     - stopped, no error seen
   * - 4
     - up*/down* from S0, then from S2, then from S0
     - 1
     - 1
     - 1
     - none
     - 1,610,693
     - 157 s
     - no error

The figures come from the commands above with ``--threads 4`` added to rumur
and the run timed by the shell. The shipped configuration is the largest
with two reconfigurations that fits five minutes. The cut leaves out a second
VL, a second packet in flight and the four-switch ring, which were only run as
listed (set TOPO, NVL, NPKT, MAXEPOCH and FAIL at the top of the file). No run
with two VLs finished, so per-VL token independence is checked only as far as
those partial runs reached. Also left out are
links that come back up, overlapping or stale starts, faulty-output drops,
multicast, inactive VLs, and a token credit that returns later than the
receiving switch's completion (the model returns it there, and never needed
it earlier).

Reconf pipeline model
---------------------

One switch with two inputs and two outputs on one VL. The header path is
three stages (rx, route, voq) and carries headers, the token marker and the
link-down end marker in order. Route reads the bank select, which the token
marker flips. voq keeps one queue per input with two slots and a count per
bank. The allocator registers its requests one cycle ahead and the matching
stage applies the previous cycle's grant through the bypass, so a queue can be
granted in consecutive cycles. A one-cell packet's tail is read in the cycle
after its grant, which is when its count drops. Processed is registered, the
mask reduction takes one more cycle, and the token request is registered
after it. The allocator holds off an output with a pending token request in
the same cycle, tx puts the token in at the next cycle with no grant to that
output, and the sent report reaches the gate one cycle later. A multicast
head waits one cycle and then holds the single reservation, only while it is
eligible on every output of its copy set. Completion swaps the banks and
resets every bank select.

The environment offers headers within credit (two slots per input), tokens,
firmware start, a link-down of input 0 and its return once IDLE, three
packets and two reconfigurations. Input o feeds output o under epochs 0 and
2, and any output under epoch 1, so the masks are the diagonal for the first
reconfiguration and full for the second, and packets of epoch 1 stay queued
across the first completion.

The checks are: no new packet is granted to an output before its token is in
the stream, no old packet is granted behind it, no token enters the stream
while a masked input still has an old packet in the header path or in voq, no
descriptor is granted twice, while IDLE no packet is routed by the shadow
bank, the per-bank counts match the queues, every packet leaves exactly once,
no deadlock, and every reconfiguration can complete.

The shipped model explores 200,843 states in 30 s (same command and
measurement as above). It leaves out multi-cell packets, more than one queue
per input, output credits, more than one VL, the weighted VL arbitration and
the token delay, which a finite model cannot bound.

Findings
--------

.. list-table::
   :header-rows: 1

   * - model, MUTANT
     - first draft
     - counterexample
     - decision
   * - token, 1
     - no start-before-token order, IDLE switch discards a token
     - S1 sends the token toward S2 before its start token, and S2 rejects
       it (128 states)
     - start token first on every port, and a token of epoch current plus one
       starts an IDLE switch
   * - token, 2
     - a dead input needs a token
     - link S0-S2 fails after the start, and the network deadlocks
     - inactive inputs are processed at old count zero
   * - token, 3
     - one old flag per packet
     - a packet routed by the new function stays queued across completion and
       is taken for new in an IDLE switch
     - count per bank, old means the current bank
   * - token, 4
     - mask without the NIC input
     - a packet is routed by two functions
     - masks must come from every input of the old function
   * - token, 5
     - no token gate
     - a packet is routed by two functions
     - new packets wait for the token on their output
   * - pipe, 1
     - inactive taken from the link state
     - an old header in rt when input 0 fails lets output 0's token leave
       first
     - inactive from the link-down marker reaching voq
   * - pipe, 2
     - reservation counted while gated
     - a gated multicast reserves output 0, the old packet behind it never
       leaves, deadlock
     - reserve only while eligible everywhere, one holder
   * - pipe, 3
     - no bypass of the last grant
     - a stale request is granted for an emptied queue
     - matching sees the previous cycle's grant
   * - pipe, 4
     - bank select kept at completion
     - input 0 fails before its token, comes back after the swap, and its
       packet is routed by the shadow bank while IDLE
     - every bank select resets at the swap
   * - pipe, 5
     - no allocator hold-off
     - none found
     - the hold-off is kept for the token delay, which is not checked here

Each counterexample is a directed case in dv/tests/cases/model_cases.rst.
