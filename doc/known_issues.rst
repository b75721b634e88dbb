Known issues
============

Each line is a failing test, a missed target or a feature not yet built, with its reason. The tests
named here stay in ``make test`` and are marked as known failures in the test list, so they run but
do not fail the suite.

Failing tests
-------------

* ``top_perm58_small``, ``top_perm58_net`` and ``top_reconf_full``: a one-cell read cannot yet
  give way to a write, so back-to-back one-cell reads from one buffer bank, while the other bank is
  full, make arriving flits overflow the two-entry skid. The lost flits show up as OVERRUN and as
  reordered packets.
* ``top_link_down_small``: a link that goes down in the middle of a packet is not counted as
  LINK_TRUNC in one case.
* ``top_link_down_full`` and ``top_reconf_link_down_full``: multicast packets whose copy set holds
  an output that has gone down stay queued, and at full size the reconfiguration then does not
  finish.

Missed targets
--------------

* Uniform random traffic at 90% of 200 Gb/s accepts 0.716 of the offered load at full size
  (``top_uniform90_full``) and 0.866 at the small build, against at least 0.99. The reads of a
  packet are paced at link rate by the output backlog cap, so inputs and outputs are each held for
  about 90% of the time, which one matching round per cycle cannot fill.
* The permutation of 58-byte packets reaches 0.989 packets per port per cycle at full size
  (``top_perm58_full``), against one.

Features not yet built
----------------------

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.
