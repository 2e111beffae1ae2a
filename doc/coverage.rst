Code coverage
=============

Coverage is measured on the RTL in rtl/ with Verilator's own instrumentation,
over every run of every unit test and of the top-level test. The target is
90% of the lines and 90% of the branches, for each unit and in total. A figure
below the target is reported as a miss and stays a miss until tests reach it.

Measurement
-----------

``make coverage`` calls scripts/coverage.py, which does the following:

1. It builds every test of dv/unit and dv/top as ``make test`` does, with the
   same flags, and adds ``--coverage-line --coverage-user``. The make target
   also passes ``--quick-build``, which compiles the C++ without
   optimization. Line coverage in
   Verilator counts statement blocks (``v_line`` points) and both arms of
   every ``if``, ``case`` item and ``?:`` (``v_branch`` points).
   ``--coverage-user`` adds every ``cover property`` of the testbenches and
   formal harnesses (``v_user`` points).
2. It runs every run of every runs.txt with its own data file, with the seeds
   and plusargs of ``make test``.
3. It merges the data files with ``verilator_coverage --write`` and writes an
   lcov file as well (build/coverage/merged.info), which genhtml can turn
   into annotated pages.
4. It counts the points of each file under rtl/, groups the files by unit
   (tce_eq_mac.sv belongs to eq, the FIFO, skid, RAM, SECDED and reset
   synchronizer wrappers to prims) and prints, for each unit and in total,
   the points hit and the percentage of line and branch points.

A point counts once for its line in the source file, however many instances
of the module reach it, and it counts as hit when any run reaches it,
including runs that fail. A unit whose design files have no points at all is
reported without data and fails the target, because the total would be
incomplete. The script lists the runs that failed. It
ends with ``PASS coverage`` when the total of both kinds reaches 90%, and
with ``FAIL coverage`` otherwise, and it exits non-zero on a miss.

To merge earlier data again without running, use
``python3 scripts/coverage.py --build build/coverage --report-only``. To add
the data of a few runs to an earlier measurement, name them and add
``--keep``. Without ``--quick-build`` the builds take several times longer
and the runs are faster.

Exclusions
----------

dv/coverage_exclusions.txt lists what is left out, one path (optionally with a
line range) a line, each with its reason. The report prints how many points
each exclusion removed.

.. list-table::
   :header-rows: 1

   * - Files
     - Reason
   * - rtl/macros/\*.sv
     - Simulation models of the PDK memory macros, which layout replaces with
       the hard macros
   * - rtl/tce_top.sv
     - Instances and continuous assignments only, which carry no line or
       branch points

Assertions are not instrumented by ``--coverage-line``, so the
``ifndef SYNTHESIS`` blocks that hold them add no points.

Cover points of the test plan
-----------------------------

The cover points of doc/verification.rst are counted from the logs of the
top-level runs and are not yet written as ``cover property`` statements, so
``--coverage-user`` does not measure them, and the report cannot say whether
they are reached. The user points reported today are the eleven
``cover property`` statements of the formal harnesses, reached in the runs of
dv/unit/formal_sva.

Results
-------

The figures below are older than the RTL. They were measured before
tce_dft and tce_fsmooth joined the design, and most units have changed
since (tce_finterp had 43 line points then), so they do not describe the
RTL in rtl/ today. No coverage figure of the current RTL exists.

The figures come from three invocations of scripts/coverage.py on the
shared build machine, merged with ``--keep``, because the first one, a full
``make coverage``, ran for 3,854 s and its builds of the ingress and
top-level tests ran past the build time-out of that version of the script.
The ingress runs were added by a second invocation, and the 39 top-level runs
by a third with ``--quick-build`` (737 s). The working tree changed between
the invocations as other units were edited, so the figures describe the RTL
of that afternoon rather than one commit. In the first invocation the six
LS runs failed on the LS unit as it was then, and in the third evm_timing
failed, as it does in ``make test``. Their points are counted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Result
   * - dma
     - 100.0% (62/62)
     - 100.0% (160/160)
     - met
   * - eq
     - 93.3% (486/521)
     - 94.7% (286/302)
     - met
   * - finterp
     - 93.0% (40/43)
     - 98.1% (53/54)
     - met
   * - ingress
     - 98.8% (85/86)
     - 98.1% (210/214)
     - met
   * - job
     - 95.1% (250/263)
     - 94.5% (257/272)
     - met
   * - ls
     - 99.4% (176/177)
     - 100.0% (224/224)
     - met
   * - prims
     - 90.2% (37/41)
     - 91.7% (44/48)
     - met
   * - ras
     - 100.0% (40/40)
     - 94.4% (68/72)
     - met
   * - ring
     - 100.0% (24/24)
     - 92.3% (48/52)
     - met
   * - solve
     - 100.0% (133/133)
     - 94.3% (215/228)
     - met
   * - stats
     - 83.8% (186/222)
     - 93.0% (253/272)
     - miss (lines)
   * - total
     - 94.2% (1519/1612)
     - 95.8% (1818/1898)
     - met

The statistics unit missed the line target. The 11 user cover points were all
hit. tce_dft and tce_fsmooth have no figures, because they were not yet in
the design. A full ``make coverage`` took over an hour on the shared machine,
almost all of it in the C++ builds of the instrumented tests.

A rerun of ``make coverage`` (``--parallel 3``) on commit 61d1074 was started
and stopped after 44 minutes, when 5 of the 21 instrumented builds were done
(dma, dft, eq_layout, formal_sva and fsmooth) and no run had started. The
machine allows three Verilator builds at a time across all users, and the
run shared them with the CI run measured in doc/verification.rst and with
other builds. The figures above are therefore still those of the older tree,
and no figure was measured on 61d1074.

Coverage in CI
--------------

``make coverage`` is not part of ``.ci/run``. It builds every test a second
time with instrumentation, and ``.ci/run`` does not yet meet its time aim
without it (doc/verification.rst).

The cheaper way is to instrument the builds of ``make test`` itself
(``--coverage-line --coverage-user``) and write one data file a run, so that
coverage needs no builds of its own. The cost is then the slower build and
run of every test, and the merge and report. On tb_ingress, built with
``--unroll-stmts 1000`` and ``-O1``, instrumentation took the C++ from 12.1 to
13.4 MB, and ingress_default0 took 3.8 to 4.3 s of CPU time in three runs
against 5.2 to 5.9 s without it, so it did not slow that run. The top-level
runs, 5,129 of the 5,593 s of run time of ``make test`` in the CI run at
99247d5, were not measured with instrumentation, so the cost for the whole of
``make test`` is not known, and coverage stays out of CI until it is.
