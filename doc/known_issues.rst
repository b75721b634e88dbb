Known issues
============

Each line is a failing test, a missed target or a feature not yet built, with its reason.

Features not yet built
----------------------

* Source-routed packets, overlapping reconfigurations tracked by epoch, congestion marking with an
  injection-throttle interface, partition-key enforcement and link-level retry are later work.
* Line and branch coverage, formal proofs, mutants and the layout are not run yet.
