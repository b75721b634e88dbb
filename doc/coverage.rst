Coverage
========

Coverage is measured in Verilator on the same testbenches that ``make test`` runs in the
simulator, because the simulator counts no line or branch coverage. ``make coverage`` runs
``dv/coverage/run_coverage.py``, which builds every testbench of the regression list once with
line, branch and user coverage (toggle coverage off), runs every test of the list that is not a
listed known failure with its own seed and plusargs, and merges the results with
``verilator_coverage``. The merged data, the annotated sources and a text report are left in
``build/coverage``.

The target is 90% of the lines and 90% of the branches of ``rtl/``, in total and in every file
that holds line or branch points, and a hit on every cover point of the Coverage test plan.
``make coverage`` fails when a build or a test fails, when either total or the figure of one file
is below 90%, when a planned cover point was never hit and is not listed in
``dv/coverage/known_gaps.txt``, or when an exclusion matches nothing. The totals are in the
README's results table.

What is counted
---------------

Only the files in ``rtl/`` are counted. A line is covered when a Verilator line point that spans
it was hit in any instance of any build. The branches are the arms of every ``if`` and ``?:`` and
the items of every ``case``. Verilator reports case items as lines, and we count them as branches
as well, because each is a decision outcome. Instances and builds are merged by source line, so a
line of ``gd_rx`` counts once however many ports the build has.

The cover points are cover properties. Those of the RTL are written with ``GD_COVER``. The rest
sit in three modules in ``dv/coverage`` that are bound into ``gd_switch``, ``gd_reconf`` and
``gd_csr`` in coverage builds only, so the simulator builds and the shipped file lists never see
them. Their counts are read from the coverage data, because ``get_coverage()`` returns zero in
Verilator. The Coverage test plan lists every point with the tests that hit it.

What is left out
----------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - left out
     - reason
   * - full-size top-level builds (``dv/tb/tb_full.f``, ``dv/tb/tb_full_macros.f``)
     - their C++ compile takes several minutes each, and the top level is measured at the small
       and network sizes
   * - full-size allocator and request stage testbenches (``dv/unit/alloc/tb_alloc.f``,
       ``dv/unit/voq/tb_voq_req.f``) and the network build with SRAM macros
       (``dv/tb/tb_net_macros.f``)
     - the same, and when they were last measured they reached no line, branch or cover point
       that the other builds missed
   * - ``a_starve_clear_after_pop`` in drop
     - compiled out under Verilator, which reports it failed where the register meets it, as on
       a small case of the same shape (see the known issues)

The tests of the skipped builds still run in ``make test``, and ``make coverage COV_SKIP=`` takes
every build. The other unit testbenches run at every size the list gives them.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the file, the lines (or one
branch outcome of a line, such as ``59:else``, or a pattern) and a written reason. There are three
kinds:

* ``default`` items of a case whose selector can hold only values that have their own items;
* decisions that are constant in every build (the AXI alias check with a 16-bit address, and the
  pairing of an odd last VL when every build has an even VL count);
* the arms of two small functions in ``gd_tx_credit`` that end in ``return``. Verilator 5.052
  never counts such an arm, which we checked on a small case, so those lines cannot be measured.
