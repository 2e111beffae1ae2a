Code coverage
=============

Coverage is measured on the RTL in rtl/ with Verilator's own instrumentation.
The target is 90% of the lines and 90% of the branches, for every unit and in
total. Verilator counts statement blocks as line points (``v_line``) and both
arms of every ``if``, ``case`` item and ``?:`` as branch points
(``v_branch``). ``--coverage-user`` adds every ``cover property`` of the
testbenches and formal harnesses (``v_user`` points).

Running it
----------

``make coverage`` builds each top-level test (dv/top, dv/top_reduced and
dv/top_layout) once with instrumentation and runs every run of its runs.txt
on that build, with the seeds and plusargs of ``make test``. It adds the unit
tests named in ``UNIT_TESTS`` of scripts/coverage.py, which are those that
reach design lines that no top-level run reaches. ``make coverage-all`` adds
every other unit test, so that you can check that choice. Its report lists,
for each unit test, the points that only it reaches.

The builds use the flags of ``make test`` with ``--coverage-line
--coverage-user``. The C++ of the constructors and initial code is compiled
at -O0 and the rest at -O1, because with instrumentation the constructors
register every point of every instance, and one such file of the top level
did not finish in 20 minutes at -O1 on the loaded machine. The top-level
tests are built one at a time, beside the unit tests one at a time, and a
build starts only with 4 GB of memory available. Runs start as soon as their
build is done, six at a time (``COVERAGE_JOBS``), the longest of the last
measurement first. The C++ goes through ccache when it is installed.

A point counts once for its source line, however many instances reach it,
and it counts as hit when any run reaches it, including runs that fail. The
report prints, for each unit and in total, the points hit and the percentage
of line and branch points, the points that each exclusion removed, and the
user cover points. For each unit below the target it lists the lines of its
holes, file by file, and build/coverage/holes.txt holds every hole. The data
is merged into build/coverage/merged.dat and an lcov file
(build/coverage/merged.info), which genhtml can turn into annotated pages.

The report ends with one check for each unit (``coverage_<unit>``) and one
for the total, and the line ``N passed, N failed``. A unit below the target,
or a unit whose design files have no points at all, fails its check. A check
listed in dv/known_failures.txt with its reason and holes is reported as a
known failure and is not counted as failed, in the same way as the runs of
``make test``.

You can merge the data again without running, with ``python3
scripts/coverage.py --report-only``, and resume a stopped measurement of the
same tree with ``--keep``, which reuses its builds and the data of its
finished runs.

Exclusions
----------

dv/coverage_exclusions.txt lists what is left out, one path (optionally with a
line range) a line, each with its reason.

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

The cover points of doc/verification.rst are reached by construction and are
counted from the logs of the top-level runs. They are not written as ``cover
property`` statements, so ``--coverage-user`` does not measure them. The user
points reported are the eleven ``cover property`` statements of the formal
harnesses, reached in the runs of dv/unit/formal_sva.

Results
-------

The figures below are of the RTL of commit 4d40f11. tce_stats_cov and
tce_stats_doppler changed after it, so the stats row does not describe
those two files as they are now. They come from ``make coverage-all`` on the
shared 8-core machine while syntheses and a layout run held most of its
memory. The memory guard killed the instrumented builds of dv/top_reduced,
dv/top_layout and dv/unit/fsmooth. The fsmooth unit test was built and run
again in a separate invocation of scripts/coverage.py, and its data merged
with ``--report-only``. The 28 runs of the reduced and layout builds were not
measured, so lines that only those builds elaborate are not in the figures.
The 169 runs of dv/top and the runs of every unit test are. Four top-level
runs failed as they do in ``make test`` (evm_timing_one_pilot,
adaptive_model, faded_adaptive_target3 and evm_weak_user_weak), and their
points are counted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - dft
     - 95.4% (125/131)
     - 99.2% (240/242)
   * - dma
     - 100.0% (62/62)
     - 100.0% (160/160)
   * - eq
     - 96.4% (502/521)
     - 97.8% (309/316)
   * - finterp
     - 97.9% (191/195)
     - 98.2% (269/274)
   * - fsmooth
     - 96.9% (251/259)
     - 97.6% (322/330)
   * - ingress
     - 99.1% (116/117)
     - 97.3% (220/226)
   * - job
     - 94.5% (274/290)
     - 92.1% (291/316)
   * - ls
     - 99.6% (266/267)
     - 98.9% (275/278)
   * - prims
     - 91.5% (43/47)
     - 92.3% (48/52)
   * - ras
     - 100.0% (40/40)
     - 97.4% (76/78)
   * - report
     - 100.0% (64/64)
     - 100.0% (70/70)
   * - ring
     - 96.4% (54/56)
     - 94.6% (106/112)
   * - solve
     - 94.4% (336/356)
     - 92.7% (330/356)
   * - stats
     - 95.2% (418/439)
     - 96.0% (505/526)
   * - total
     - 96.4% (2742/2844)
     - 96.6% (3221/3336)

Every unit meets the target, so no unit has holes below it. The lowest are
the lines of prims (tce_fifo and the RAM wrappers), and the branches of job
and solve. build/coverage/holes.txt lists every hole. The 11 user cover
points were all hit, and the two exclusions removed 34 points.

Without any unit test, the top-level runs reach 95.5% of the lines and 95.9%
of the branches, but job (87.2% of lines, 88.9% of branches) and ras (89.7%
of branches) fall below the target, and every unit test but those of ring and
solve_model reaches points that no top-level run reaches. ``make coverage``
therefore keeps the nine unit tests that add five points or more. On the same
data (``python3 scripts/coverage.py --report-only``) it gives 96.3% of the
lines and 96.3% of the branches, with every unit above the target.

Time
----

The measurement took about 83 minutes of wall-clock time with the load
average between 27 and 36. It ran 20 minutes with four runs at once, and was
then resumed with ``--keep`` and eight at once for 3,763 s. The instrumented
build of dv/top took 729 s. The 152 top-level runs of the second part took
24,050 s of wall-clock time in all, the longest (dft_noise) 776 s. The unit
builds took 14 to 1,087 s each (tb_job the longest).

Coverage in CI
--------------

``make coverage`` is not part of ``.ci/run``, because it could not be shown to
finish in about 25 minutes on this machine. The top-level build and runs alone
took over an hour of the measurement above. A time on a machine with no
other load was not measured. The unit checks and the summary line of the
report follow ``make test``, so that ``.ci/run`` can count them with its
other steps once the time allows.
