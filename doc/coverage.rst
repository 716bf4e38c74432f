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

The regression, then 50 runs, took 264 s of CPU time in all, so its build is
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
small function showed it. Its ``return`` arm ran five times and counted zero,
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
on a test name that is not in ``dv/tests/cases/regression.list``.

The unit testbenches of ``stn_esd``, ``stn_sched`` and ``stn_stop`` check
their own cover points in ``make test-esd``, ``make test-sched`` and ``make
test-stop``. A required point with no hit fails that test, and so fails
``make coverage``, which reruns every unit test. The scheduler testbench
prints its points as ``COVER <name> <count>`` lines, and these are the points
that keep the scheduler's rare cases reached:

============================== ===============================================
point                          case
============================== ===============================================
``report_held_load``           the report of a failed load waits a cycle
                               behind the output stage's report
``report_held_encode``         an encode report waits behind the report of a
                               job refused at dispatch
``abort_at_start``             a stop verdict arrives in the cycle after the
                               next half-iteration got its buffer, so that
                               half-iteration never starts
``margin_held_at_max``         a load ends later than its estimate while the
                               learned load margin is already 7/16
``margin_held_at_zero``        a load ends more than 1/16 before its estimate
                               while the margin is already 0
``access_counter_saturated``   a job total of an access counter passes
                               0xFFFFFFFF
============================== ===============================================

The first three need two events in one cycle. The testbench runs them as
trials with every AXI4 ready and valid high, holds a write response, the read
data of a load or the write channel, and releases it at a chosen cycle. Each
trial measures how far apart the two events fell and moves the release by that
much, so the second trial meets the cycle on seeds 1 and 2.

The margin cases follow the margin load by load from the rule in the
scheduler note, section "Load timing", and check it against the unit's
register. Loads with a read beat once in about 25 cycles raise it to 7. A
load whose walk repeats once (K = 1,024, E = 6,158 with ``SB_WRITE``) is
estimated with E counted twice but reads only Ncb more bytes, so at full bus
speed it ends well before its estimate and brings the margin back to 0. A
single walk takes about its estimate even at full bus speed (K = 2,048 loads
in 1,082 cycles against 1,104 in the trials above), so we found no other way
to end a load more than 1/16 early at a margin of 0.

No job comes near 2^32 accesses of one class (K = 6,144 at 16 half-iterations
reads 147,456 LLR words), so the testbench preloads the job totals of
``stn_sched_stats`` once the decode stage has cleared them. The expected
counts come from the interface note, section "Access counters", and the same
job is first run without the preload. The preloads make the job's counts pass
0xFFFFFFFF, end exactly on it and end one below it, and leave a full counter
full. The hard-decision counter passes it during the output reads.

The stop testbench requires, among its other cases, a half-iteration that
ends in the cycle of a verdict that does not stop.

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

``make coverage`` passed inside an earlier ``.ci/run`` (the last one is in the
test plan, section "CI run"), with the regression of 118 runs and the unit
tests (149 coverage files). The figures are from ``build/coverage/report.txt``:

======== ================= ======== ================= ========
unit     lines             %        branches          %
======== ================= ======== ================= ========
csr      145 / 145         100.0    125 / 125         100.0
dma      146 / 146         100.0    119 / 119         100.0
enc      170 / 170         100.0    155 / 155         100.0
esd      87 / 87           100.0    81 / 81           100.0
llrmem   35 / 35           100.0    37 / 37           100.0
prim     39 / 39           100.0    33 / 33           100.0
qpp      124 / 124         100.0    132 / 132         100.0
ratedm   291 / 291         100.0    272 / 272         100.0
sched    292 / 292         100.0    258 / 258         100.0
siso     133 / 133         100.0    118 / 118         100.0
stop     137 / 137         100.0    133 / 133         100.0
top      3 / 3             100.0    2 / 2             100.0
total    1602 / 1602       100.0    1465 / 1465       100.0
======== ================= ======== ================= ========

The exclusions removed 175 line and 138 branch points, most of them the
assertion support code (135 points, 133 of them hit) and the arms that return
(30 points). No unit is below 90%, and every counted point was hit.

