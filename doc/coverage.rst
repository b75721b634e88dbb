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
top level is measured at the small and network sizes.
The unit testbenches run at every size the list gives them. ``make coverage COV_SKIP=`` takes the
full-size top-level tests as well.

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

The figures below were measured by ``make coverage`` on the regression list as it stood with 43
tests chosen: every unit testbench at each of its sizes, the loopback testbench, and the top-level
tests at the small and network sizes. The run took 29 minutes on a shared, heavily loaded machine,
nearly all of it in the C++ compile of the two top-level builds.

========= ============= ======== ============= ========
unit      lines         %        branches      %
========= ============= ======== ============= ========
alloc     246 of 246    100.0    119 of 120    99.2
csr       224 of 224    100.0    152 of 152    100.0
drop      29 of 35      82.9     20 of 24      83.3
ibuf      128 of 129    99.2     123 of 126    97.6
ram       2 of 2        100.0    8 of 8        100.0
reconf    66 of 66      100.0    29 of 29      100.0
route     43 of 52      82.7     51 of 60      85.0
rst_sync  1 of 1        100.0    2 of 2        100.0
rx        67 of 68      98.5     37 of 42      88.1
tx        117 of 119    98.3     77 of 79      97.5
voq       89 of 89      100.0    52 of 56      92.9
xbar      44 of 44      100.0    8 of 8        100.0
total     1056 of 1075  98.2     678 of 706    96.0
========= ============= ======== ============= ========

Both totals meet the target. The run still failed, for two reasons. One test failed in Verilator
(``top_token_delay_net``, a token delay of 31 cycles against the specification's 16), and 11 of
the 54 planned cover points were never hit. The unhit points are HOQ, TOKEN_EPOCH, LATE_OLD,
EPOCH_MISMATCH and OVERRUN drops, head-of-queue discards in ``gd_drop`` (``c_head_hoq``,
``c_merge_held``), the adaptive group choice, a table access waiting for the initialization
sweep, a start by a reconfiguration token, and a route result that arrives before its head cell.

The packages and the two structural files (``gd_switch`` and ``gd_reconf``) hold no line or
branch point. The RAM tile wrappers (``gd_ram_sp_tiles`` and ``gd_ram_1r1w_tiles``) were in no
build of this run, because the macro builds joined the list after it. ``make coverage`` now fails
when a file of ``rtl/`` is in no measured build.

Three units are under 90% on their own. In ``gd_drop`` no head of queue is ever marked, because
every FAULTY and DEAD_OUT drop in the suite happens at arrival. In ``gd_route`` the indirect table
read-back, the adaptive choice and the check of an invalid port in a written entry are not
exercised at the top level. In ``gd_rx`` the branches missed are a token with a bad epoch or VL,
a stray flit without ``sop`` and a link-down while a late-eop packet is skipped.
