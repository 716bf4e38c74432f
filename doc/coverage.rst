Coverage
========

``make coverage`` measures the line and branch coverage of the RTL in
``rtl/`` over the unit testbenches and the top-level regression, merged into
one figure per unit and one for the block. Every simulator it reads is built
with ``--assert``, as in ``make test``. The target also checks the cover
points of the test plan. It fails when the block is below 90% of its lines or
of its branches, when a required cover point has no hit, and when anything it
needs cannot be built, run or read.

Collecting the data
-------------------

We build the simulators with Verilator ``--coverage-line`` and
``dv/coverage/coverage.vlt``, which turns coverage off for the testbenches,
the model, the PDK's SRAM models and Verilator's own ``std`` package. Only
files in ``rtl/`` carry points, so the instrumentation costs run time in the
design alone.

The two kinds of simulator are treated differently:

- The top-level simulator (``build/tb/obj/Vstn_tb_top``) is always built with
  coverage. Each run of ``make test-top`` writes its own file next to its log
  (``build/tb/logs/<test>_<seed>.cov.dat``), and ``make coverage`` merges those
  files as ``test-top`` left them, so the regression is built and run once
  for both targets. The mutant runner never builds this simulator.
- The unit simulators are built twice, plain for ``make test`` and with
  coverage for ``make coverage`` in ``build/coverage/sim/<unit>``. The mutant
  runner rebuilds the simulator of a unit test for every row, and that build
  is most of a row's time, so a plain build keeps the rows as fast as before.

In CI, ``make lint test elab coverage formal mutants`` therefore runs the
regression once and the unit tests twice. We measured the cost of coverage on
a loaded machine, as CPU time, because wall time there meant little:

=============================================== ========== ========== =====
build or run                                    plain      coverage   more
=============================================== ========== ========== =====
top-level simulator (``make tb-build``)         236 s      294 s      25%
unit simulator of ``make test-siso``            72 s       85 s       18%
top-level run ``random`` seed 1, by hand        5.6 s      5.9 s      5%
=============================================== ========== ========== =====

The 50 runs of the regression took 264 s of CPU time in all, so its build is
most of its cost, and building it once saves about that build and those runs
in ``make coverage``. The unit tests cost more, mostly in their builds.
Building them with coverage in ``make test`` as well would have saved their
second build and run in CI, but would have made every mutant row about a
fifth slower, closer to the runner's time limit of 600 s on a loaded machine.
Both targets keep ``--assert``, and ``make test`` still fails on any failed
test.

Each unit and top-level run names its coverage file with
``+verilator+coverage+file+``. The option does nothing in a plain build. A
run of the top-level simulator without it, by hand or from ``make energy``,
writes ``coverage.dat`` in its working folder. A run that stops on an
assertion writes no file, which only concerns the negative
runs that expect the assertion. ``make coverage`` fails if a regression run
left no file, unless that run is listed in
``dv/tests/cases/known_issues.list``, and it fails with the first unit test
that fails.

Lines and branches
------------------

Verilator 5.052 writes one point for each statement block and for each
outcome of a decision, and gives each point an arm (``o=`` in the data) and a
kind (``t=``). Its kinds are not a usable branch figure, because it files the
arms of an ``if`` / ``else if`` chain, and every ``case`` item, as line
points, and only a lone ``if`` and the two arms of ``?:`` as branch points.
We therefore count by arm:

============================= ================= ==============================
arm                           counts as         where Verilator places it
============================= ================= ==============================
``block``                     line              procedural block, first line
``if``, ``else``, ``elsif``   line and branch   the ``if``, also for an
                                                implicit ``else``
``case``                      line and branch   each item, ``default``
                                                included
``cond_then``, ``cond_else``  branch            the ``?:``
============================= ================= ==============================

So the line figure counts every block of statements that can run, and the
branch figure every outcome of an ``if``, ``case`` or ``?:``. The report also
prints the totals by Verilator's own kinds, which ``verilator_coverage``
prints in its summary, so the two can be compared.

