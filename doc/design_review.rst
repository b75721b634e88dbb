Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and who worked
concrete cases through it. A second review of the plan added the cases S1 to S6. Each row gives the
failing case, its severity, the fix now in the design or the reason for none, and the test or run
that covers it. A test named here runs in ``make test`` unless the row says otherwise, and "planned"
means the test is not in the suite yet.

======= ======== ======================================================= ============================================== =================================
case    severity failing case                                            fix                                            covered by
======= ======== ======================================================= ============================================== =================================
DR1     high     Two allocator rounds in one cycle need about 6 ns       One round in the one-cycle matching loop at    planned: synthesis timing report
                 against 2.778 ns.                                       360 MHz, VL choice in the registered request   of the allocator loop; the
                                                                         stages, unmatched requests retry next cycle.   permutation and uniform tests
DR2     high     Registered request stages grant one head twice or       Same-cycle bypass of the previous grants, next alloc unit test (back-to-back
                 overdraw one credit, or halve the rate if blocked.      pointers in a 1R1W array, two heads in flops.  grants, two inputs and one
                                                                                                                        credit); top-level permutation
DR3     medium   One VL of one-cell packets needs 188 cells of credit    Per-VL cap defaults to the reserve plus 188    planned: one-VL permutation with
                 around a 520 ns loop, not 104.                          cells.                                         a 187-cycle credit loop
DR4     medium   A full tx FIFO delays the token past 16 cycles.         Backlog between the read engine and the link   top-level token delay test
                                                                         capped in flits and bytes (see S6).
DR5     high     A link down before the start never gets a token, so     Inactive input channels count as having their  planned: link down before and
                 its dependent outputs wait forever.                     token; dead outputs count as sent; a link that during a reconfiguration
                                                                         comes up while ACTIVE stays out of service.
DR6     high     An empty-mask output sends its token before the start   Start token first on every port; a token of    reconf unit test; planned:
                 token, and the IDLE neighbour discards it.              epoch C + 1 arriving while IDLE starts the     top-level race test
                                                                         reconfiguration.
DR7     high     Packets routed by the new function and still queued at  Per-bank outstanding count per input channel;  planned: two reconfigurations
                 completion are not old in the next reconfiguration.     old means the current bank.                    back to back
DR8     high     A new multicast packet reserving an output blocks the   Reservations kept only while eligible on every alloc unit test
                 old packet its own token waits for.                     output of the copy set.
DR9     high     One switch reset with its links up loses flits and      Port enables cleared by reset; a link is up    top-level reset in mid-traffic
                 leaks credit.                                           only while both ends enable it.
DR10    medium   Padding a truncated packet needs writes the input       A packet ends at its last received flit; the   top-level early eop, late eop
                 cannot absorb.                                          charge is still returned in full.              and link-down tests
DR11    medium   A head-of-queue lifetime counting the token wait drops  The timer runs only during credit or           planned: reconfiguration near
                 packets in a long reconfiguration.                      arbitration waits.                             saturation with a lifetime set
S1      high     Two multicast heads each reserve an output the other    One switch-wide reservation holder, chosen     alloc unit test
                 needs, so neither is ever granted.                      round robin.
S2      high     An input link fails after the read engine has sent      The read engine closes the packet with one     ibuf unit test; top-level link
                 every received flit, so no tail is read and the         extra eop flit.                                down mid-packet
                 output hangs.
S3      high     A port that was down during a reconfiguration keeps     Every bank select follows the new current      planned: link repaired after a
                 routing with the old bank after repair.                 bank at the swap.                              reconfiguration
S4      high     A channel counts as processed after link-down while     rx sends a link-down marker down the header    planned: link down with a header
                 an old header is still on its way to the queues.        path; the channel is inactive only once it     in flight
                                                                         reaches the queues.
S5      medium   Shared-pool credit given to an idle VL is never         Sender-side pool accounting from advertised    planned: one VL after another
                 recovered, so another VL runs at a quarter of line      reserves and pool.                             VL has gone idle
                 rate.
S6      medium   A five-flit backlog cap throttles one-cell packets,     Cap of 9 flits or 640 bytes, whichever is      top-level permutation, uniform
                 while eight flits miss the token delay.                 reached first.                                 and token delay tests
======= ======== ======================================================= ============================================== =================================