The registered memory ports of ``stn_siso`` add 20 line and 10 branch
points, and every one was hit. The RTL changes before them added 20 line and
14 branch points,
among them the first points of ``stn_top`` (the register that marks an
engine's open clock gate for the access counters), the registered access
strobes of ``stn_siso``, the reset of the job fields of ``stn_enc`` and the
job-counter updates that moved into reset blocks in ``stn_stop_crc`` and
``stn_enc_pack``. Every one was hit, so none needed a new test or an
exclusion. A reset that shares the ``if`` of a start (in ``stn_enc_trellis``
and the load cycle counter of ``stn_sched_load``) adds no point, because
conditions are not measured.

Seven points in ``stn_sched`` and ``stn_stop`` had no test before the cases
of section "Cover points". Five are now reached by ``make test-sched``, and
two are excluded because the interface rules of the unit's peers rule them
out:

==================================== ========================================
point                                cover point or exclusion
==================================== ========================================
``stn_sched_encode.sv`` 66, ``else`` ``report_held_encode``
``stn_sched_load.sv`` 106, ``else``  ``report_held_load``
``stn_sched_decode.sv`` 235, ``?:``  ``abort_at_start``
``stn_sched_load.sv`` 156, ``?:``    ``margin_held_at_zero``
``stn_sched_stats.sv`` 48, ``?:``    ``access_counter_saturated``, with
                                     preloaded totals
``stn_sched.sv`` 412, ``else``       excluded
``stn_stop.sv`` 453, ``if``          excluded
==================================== ========================================

- The report register of ``stn_sched`` is held only while ``i_cmpl_ready`` is
  low. ``stn_csr`` drives ``o_cmpl_ready`` high whenever the block is out of
  reset (microarchitecture note, section "Interfaces between units"), and
  ``stn_sched`` is tested only inside ``stn_top``, so the hold arm never runs.
- The ``if`` of ``stn_stop.sv`` 453 needs ``i_hi_done`` in a cycle in which
  both verdict-queue entries are valid. Each entry holds a buffer in state
  sweep until its verdict, so both buffers are in that state, while a
  half-iteration may end only on a buffer in state write (``a_done_owner``,
  stop note, section "Buffers"). A third buffer would be needed. The ``else``
  beside it, the same end in the cycle of a verdict with one entry queued, is
  a required case of ``make test-stop``.

The arm of ``stn_sched_load.sv`` 154 that keeps the margin at 7 is held by
``margin_held_at_max`` as well. The cover-point check of the last
``.ci/run`` read the 272 points of ``dv/tests/cases/cover_points.list``, and
every point had hits but ``stop_queue_full``, a listed known issue (stop note,
section "Sweep and verdicts").

An earlier run of the target alone took 8 minutes of wall time (``make -j3
TB_PARALLEL=3 coverage``) on
a machine with a load average between 10 and 12 from other work. It rebuilt
the regression simulator and the unit simulator of ``make test-enc``, while
the other unit simulators with coverage had been built by earlier runs. The
first of those started from empty build folders and took 26 minutes at a load
average between 15 and 19. CPU time was not measured.

What is not measured
--------------------

- Expression and toggle coverage. Continuous assignments have no point
  unless they hold a ``?:``.
- The ``return`` arms of module functions (30 points) and every package
  function, including the generated prime table of ``stn_qpp``.
- Code in generate branches that no build elaborates.
- The negative runs of the unit tests, which stop on their assertion and
  write no data.
- Saturation of the access counters by real traffic, because no job makes
  2^32 accesses of one class. Its arm is reached only through the preloaded
  totals of ``make test-sched``.
- The report hold of ``stn_sched`` behind a completion port that is not
  ready, because ``stn_sched`` is tested only inside ``stn_top``.
- A full sweep queue of ``stn_stop`` inside ``stn_top``. The required point
  ``stop_queue_full`` misses as a listed known issue, because the engines
  never end a half-iteration before the sweep of the one before it gives its
  verdict (stop note, section "Sweep and verdicts"). ``make test-stop``
  reaches the full queue. Its cover statements (``c_queue_full`` and the two
  beside it) are not counted by this target, which reads line and branch
  points only.
- The other arms excluded in ``dv/coverage/exclusions.txt``, each with its
  reason there. These are the default arms of state cases whose codes are all
  named or never loaded, the arms that an assertion or the block-size table
  rules out (among them the end of a decode job on a bank collision or a
  holding-register overflow), and the half-iteration end in ``stn_stop`` with
  both verdict-queue entries full.