A point is hit when its count is above zero. Points are summed over
instances, parameter sets and testbenches by source position (file, line,
column and arm), so a line of ``stn_siso`` counts once however many engines
and testbenches run it. Code in a generate branch that no build elaborates
has no point and is not counted. The macro tiling of the RAM wrappers counts
only because ``make test-prim`` elaborates it with ``SYNTHESIS`` defined.
The data holds no point from a package, so ``rtl/pkg`` and the functions
of the unit packages are not measured.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion a line: a file or a file
pattern, then the lines, then the reason. The lines are one line number, a
range (``120-134``), a regular expression between slashes matched against the
source text, ``sim-only`` for the lines between ```ifndef SYNTHESIS`` and its
```else`` or ```endif``, or ``returns`` for the ``if``, ``else`` and ``case``
arms that hold a ``return``. The lines may be followed by ``:<arm>`` to take
one arm only. The target fails on an exclusion that matches no point, on an
exclusion other than ``sim-only`` whose points were hit (it claims points
that cannot count), and on a file whose points are all excluded, so no module
or unit can be excluded whole.

``returns`` is needed because Verilator 5.052 never counts an ``if`` or
``case`` arm that leaves a function by ``return``, although the arm runs. A
small function showed it: its ``return`` arm ran five times and counted zero,
also with a statement ahead of the ``return``, while a ``?:`` in a ``return``
counted as usual. These arms are excluded, so they are not measured at all.
Writing the result to a variable instead of returning from the arm would make
them count.

A unit below 90% of lines or branches is named in the report with its reason
from ``dv/coverage/unit_notes.txt`` (one line each, the unit and the reason).
A unit below 90% with no line there fails the target.

Cover points
------------

The top-level testbench counts its own cover points and prints
``COVER <name> <count>`` at the end of each run, because ``get_coverage()``
returns 0 in Verilator. ``dv/tb/run_list.sh`` adds the counts of all runs into
``build/tb/cover.txt``. The required points are listed in
``dv/tests/cases/cover_points.list``, one a line as ``<name> <tests>``, where
the tests are the regression tests that hit the point. A point known to miss
is listed in ``dv/tests/cases/known_issues.list`` as
``cover <name> <reason>``. The target fails on a required point with no hit
that is not listed that way, on a missing list, on a line it cannot read, and
on a test name that is not in ``dv/tests/cases/regression.list``. The unit
testbench of ``stn_esd`` checks its own cover points in ``make test-esd``.

Outputs
-------

=================================== ==========================================
file                                contents
=================================== ==========================================
``build/coverage/report.txt``       table per unit, exclusions, units below
                                    90%, cover points, verdict
``build/coverage/missed.txt``       every point with no hit, as
                                    ``file:line kind arm``
``build/coverage/annotated/``       the RTL annotated by
                                    ``verilator_coverage --annotate``
``build/coverage/merged.dat``       all runs merged by ``verilator_coverage``
=================================== ==========================================

Results
-------

``make coverage`` passed on the RTL of this note with the regression of 50
runs and the unit tests (81 coverage files). The figures are from
``build/coverage/report.txt``:

======== ================= ======== ================= ========
unit     lines             %        branches          %
======== ================= ======== ================= ========
csr      145 / 145         100.0    125 / 125         100.0
dma      141 / 141         100.0    116 / 116         100.0
enc      164 / 164         100.0    150 / 150         100.0
esd      83 / 83           100.0    77 / 77           100.0
llrmem   35 / 35           100.0    37 / 37           100.0
prim     39 / 39           100.0    33 / 33           100.0
qpp      124 / 124         100.0    132 / 132         100.0
ratedm   288 / 288         100.0    270 / 270         100.0
sched    288 / 291         99.0     253 / 259         97.7
siso     110 / 110         100.0    106 / 106         100.0
stop     134 / 135         99.3     130 / 131         99.2
total    1551 / 1555       99.7     1429 / 1436       99.5
======== ================= ======== ================= ========

The exclusions removed 115 line and 93 branch points, most of them the
assertion support code (74 points, 73 of them hit) and the arms that return
(29 points). No unit is below 90%. We read the RTL around each of the seven
points that no test reaches and found nothing that rules them out, so they
are left in as test gaps:

==================================== =========================================
point                                what no test does
==================================== =========================================
``stn_sched.sv`` 412, ``else``       hold a report while the completion port
                                     is not ready
``stn_sched_encode.sv`` 66, ``else`` hold an encode report for a report of
                                     another stage or the completion port
``stn_sched_load.sv`` 106, ``else``  hold the report of a failed load the
                                     same way
``stn_sched_decode.sv`` 235, ``?:``  end a job (stop verdict) in the one
                                     cycle of ``DEC_START``
``stn_sched_load.sv`` 156, ``?:``    drive the learned load margin to its
                                     maximum
``stn_sched_stats.sv`` 48, ``?:``    saturate an SRAM access counter
``stn_stop.sv`` 453, ``if``          end a half-iteration in the cycle of a
                                     verdict that does not stop, with both
                                     queue entries full
==================================== =========================================

The cover-point check of that run read the 64 points of the test plan's
table, written out as a list, and every point had hits.

The run took 30 minutes of wall time and 34 minutes of CPU time from empty
build folders, on a machine with a load average above 40 from other work, so
the wall time says little about CI. The regression runs took 4.4 minutes of
that CPU time, and the rest went to the builds and the unit runs.

What is not measured
--------------------

- Expression and toggle coverage. Continuous assignments have no point
  unless they hold a ``?:``.
- The ``return`` arms of module functions (29 points) and every package
  function, including the generated prime table of ``stn_qpp``.
- Code in generate branches that no build elaborates.
- The negative runs of the unit tests, which stop on their assertion and
  write no data.
