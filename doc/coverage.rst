Coverage
========

Coverage is measured in Verilator on the same testbenches that ``make test`` runs in the
simulator. ``make coverage`` builds every testbench of the regression list once with line, branch
and user coverage (toggle coverage off), runs every test of the list that is not a listed known
failure with its own seed and plusargs, four at a time, and merges the results with
``verilator_coverage``. The figures count the files in ``rtl/`` only. The merged data, the
annotated sources and a text report are left in ``build/coverage``.

The target is 90% of the lines and 90% of the branches of ``rtl/``, in total and in every file
that holds line or branch points, and a hit on every cover point of the Coverage test plan.
``make coverage`` fails when a build or a test fails, when either total or a figure of one file is
below 90%, when a planned cover point was never hit, or when an exclusion matches nothing.

What is counted
---------------

A line counts as covered when a Verilator line point that spans it was hit in any instance of any
build. The branches are the arms of every ``if`` and ``?:`` and the items of every ``case``. Verilator
itself reports case items as lines, and we count them as branches as well, because each is a
decision outcome. Instances and builds are merged by source line, so a line of ``gd_rx`` counts
once however many ports the build has.

The full-size top-level builds (``dv/tb/tb_full.f``, and ``dv/tb/tb_full_macros.f`` with the SRAM
macros) are left out of ``make coverage`` because their C++ compile takes several minutes, so the
top level is measured at the small and network sizes. The full-size allocator and request-stage
testbenches (``dv/unit/alloc/tb_alloc.f``, ``dv/unit/voq/tb_voq_req.f``) and the network build with
the SRAM macros (``dv/tb/tb_net_macros.f``) are left out too. Their builds took 2,287, 1,227 and
1,420 s in a full run of ``make ci``, and the runs of commit 600091e reached every line, branch and
cover point without them that they reached with them. Their tests still run in ``make test``. The
other unit testbenches run at every size the list gives them. ``make coverage COV_SKIP=`` takes
every build.

Cover points
------------

The cover points are cover properties. Those of the RTL are written with ``GD_COVER``. The rest
are in three modules in ``dv/coverage`` that are bound into ``gd_switch``, ``gd_reconf`` and
``gd_csr`` in coverage builds only. The simulator builds and the shipped file lists never see
them. Their counts are read from the coverage data, because ``get_coverage()`` returns zero in
Verilator.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the file, the lines (or one branch
outcome of a line, such as ``59:else``, or a pattern) and a written reason. There are three kinds:

* ``default`` items of a case whose selector can hold only values that have their own items;
* decisions that are constant in every build (the AXI alias check with a 16-bit address, the
  pairing of an odd last VL when every build has an even VL count, and the saturation of the
  32-bit watchdog counter);
* the arms of two small functions in ``gd_tx_credit`` that end in ``return``. Verilator 5.052
  never counts such an arm, which we checked on a small case, so those lines cannot be measured.

Results
-------

The figures below were measured by ``make coverage`` on the regression list as it stood with 129
tests chosen: every unit testbench at each of its sizes, the loopback testbench, the formal
harness, and the top-level tests at the small and network sizes, with and without the SRAM macros.
It ran two builds or tests at a time instead of four and took 45 minutes on a shared, heavily
loaded machine, nearly all of it in the C++ compile of the four top-level builds.

========= ============= ======== ============= ========
unit      lines         %        branches      %
========= ============= ======== ============= ========
alloc     262 of 262    100.0    121 of 122    99.2
csr       224 of 224    100.0    152 of 152    100.0
drop      35 of 37      94.6     28 of 28      100.0
ibuf      152 of 153    99.3     147 of 150    98.0
ram       32 of 32      100.0    20 of 20      100.0
reconf    67 of 67      100.0    30 of 30      100.0
route     52 of 52      100.0    59 of 60      98.3
rst_sync  1 of 1        100.0    2 of 2        100.0
rx        81 of 81      100.0    45 of 45      100.0
tx        161 of 163    98.8     117 of 121    96.7
voq       90 of 90      100.0    58 of 58      100.0
xbar      46 of 46      100.0    8 of 8        100.0
total     1220 of 1225  99.6     793 of 802    98.9
========= ============= ======== ============= ========

Every test passed, every planned cover point was hit, and both totals and every file meet the
target. The lowest files are ``gd_drop`` (94.6% of lines), ``gd_ibuf_store`` (94.4% of branches)
and ``gd_tx`` (95.1% of branches). The packages and the structural file ``gd_reconf`` hold no
line or branch point.

Without the receive tests (``top_rx_*``), the small build's runs reached 39 of rx's 45 branches.
The six missed were a link that falls while a late-eop packet is skipped, a token header without
eop outside a packet and inside one, a data header while a packet is open, a data header after a
packet whose length was reached without eop, and a stray flit without ``sop``.

Allocator and voq at the pipelined allocator
--------------------------------------------

The pipelined allocator (with ``gd_alloc_round``) and the voq with three entries per queue in
flops were measured by ``dv/coverage/run_coverage.py`` on a list of their own unit tests alone
(``alloc_small``, ``alloc_vl_small``, ``voq_small`` and ``voq_full``), all four passing. The
top-level tests would add to these figures, which are therefore a lower bound.

=========================  ============  ======  ============  ======
file                       lines         %       branches      %
=========================  ============  ======  ============  ======
``gd_alloc.sv``            105 of 106    99.1    39 of 41      95.1
``gd_alloc_elig.sv``       26 of 26      100.0   6 of 6        100.0
``gd_alloc_hold.sv``       40 of 40      100.0   14 of 14      100.0
``gd_alloc_match.sv``      65 of 65      100.0   26 of 26      100.0
``gd_alloc_mcres.sv``      10 of 10      100.0   12 of 12      100.0
``gd_alloc_req.sv``        36 of 36      100.0   14 of 14      100.0
``gd_alloc_round.sv``      8 of 8        100.0   4 of 4        100.0
``gd_alloc_rr.sv``         3 of 3        100.0   2 of 2        100.0
``gd_alloc_vlarb.sv``      20 of 20      100.0   24 of 26      92.3
``gd_voq.sv``              91 of 93      97.8    57 of 58      98.3
=========================  ============  ======  ============  ======

Every file meets 90% on the unit tests alone. The lines missed are the ``default`` item of the
grant kind case in ``gd_alloc`` and the down-marker register of voq (``mark_down``), which only
the top-level reconfiguration tests drive. ``voq_small`` and ``voq_full`` hit
``c_marker_waits_for_cell``, which no top-level test reaches, and ``voq_small`` hits
``c_pop_same_queue_back_to_back``. ``c_pop_and_push_same_queue`` needs the top-level tests.

A full ``make coverage`` was started on this RTL and did not finish. The C++ compiles of the
small and network top-level builds were killed for lack of memory on a shared machine, so the
switch-wide figures above and the exclusions were not measured again on it.
