Accuracy bound
==============

The accuracy target compares the fixed-point decoder of the bit-exact model
with a floating-point log-MAP decoder at 10% frame error rate (FER), for
K = 6,144, rate 1/3, BPSK over AWGN and six iterations. The fixed-point
decoder must come within 0.2 dB of the floating-point one, with early state
decision off and with it on at its default setting. The same run measures the
energy target on iterations, which asks for a mean of at most three full
iterations at the Es/N0 where the fixed-point FER is 1%.

Both are measured by ``make accuracy``, which is kept out of CI. It builds
``dv/model/stn_fer.sv`` in ``build/accuracy/model``, runs ``dv/float/accuracy.py``
on eight processes, and writes ``points.txt`` and ``results.txt`` to
``build/accuracy``. It fails when a target is missed or when the sweep does not
bracket a crossing. ``ACCURACY_JOBS`` sets the number of processes, and
``ACCURACY_SCALE`` takes a fraction of the frame counts for a quick check of
the flow. ``ACCURACY_RUNS`` selects runs of the table below, and a run left out
is reported as not run and fails the target. ``ACCURACY_ESD_THRESH`` and
``ACCURACY_ESD_START`` set the early-state-decision run (default T = 80,
S = 4, the firmware setting of the interface note for every stop mode, see
section "Frames lost to early state decision"). ``ACCURACY_ARGS`` passes
options to the script:
``--window LO HI`` simulates only the points from LO to HI dB, and ``--reuse
FILE`` takes the runs that are not simulated from the ``points.txt`` of an
earlier run.

Four more targets, also outside CI, concern the energy targets:

* ``make esd-study`` runs early-state-decision settings in the model on the
  same frames as the decoder without it, for any stop rule and list of points,
* ``make esd-loss`` replays every frame that such a run lost and finds its
  first wrong decision,
* ``make iter-study`` measures what sets the iteration count there,
* ``make energy`` reads the block's own access counters in the top-level
  testbench, with early state decision on and off.

Decoders
--------

The fixed-point decoder is the reference model, driven by the frame error
program of the reference model note (``dv/model/stn_fer.sv``). The program
calls the rate recovery and the decode loop that ``stn_job_model`` calls, and
keeps the decode trace for the access counts. Besides the plusargs of the
reference model note, it takes these:

========================== ======= ===========================================
plusarg                    default meaning
========================== ======= ===========================================
``+FER_ESD``               0       1 enables early state decision
``+FER_ESD_THRESH``        40      threshold T
``+FER_ESD_START``         1       start iteration S
``+FER_LIST_ERRORS``       0       1 adds a line ``frame_errors`` with the
                                   indices of the failed frames of each point
``+FER_ESD_NO_EXCHANGE``   0       1 writes no decided bit, a diagnostic of
                                   the model that the block does not have
========================== ======= ===========================================

Each point line then reads ``es_n0_db frames errors mean_iterations metric_rd
metric_wr decided_rd decided_wr boundary``, the last five being totals over
the point's frames. The forward-metric and decided-state counts follow section
"Early state decision" below, and the boundary count is the ``BOUNDARY``
counter of the interface note.

Each frame is a CRC24A block of
K = 6,144 with (f1, f2) = (263, 480), rate matched at rv 0 with Ncb = KW and
E = 3(K + 4) = 18,444, so every coded bit is sent exactly once. The accuracy
runs use six iterations with the CRC stop off and a sign count of 0. The
energy run turns the CRC stop on with an iteration limit of eight, the
largest the block accepts.

The floating-point decoder is ``dv/float/turbo_float.py``. It shares no code
with the model and is written directly from the code definition:

* the same constituent code, QPP pair and trellis termination, with random
  payloads of K bits,
* exact log-MAP in double precision, with the Jacobian logarithm
  ``max(x, y) + log(1 + exp(-|x - y|))``,
* forward and backward recursions over the whole block, with no segments or
  windows, and metrics normalized to state 0 at every stage,
* six iterations, with the decisions taken on the a-posteriori LLR of the
  second decoder in the sixth iteration.

A frame error is any of the K decoded bits in error, in both decoders.

Channel
-------

Both decoders see the same channel. Bit 0 is sent as +1, the noise variance is
``sigma^2 = 1 / (2 Es/N0)``, and the channel LLR is ``2y / sigma^2``. The
floating-point decoder takes the LLR unquantized. The model's ``stn_channel``
rounds it to 1/4 nat and clips it to [-127, 127], and rate recovery then
saturates it to the 6-bit range [-31, 31]. That quantization belongs to the
fixed-point decoder and is part of what the gap measures. The twelve tail bits
are sent once in both decoders.

Sweeps
------

Every point is split into short jobs, and every job has its own seed, which
sets the payloads and the channel noise (the simulator seed and ``+FER_SEED``
of the model, the NumPy generator of the float decoder). Each sweep has eight
points (six for the CRC run) in steps of 0.1 dB.

============ ========================================= ============= ========= ========
run          decoder                                   Es/N0 (dB)    frames    frames
                                                                     per point per job
============ ========================================= ============= ========= ========
float        floating-point log-MAP, 6 iterations      -4.7 to -4.0  1,024     128
log_map      model, log-MAP, 6 iterations, no stop     -4.6 to -3.9  1,500     250
max_log      model, max-log with scale 11/16,          -4.5 to -3.8  500       250
             6 iterations, no stop
crc_stop     model, log-MAP, CRC stop, limit 8         -4.5 to -4.0  2,500     250
log_map_esd  model, log-MAP, early state decision,     -4.6 to -3.9  1,500     250
             6 iterations, no stop
============ ========================================= ============= ========= ========

The log_map_esd run reuses the seeds of log_map, so the two decode the same
frames and differ by early state decision alone. Without it the run has 188
jobs and 39,192 frames. Because every job is seeded, two runs
gave identical counts. They took 29 and 32 minutes on eight cores that were
shared with other work, or 71 to 78 CPU-minutes.

Crossings
---------

The Es/N0 at a target FER is found by linear interpolation of ln FER between
the two points either side of the target. Its sigma follows from the binomial
counts at those two points by the delta method. It leaves out the error of the
straight-line interpolation, so we also fit a quadratic in ln FER to the two
points and their outer neighbours and report where it crosses.

The iteration count is the mean of half-iterations used divided by two,
interpolated linearly in Es/N0 to the 1% crossing.

Results
-------

The figures without early state decision come from one run of ``make
accuracy`` with the frame counts above. The value is the linear interpolation,
sigma is its counting error, and the quadratic column gives the fit that checks
the interpolation.

The early-state-decision rows come from a later run at the default T = 80
and S = 4. It simulated the float, log_map and log_map_esd sweeps at their
points from -4.5 to -4.0 dB with the full frame counts, 24,144 frames on three
processes in 86 minutes:

.. code-block:: text

   make accuracy ACCURACY_JOBS=3 ACCURACY_RUNS=float,log_map,log_map_esd \
     ACCURACY_ARGS="--window -4.5 -4.0"

The point table of the full run was not kept for ``--reuse``, so float and
log_map were simulated again. They gave the counts of the full run at every
point, as their seeds require. Because max_log and crc_stop were not run, that
run reports them as not run and ends with a failure.

========================================= ======= ====== ========= ====== ======= =================
quantity                                  value   sigma  quadratic target result  measured by
========================================= ======= ====== ========= ====== ======= =================
float log-MAP, Es/N0 at FER 10% (dB)      -4.351  0.005  -4.348                   ``make accuracy``
fixed log-MAP, Es/N0 at FER 10% (dB)      -4.180  0.004  -4.173                   ``make accuracy``
fixed max-log, Es/N0 at FER 10% (dB)      -4.040  0.008  -4.034                   ``make accuracy``
gap, fixed log-MAP against float (dB)     0.172   0.006  0.175     0.2    met     ``make accuracy``
gap, fixed max-log against float (dB)     0.312   0.009  0.314                    ``make accuracy``
fixed log-MAP with early state decision   -4.180  0.004  -4.173                   ``make accuracy``
(T = 80, S = 4), Es/N0 at FER 10% (dB)
gap, fixed log-MAP with early state       0.172   0.006  0.175     0.2    met     ``make accuracy``
decision against float (dB)
CRC stop, Es/N0 at FER 1% (dB)            -4.261  0.008  -4.258                   ``make accuracy``
CRC stop, mean full iterations at FER 1%  5.86                     3      missed  ``make accuracy``
========================================= ======= ====== ========= ====== ======= =================

* The accuracy target is met. The log-MAP gap of 0.172 dB is 0.028 dB inside
  the target, about four and a half sigma of counting error, and the
  quadratic fit moves it by 0.003 dB.
* The energy target on iterations is missed. At the 1% point the decoder needs
  5.86 full iterations on average, almost twice the target. The mean falls
  slowly above it (4.53 at -4.0 dB), so no point of the sweep meets the
  target. Section "Iterations at the 1% point" shows that an ideal stop cannot
  meet it either.
* Max-log with scale 11/16 costs another 0.14 dB against the fixed log-MAP
  decoder. It has no target of its own.
* Early state decision at the default (T = 80, S = 4) keeps the accuracy
  target with the gap of the decoder without it, 0.172 dB. On the same frames
  it fails exactly as many frames at each point from -4.5 to -4.0 dB, so its
  crossing and quadratic fit are those of log_map.
* The former default, T = 50, gave a gap of 0.173 dB in a run of the
  log_map_esd sweep from -4.3 to -4.0 dB (``ACCURACY_ESD_THRESH=50``, with
  float and log_map taken through ``--reuse``). It failed at most two more
  frames in 1,500 than log_map at -4.3 to -4.1 dB, but 14 against 3 at
  -4.0 dB. Section "Frames lost to early state decision" measures that floor
  and why the default moved to T = 80.

``make accuracy`` compares only the number of failed frames of the two
decoders at each point, not which frames failed. That T = 80 fails exactly
the frames that the decoder without it fails rests on ``make esd-study``
(section "Loss at the firmware setting").

We have not split the log-MAP gap by source (channel quantization, 8-bit
extrinsics, the correction table, 32-stage windows with boundary vectors from
the previous half-iteration). A change to any of them must be followed by a
new ``make accuracy`` run.

Points
------

FER per point, with the mean full iterations of the CRC run in the last
column. The log_map_esd column is the run at T = 80.

=========== ========== ========== ========== =========== ========== ===========
Es/N0 (dB)  float      log_map    max_log    log_map_esd crc_stop   iterations
=========== ========== ========== ========== =========== ========== ===========
-4.7        0.9844
-4.6        0.8467     0.9940
-4.5        0.5576     0.9413     0.9980     0.9413      0.4796     7.57
-4.4        0.2051     0.7473     0.9680     0.7473      0.1436     6.86
-4.3        0.0469     0.4213     0.8320     0.4213      0.0248     6.13
-4.2        0.0078     0.1393     0.5000     0.1393      0.0024     5.45
-4.1        0.0020     0.0273     0.2540     0.0273      0          4.92
-4.0        0          0.0020     0.0540     0.0020      0          4.53
-3.9                   0.0007     0.0200
-3.8                              0
=========== ========== ========== ========== =========== ========== ===========

Early state decision
--------------------

The threshold T and the start iteration S of early state decision were studied
in the model at the operating point of the energy target, before the RTL
(design review row DR9). ``make esd-study`` runs the frame error program with
the CRC stop on, a limit of eight iterations and a sign count of 0 at
-4.26 dB, the 1% point of the crc_stop run. With early state decision off the
study's own frames give an FER of 1.00% there, which confirms the point. Every
setting decodes the same 1,000 frames (four seeded jobs of 250), so the
settings can be compared frame by frame.

The access counts follow the decoder note, section "Early state decision",
over the half-iterations 1 to H whose decisions are output:

* a stage costs one write and one read of the forward-metric array, unless it
  is decided, earlier or in the same half-iteration,
* a half-iteration with decisions writes the decided-state words that gained
  a decision, and a later one of the same decoder reads the words that hold
  a decision of the job (the used flags of the decoder note).

Both counts are given per decoded bit (K = 6,144). The saving is that of the
state-metric accesses against the same frames with early state decision off.
"Lost" counts frames that fail with the setting and pass without it, and
"gained" the reverse.

====== ====== ====== ===== ====== ========== ============ ====== ============
T      S      FER    lost  gained iterations state-metric saving decided-state
                                             per bit             per bit
====== ====== ====== ===== ====== ========== ============ ====== ============
off           0.0100                5.830    23.320                0.000
30     1      0.3480 338   0        6.487    20.136       13.7%  1.180
40     1      0.0390 29    0        5.879    21.792       6.6%   0.414
50     1      0.0100 0     0        5.830    22.707       2.6%   0.161
60     1      0.0100 0     0        5.830    23.120       0.9%   0.057
80     1      0.0100 0     0        5.830    23.308       0.1%   0.004
30     4      0.3340 324   0        6.456    20.191       13.4%  1.130
40     4      0.0390 29    0        5.879    21.795       6.5%   0.412
50     4      0.0100 0     0        5.830    22.707       2.6%   0.161
60     4      0.0100 0     0        5.830    23.120       0.9%   0.057
80     4      0.0100 0     0        5.830    23.308       0.1%   0.004
====== ====== ====== ===== ====== ========== ============ ====== ============

The table comes from ``make esd-study ESD_STUDY_THRESHOLDS="30 40 50 60 80"
ESD_STUDY_STARTS="1 4"``, run before the study took the seeds of its frames
from the Es/N0 of the point and before the known-start-state rule of the
decoder note, so a new run decodes other frames. An earlier sweep with
T = 20 and 120 and S = 2, 3 and 5 showed the same pattern. T = 20 fails every
frame, T = 120 saves nothing, and S changes neither the FER nor the saving.

* The energy target is missed. No setting that keeps the FER saves more than
  2.6% of the state-metric accesses, against a target of 15%. The settings
  that save more lose frames: T = 40 fails four times as many frames, T = 30
  a third of them and T = 20 all of them, because a wrong decision becomes a
  flagged bit that the decoders keep for the rest of the job.
* The start iteration does not change the saving. Stages whose second-largest
  forward metric lies 50 below the largest appear only as a block converges,
  and the CRC stop ends the job in the half-iteration where that happens. The
  savings of 15% to 30% in J. Lindblom, *Turbo Decoding with Early State
  Decisions*, Linköping University, 2008 (Section 5.2.2) were measured with a
  stop rule that waits for three sign-stable iterations (Section 5.1.1), so
  they come from iterations after convergence that CRC stopping removes. Its
  threshold of 22 nat is 88 in the units of T.
* The decided-state memory is read only where the job has decisions. Without
  the used flags every later half-iteration with decisions read every word,
  0.25 accesses per bit and half-iteration, so the best setting spent 1.0 to
  2.1 word accesses per bit to save 0.6 state-metric accesses per bit. With
  them it spends 0.16 to save 0.61 at T = 50.

Three redesigns of the gating were tried before the rule was kept, each on a
modified copy of the model with the same 1,000 frames, together with a gate
that accepts only correct states as a bound. No copy is kept in the project,
so these figures have no make target and cannot be repeated.

========================================================= ====== ===== ======
gating                                                    FER    lost  saving
========================================================= ====== ===== ======
decide only where the a-priori values of the three inputs 0.0200 9     0.1%
that form the state are at least 64 in magnitude, T = 20
the same with at least 48, T = 30                         0.0180 7     1.2%
decide only a candidate that the previous half-iteration  0.0110 0     1.1%
of the decoder also found, with the same state, T = 40
the same, T = 30                                          0.0330 23    3.9%
decisions that last one half-iteration only, T = 40       0.0210 10    6.6%
a gate that accepts only correct states (a bound that     0.0110 0     6.7%
cannot be built), T = 40
========================================================= ====== ===== ======

At this operating point a wrong decision cannot be told from a right one by
the signals a stage has. Both decoders can be confidently wrong in the same
region of a block that converges slowly, and a decision there locks the error
in. A margin that keeps every frame (T of 40 and above) decides too little
before the CRC stop ends the job, and even the bound that accepts only correct
states saves 6.7% at T = 40. The rule of the decoder note is therefore kept,
and the 15% target is listed as missed.

T = 50 and S = 4 was the default of the accuracy and energy runs, because it
had the largest saving that lost no frame of this study. The next section
shows that it loses frames above the 1% point in every stop mode, and the
default is now T = 80.

Frames lost to early state decision
-----------------------------------

At T = 50 and S = 4 the decoder with early state decision fails frames that
the decoder without it decodes, both with six iterations and no stop and with
the CRC stop and a limit of eight. We measured the loss on the same frames
with ``make esd-study``, which seeds every job from the Es/N0 of its point and
the job number. The settings of one point therefore decode the same frames in
every stop mode, and a run can be extended by more jobs later.

.. code-block:: text

   make esd-study ESD_STUDY_NAME=none6 ESD_STUDY_STOP=none ESD_STUDY_LIMIT=6 \
     ESD_STUDY_ES_N0="-4.3 -4.2 -4.1 -4.0 -3.9 -3.8 -3.7 -3.6" \
     ESD_STUDY_FRAMES="250 250 250 500 500 750 750 750"
   make esd-study ESD_STUDY_NAME=crc8 ESD_STUDY_STOP=crc ESD_STUDY_LIMIT=8 \
     ESD_STUDY_ES_N0=... ESD_STUDY_FRAMES=...     (the same points and frames)
   make esd-study ESD_STUDY_NAME=none6_more ESD_STUDY_STOP=none ESD_STUDY_LIMIT=6 \
     ESD_STUDY_ES_N0="-4.0 -3.9 -3.8 -3.7 -3.6" ESD_STUDY_THRESHOLDS=80 \
     ESD_STUDY_ARGS="--first-chunk 3"
   make esd-study ESD_STUDY_NAME=crc8_more ...   (the same for the CRC stop)

The first two runs took T = 50 and 80 with S = 4 (``ESD_STUDY_THRESHOLDS`` and
``ESD_STUDY_STARTS``). The other two added T = 80 and the decoder without early
state decision on 1,000 more frames at each point from -4.0 to -3.6 dB, so
T = 50 ran on 4,000 frames and T = 80 on 9,000 in each stop mode. A point of
1,750 frames without a loss bounds the loss rate below 1.7e-3 (95%
confidence), and one of 750 frames below 4e-3, so section "Loss at the
firmware setting" repeats T = 80 at the three upper points with 5,000 frames
each. These four runs used the model before the known-start-state rule.
Every lost frame was replayed with the final model and is lost there as well,
and the rule can only change the extrinsics of stages 1 and 2 of engine 0.

Each setting is compared with the decoder without early state decision on its
own frames, whose FER is given beside it.

Six iterations, no stop:

========== ====== ======= ======== ==== ====== ====== ======= ======== ==== ======
Es/N0 (dB) frames FER off FER T=50 lost saving frames FER off FER T=80 lost saving
========== ====== ======= ======== ==== ====== ====== ======= ======== ==== ======
-4.30      250    0.3680  0.3680   0    3.84%  250    0.3680  0.3680   0    0.17%
-4.20      250    0.1320  0.1320   0    8.78%  250    0.1320  0.1320   0    0.74%
-4.10      250    0.0480  0.0520   1    13.90% 250    0.0480  0.0480   0    2.12%
-4.00      500    0.0040  0.0100   3    21.26% 1,500  0.0027  0.0027   0    5.33%
-3.90      500    0.0000  0.0040   2    27.58% 1,500  0.0013  0.0013   0    9.82%
-3.80      750    0.0000  0.0027   2    33.08% 1,750  0.0000  0.0000   0    14.63%
-3.70      750    0.0000  0.0013   1    37.24% 1,750  0.0000  0.0000   0    19.10%
-3.60      750    0.0000  0.0013   1    40.89% 1,750  0.0000  0.0000   0    23.66%
========== ====== ======= ======== ==== ====== ====== ======= ======== ==== ======

CRC stop, limit 8:

========== ====== ======= ======== ==== ====== ====== ======= ======== ==== ======
Es/N0 (dB) frames FER off FER T=50 lost saving frames FER off FER T=80 lost saving
========== ====== ======= ======== ==== ====== ====== ======= ======== ==== ======
-4.30      250    0.0400  0.0400   0    2.75%  250    0.0400  0.0400   0    0.07%
-4.20      250    0.0000  0.0040   1    3.29%  250    0.0000  0.0000   0    0.11%
-4.10      250    0.0000  0.0040   1    3.41%  250    0.0000  0.0000   0    0.10%
-4.00      500    0.0000  0.0040   2    3.89%  1,500  0.0007  0.0007   0    0.12%
-3.90      500    0.0000  0.0040   2    4.10%  1,500  0.0000  0.0000   0    0.15%
-3.80      750    0.0000  0.0013   1    4.95%  1,750  0.0000  0.0000   0    0.18%
-3.70      750    0.0000  0.0000   0    4.55%  1,750  0.0000  0.0000   0    0.21%
-3.60      750    0.0000  0.0013   1    4.68%  1,750  0.0000  0.0000   0    0.25%
========== ====== ======= ======== ==== ====== ====== ======= ======== ==== ======

"Lost" counts frames that fail with the setting and pass without it, and
"saving" is that of the forward-metric accesses per bit against the same
frames without early state decision. No setting passed a frame that failed
without it. T = 50 loses 10 frames in 4,000 without a stop and 8 with the CRC
stop, spread from -4.2 to -3.6 dB, and the loss rate hardly falls over that
range, so it is an error floor. Seven frames are lost in both modes. T = 80
loses none of 9,000 in either mode. On the frames of the T = 50 run, the mean
number of full iterations with the CRC stop falls from 6.05 at -4.3 dB to 3.42
at -3.6 dB and is the same with and without early state decision to within
0.012.

First wrong decisions
~~~~~~~~~~~~~~~~~~~~~

``make esd-loss`` replays each frame that a study lost at ``ESD_LOSS_THRESH``
(50 by default) with ``dv/energy/stn_esd_diag.sv``:

.. code-block:: text

   make esd-loss ESD_STUDY_NAME=none6 ESD_STUDY_STOP=none ESD_STUDY_LIMIT=6
   make esd-loss ESD_STUDY_NAME=crc8 ESD_STUDY_STOP=crc

The replay decodes the frame with early state decision off, on, and on with
the decided-bit exchange turned off, which is a diagnostic switch of the model (``+FER_ESD_NO_EXCHANGE`` of
the frame error program) and not a feature of the block. It follows both
encoders' state paths and takes as the first wrong decision the earliest
accepted state off the path, in half-iteration order and, within one, by
local index, because the engines run in lockstep. A decided bit can be wrong
only when one of its two states is, so the first wrong decision is always a
state. The table gives the frames lost without a stop. Seven of the eight
CRC-stop losses are frames of this table, with the same first wrong decision.
The eighth is frame 227 of job 580001 at -4.2 dB (h = 12, decoder 2, engine
0, local index 533, margin 51, one wrong a-priori value of 43 among its
inputs). All eight run to the iteration limit, because the CRC never passes.

===== ====== ===== == === ====== ===== ====== === ====== ========== ============ ========= ======= =======================
Es/N0 job    frame h  dec engine local window pos margin neighbours wrong inputs hard bits changed errors without exchange
===== ====== ===== == === ====== ===== ====== === ====== ========== ============ ========= ======= =======================
-4.10 590001 66    12 2   3      453   14     5   56     none       1/1 (60)     0         4       1
-4.00 600002 24    8  2   2      301   9      13  55     k-1        1/1 (47)     1         14      0
-4.00 600002 187   10 2   1      413   12     29  52     k-1        1/1 (44)     1         7       0
-4.00 600002 192   11 1   1      635   19     27  54     k-2 k-1    1/1 (53)     0         1       0
-3.90 610001 22    7  1   1      1046  32     22  53     none       1/1 (21)     1         100     4
-3.90 610002 66    10 2   0      1114  34     26  52     k-2 k-1    1/2 (53)     0         4       0
-3.80 620001 158   10 2   0      974   30     14  54     k-2 k-1    1/2 (42)     0         1       0
-3.80 620001 241   7  1   2      1236  38     20  52     none       1/1 (35)     1         49      0
-3.70 630001 48    10 2   1      1184  37     0   51     k-2 k-1    1/0 (67)     0         2       0
-3.60 640002 190   10 2   1      87    2      23  58     k-2 k-1    1/2 (44)     1         0       1
===== ====== ===== == === ====== ===== ====== === ====== ========== ============ ========= ======= =======================

The columns give the half-iteration h and decoder of the decision, its engine,
local index, window and position in the window, and its margin, the distance
of the second-largest forward metric below zero. "Neighbours" names the
stages k - 2 and k - 1 that were decided, all of them on the path and most
accepted earlier in the same pass. "Wrong inputs" counts, among the inputs
k - 3 to k - 1 that form the state, those whose a-priori value and those whose
systematic value point away from the sent bit, with the largest wrong a-priori
magnitude in parentheses. "Hard bits" counts the wrong hard decisions read
with those three a-priori values. "Changed" is the number of changed flags of
the previous half-iteration, of all 6,144. The last column gives the bits in
error of the replay without the decided-bit exchange.

* The first wrong decisions sit nowhere in particular. They lie in all four
  engines, in windows 2 to 38 and at positions 0 to 29 of a window, none in
  the first window of a segment. No first wrong decision is next to a segment
  boundary, whose forward vector comes from the previous half-iteration, and
  the one at position 0 of a window does not use a boundary vector, because
  decisions use forward metrics only. They come in half-iterations 7 to 12,
  from the first half-iteration with decisions to the last.
* Every first wrong decision has exactly one of its three inputs with an
  a-priori value of the wrong sign (magnitude 21 to 67), and the systematic
  value is wrong at up to two of them. When stage k - 1 is decided, the
  forward metrics of stage k weigh the two branches out of one state, so the
  decision is a hard decision of input k - 1 from its own systematic, a-priori
  and parity values. In frame 24 of job 600002, the a-priori value -47 and the
  parity value -14 of stage 300 outweigh a systematic value of +6 by 55. Every
  margin lies between 51 and 58.
* The decoders had mostly settled. The previous half-iteration changed 0 to 14
  hard decisions in eight frames (49 and 100 in the other two), and the hard
  decisions read at the three inputs were right in five frames. Within eight
  stages of the decision, the decoder without early state decision read the
  same hard decisions, and its own pass h had them all right in eight frames,
  because its backward metrics correct what the forward metrics get wrong.
* Only one first wrong decision had flagged words among its inputs, all three
  of them right. None came in as a wrong flagged word, and none could, because
  a wrong decided bit needs a wrong state first.
* A wrong decision locks in. Without the decided-bit exchange seven of the ten
  frames pass without a stop, and all eight pass with the CRC stop. A wrong
  decided bit is kept by the other decoder as a flagged word, drives it into
  wrong decisions of its own (5 to 78 wrong states per frame by the end, some
  at margins of 100), and the CRC never passes again. In the three frames that
  still fail without the exchange, the implied vectors of the wrong states
  alone hold the wrong bits.

The losses are therefore inherent to the threshold and not a fault of the
rule or of its implementation at segment or window boundaries. A decision
rests on forward metrics, which do not include the backward information that
the decoder uses to correct its a-priori values, and T = 50 is passed by one
wrong a-priori value of ordinary size. The margin of any candidate is at most
what its last branch gives over the other input out of the same state,
``|G| + |Lp|`` = 88 + 31 plus a correction of 3, so T = 122 and above decides
nothing. Where the previous state is certain, a threshold of 80 asks for a
wrong ``G`` of at least 49 together with a wrong parity value of full size at
the input that decides, or a wrong ``G`` close to saturation.

Loss at the firmware setting
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran T = 80 and S = 4 again with the final model at -3.8, -3.7 and -3.6 dB,
on 5,000 frames at each point, without a stop and with the CRC stop:

.. code-block:: text

   make esd-study ESD_STUDY_NAME=none6_upper ESD_STUDY_STOP=none ESD_STUDY_LIMIT=6 \
     ESD_STUDY_ES_N0="-3.8 -3.7 -3.6" ESD_STUDY_FRAMES=5000 ESD_STUDY_THRESHOLDS=80
   make esd-study ESD_STUDY_NAME=crc8_upper ESD_STUDY_STOP=crc ESD_STUDY_LIMIT=8 \
     ESD_STUDY_ES_N0="-3.8 -3.7 -3.6" ESD_STUDY_FRAMES=5000 ESD_STUDY_THRESHOLDS=80

The jobs of a point are seeded as in the runs above, so the first 1,750 frames
of each point are theirs. They include the four frames that T = 50 lost there
without a stop and the two it lost with the CRC stop.

========== ====== ======= ======== ==== ====== ======= ======== ==== ====== ==========
\                 six iterations, no stop      CRC stop, limit 8
----------------- ---------------------------- ---------------------------------------
Es/N0 (dB) frames FER off FER T=80 lost saving FER off FER T=80 lost saving iterations
========== ====== ======= ======== ==== ====== ======= ======== ==== ====== ==========
-3.80      5,000  0.0000  0.0000   0    14.62% 0.0000  0.0000   0    0.18%  3.887
-3.70      5,000  0.0000  0.0000   0    19.14% 0.0000  0.0000   0    0.23%  3.636
-3.60      5,000  0.0000  0.0000   0    23.44% 0.0000  0.0000   0    0.24%  3.420
========== ====== ======= ======== ==== ====== ======= ======== ==== ====== ==========

The columns are those of the tables above, and the last one gives the mean
number of full iterations with the CRC stop, which is the same with and
without early state decision at every point.

* T = 80 lost none of the 15,000 frames in either stop mode, and the decoder
  without early state decision failed none of them either.
* A point of 5,000 frames without a loss bounds the loss rate below 6e-4
  (95% confidence), and the 15,000 frames of the three points bound a rate
  common to them below 2e-4.
* The savings agree with the shorter runs, for example 14.62% without a stop
  at -3.8 dB against 14.63% on 1,750 frames.

The points from -4.3 to -3.9 dB then ran again with the final model on 1,000
frames each, in both stop modes:

.. code-block:: text

   make esd-study ESD_STUDY_NAME=none6_low ESD_STUDY_STOP=none ESD_STUDY_LIMIT=6 \
     ESD_STUDY_ES_N0="-4.3 -4.2 -4.1 -4.0 -3.9" ESD_STUDY_FRAMES=1000 ESD_STUDY_THRESHOLDS=80
   make esd-study ESD_STUDY_NAME=crc8_low ESD_STUDY_STOP=crc ESD_STUDY_LIMIT=8 \
     ESD_STUDY_ES_N0="-4.3 -4.2 -4.1 -4.0 -3.9" ESD_STUDY_FRAMES=1000 ESD_STUDY_THRESHOLDS=80

========== ====== ======= ======== ==== ====== ======= ======== ==== ====== ==========
\                 six iterations, no stop      CRC stop, limit 8
----------------- ---------------------------- ---------------------------------------
Es/N0 (dB) frames FER off FER T=80 lost saving FER off FER T=80 lost saving iterations
========== ====== ======= ======== ==== ====== ======= ======== ==== ====== ==========
-4.30      1,000  0.385   0.385    0    0.11%  0.028   0.028    0    0.05%  6.095
-4.20      1,000  0.143   0.143    0    0.64%  0.003   0.003    0    0.09%  5.465
-4.10      1,000  0.041   0.041    0    2.12%  0.000   0.000    0    0.11%  4.960
-4.00      1,000  0.002   0.002    0    5.26%  0.000   0.000    0    0.11%  4.529
-3.90      1,000  0.001   0.001    0    9.57%  0.001   0.001    0    0.17%  4.168
========== ====== ======= ======== ==== ====== ======= ======== ==== ====== ==========

T = 80 lost none of these 5,000 frames in either stop mode, and failed
exactly the frames that the decoder without it failed. Together with the
upper points, the final model at T = 80 lost no frame of 20,000 from -4.3 to
-3.6 dB in either stop mode. The lower points have 1,000 frames each, which
bounds a loss rate there below 3e-3 per point (95% confidence).

Firmware rule
~~~~~~~~~~~~~

The interface note, section "Early state decision settings", gives firmware
T = 80 and S = 4 in every stop mode, and the accuracy and energy runs use
them (``ACCURACY_ESD_THRESH`` and ``ENERGY_THRESH`` are 80). T = 80 lost no
frame at any measured point in any stop mode, and none of 15,000 from -3.8 to
-3.6 dB without a stop or with the CRC stop. It gives up 3% to 5% of saving
with the CRC stop, and most of it at the 1% point without a stop or with the
sign count alone (section "Saving under each stop rule").

Saving under each stop rule
---------------------------

The energy target asks for 15% fewer state-metric accesses at the 1% point
and does not fix the stop rule. The savings of 15% to 30% in J. Lindblom,
*Turbo Decoding with Early State Decisions*, Linköping University, 2008
(Section 5.2.2) were measured with its stop rule, which ends a frame when
every bit kept its sign for three iterations (Section 5.1.1). We take that as
a sign count of 3, three consecutive iterations without a changed hard
decision. We ran ``make esd-study`` at the 1% point of each configuration,
with 1,000 frames and T = 50 and 80 at S = 4. "Sign" below is the sign count of
3 with the CRC stop off, and "CRC stop and sign" has both rules on.

.. code-block:: text

   make esd-study ESD_STUDY_NAME=point_crc ESD_STUDY_STOP=crc
   make esd-study ESD_STUDY_NAME=point_sign ESD_STUDY_STOP=sign
   make esd-study ESD_STUDY_NAME=point_both ESD_STUDY_STOP=both
   make esd-study ESD_STUDY_NAME=point_none ESD_STUDY_STOP=none \
     ESD_STUDY_LIMIT=6 ESD_STUDY_ES_N0=-4.06

The CRC, sign and combined runs have a limit of eight iterations and use
-4.26 dB, the 1% point of the crc_stop run, where all three fail 0.8% of
their frames without early state decision. The run without a stop uses
-4.06 dB, the 1% point of the log_map run, but its own frames fail 2.2%
there. The sweep of the previous section puts its 1% point near -4.04 dB,
between this run and -4.0 dB, where T = 80 saves 5.3% (T = 50 21.3%, with
three frames lost). These runs used the final model.

=================== ===== ======= ==== ========== ======= ========= =========
configuration       T     FER     lost iterations forward forward   decided
                                                  metric  metric    state
                                                  saving  and       per bit
                                                          boundary
                                                          saving
=================== ===== ======= ==== ========== ======= ========= =========
CRC stop            off   0.0080       5.86
\                   50    0.0090  1    5.86       2.76%   2.68%     0.169
\                   80    0.0080  0    5.86       0.07%   0.07%     0.005
sign count 3        off   0.0080       8.00
\                   50    0.0140  6    8.00       22.73%  22.09%    1.331
\                   80    0.0080  0    8.00       8.30%   8.07%     0.550
CRC stop and sign   off   0.0080       5.86
\                   50    0.0090  1    5.86       2.76%   2.68%     0.169
\                   80    0.0080  0    5.86       0.07%   0.07%     0.005
no stop, limit 6    off   0.0220       6.00
\                   50    0.0270  5    6.00       17.26%  16.79%    0.842
\                   80    0.0220  0    6.00       3.36%   3.26%     0.185
=================== ===== ======= ==== ========== ======= ========= =========

The saving is taken against the same frames without early state decision.
The forward-metric count is two accesses per undecided stage and
half-iteration. The boundary count adds the ``BOUNDARY`` counter of the
interface note, 4 (NW - 1) writes per half-iteration and as many reads from
the third on, because the boundary vectors hold backward metrics. It
dilutes the saving by about 3% of itself (0.67 of 24.67 accesses per bit at
six iterations). The decided-state column counts word reads and writes.

* No configuration meets both energy targets with a setting that keeps every
  frame. At T = 80 the saving is 0.07% with the CRC stop, with or without the
  sign count, 8.3% with the sign count alone and 3.4% without a stop, all
  against 15%, and the mean is 5.86, 8.00 or 6 full iterations against 3.
* T = 50 passes 15% with the sign count (22.7%) and without a stop (17.3%),
  as in the thesis, but it loses six and five frames in 1,000 there, so it
  does not count as meeting the target.
* The sign count of 3 almost never stops a frame before the limit at this
  point, where the mean is 8.00 iterations with and without early state
  decision.
  Its saving comes from the iterations after convergence that the limit
  forces, which is why it is the largest.
* With the CRC stop, the sign count changes nothing at this point, because
  the CRC passes first in every frame that the sign count would stop.

Above the 1% point the sign count alone saves more. ``make esd-study
ESD_STUDY_NAME=sign_upper ESD_STUDY_STOP=sign ESD_STUDY_ES_N0="-4.0 -3.8"
ESD_STUDY_FRAMES=500`` gave, on 500 frames at each point, none of which failed
without early state decision:

========== ========== ============== ============== ========= =========
Es/N0 (dB) iterations T = 50 lost    T = 50 saving  T = 80    T = 80
                                                    lost      saving
========== ========== ============== ============== ========= =========
-4.0       7.68       3              38.25%         0         21.49%
-3.8       7.13       2              43.82%         0         26.82%
========== ========== ============== ============== ========= =========

T = 80 passes 15% there without a loss, as the thesis found at high SNR, but
the 1% point is where the target is set, and the mean of more than seven
iterations is far from three. The five frames lost at T = 50 are frames that
the runs without a stop lost as well.

The boundary memory is accessed in full even at decided window starts. The
decoder note stores every boundary vector exactly as the backward recursion
produced it and leaves the backward recursion unchanged by decisions, so a
vector at a decided stage is still read, and every state of it enters the
extrinsics of the window before. Skipping those accesses needs a new rule
(for example, starting the window from the implied vector of the decided
state), which changes the decoded arithmetic. It could save at most the
boundary share of 2.7% times the fraction of decided window starts, so we
did not pursue it.

Energy run
----------

``make energy`` checks the saving on the block itself. It runs the ``energy``
test of the top-level testbench (``dv/energy/energy.py`` calls the simulator)
on six seeds of 16 jobs each, once with early state decision off and once on
at ``ENERGY_THRESH`` and ``ENERGY_START``. Each seed gives the same jobs
either way: K = 6,144 with the LTE pair, rv 0, Ncb = KW, E = 18,444, CRC24A
and log-MAP, with the stop rule and limit of the make variables below. The
test reads each decoded buffer back and counts its bits that differ from the
transmitted block, so a frame fails when that count is not zero. The script
pairs the jobs, sums the counters of the completions and fails when the
saving of the forward-metric and boundary accesses together is below 15%,
when a run lacks its PASS verdict or a job its counters, or when a job ends
with an error status. It also reports the saving of the forward-metric
accesses alone, the mean full iterations, and the frames lost (failed with
early state decision, decoded without it) and gained.

=================== ============== ===========================================
variable            default        meaning
=================== ============== ===========================================
``ENERGY_STOP``     ``crc``        stop rule: ``crc``, ``sign``, ``both`` or
                                   ``none`` (test plusarg ``+STOP``)
``ENERGY_SIGN``     3              sign count of the ``sign`` and ``both``
                                   rules (``+SIGN``)
``ENERGY_LIMIT``    8              iteration limit (``+ITER_LIMIT``)
``ENERGY_ES_N0``    -4.26          Es/N0 in dB (``+ES_N0``)
``ENERGY_THRESH``   80             threshold T (``+ESD_THRESH``)
``ENERGY_START``    4              start iteration S (``+ESD_START``)
``ENERGY_SEEDS``    1 to 6         one simulator run per seed and setting
``ENERGY_JOBS``     16             jobs per seed
``ENERGY_PARALLEL`` 3              simulators at once
``ENERGY_DIR``      build/         logs and ``summary.txt``
                    energy_run
=================== ============== ===========================================

The ``crc`` rule has the sign count at 0, and ``sign`` has the CRC stop off.
The test fails on a stop rule it does not know, a sign count outside 1 to
15 or a limit outside 1 to 8.

We ran every stop rule at T = 80 and at T = 50, both with S = 4, at the Es/N0
of the model study in section "Saving under each stop rule": -4.26 dB with a
limit of eight for the rules with a stop, and -4.06 dB with a limit of six
without one. The last column gives the variables of each ``make energy``
run, and the first eight rows use the default seeds 1 to 6. Every job of
every run passed the scoreboard against the model.

=================== ====== === ====== ======= ======= ====== ====== ==== ======================
configuration       Es/N0  T   frames saving  decided iter-  FER    lost variables
                    (dB)                      state   ations off
                                              per bit
=================== ====== === ====== ======= ======= ====== ====== ==== ======================
CRC stop            -4.26  80  96     0.08%   0.005   5.74   0      0    (defaults)
\                          50  96     2.81%   0.173   5.74   0      0    ``ENERGY_THRESH=50``
sign count 3        -4.26  80  96     9.30%   0.628   7.99   0      0    ``ENERGY_STOP=sign``
\                          50  96     23.80%  1.413   7.99   0      0    ``ENERGY_STOP=sign``
                                                                         ``ENERGY_THRESH=50``
CRC stop and sign   -4.26  80  96     0.08%   0.005   5.74   0      0    ``ENERGY_STOP=both``
\                          50  96     2.81%   0.173   5.74   0      0    ``ENERGY_STOP=both``
                                                                         ``ENERGY_THRESH=50``
no stop, limit 6    -4.06  80  96     3.83%   0.213   6.00   0.0208 0    ``ENERGY_STOP=none``
                                                                         ``ENERGY_LIMIT=6``
                                                                         ``ENERGY_ES_N0=-4.06``
\                          50  96     18.11%  0.899   6.00   0.0208 0    the same and
                                                                         ``ENERGY_THRESH=50``
sign count 3        -4.26  80  480    8.56%   0.581   8.00   0.0083 0    ``ENERGY_STOP=sign``,
                                                                         seeds 7 to 36
=================== ====== === ====== ======= ======= ====== ====== ==== ======================

The targets are a saving of at least 15% and at most three mean full
iterations. The saving counts the forward-metric and boundary accesses
together, and the decided-state column counts word reads and writes per
decoded bit. The mean full iterations were the same with early state decision
on and off in every run. "FER off" is the frame error rate of the same jobs
with early state decision off, and "lost" counts the frames that fail only
with it. No run gained a frame.

Each run of 96 frames took 3.5 to 6.2 minutes on three simulators of a
shared machine. They were made on the RTL before the engines registered
their access strobes and memory ports. The four runs at T = 80 on 96 frames
were repeated on the release RTL (3.8, 4.7, 4.3 and 2.9 minutes on three
simulators) and gave the same figures in every column. The runs at T = 50 and
the run of 480 frames below were not repeated. The top-level regression
checks counters 0 to 9 of every job against the model on the current RTL
(``make test-top``). The sign-count rule
at T = 80, which comes closest to the target, was run again on 480 other
frames in 77 minutes:

.. code-block:: text

   make energy ENERGY_STOP=sign ENERGY_SEEDS="$(seq -s ' ' 7 36)"

* At the firmware setting T = 80 no stop rule meets the 15% target. The sign
  count alone comes closest with 9.30% on seeds 1 to 6 and 8.56% on seeds 7 to
  36, and it needs 7.99 and 8.00 full iterations. The CRC stop, with or
  without the sign count, comes furthest from it with 0.08%. The target of
  three mean iterations is missed in every configuration, with 5.74 with the
  CRC stop and more without it.
* T = 50 passes 15% with the sign count alone (23.80%) and without a stop
  (18.11%), and ``make energy`` reports the target as met for those two runs.
  No frame of these 96 was lost, but the model loses six and five frames in
  1,000 at the same points (section "Saving under each stop rule"), so this
  setting does not count as meeting the target, and firmware must not use it.
* With the CRC stop, the sign count changes nothing. Every job prints the
  same ``ENERGY`` line with and without it, because the CRC passes before
  three sign-stable iterations in each of these jobs.
* The CRC-stop rows give the same per-bit figures as the runs made before
  the stop rule was a make variable.
* None of the 96 jobs of seeds 1 to 6 at -4.26 dB failed without early
  state decision, and four of the 480 of seeds 7 to 36 did (0.83%), against
  0.8% of the model's 1,000 frames there. Two of the 96 at -4.06 dB failed,
  against 2.2%. These are within the counting error of the frame counts, and
  the block runs have too few frames to show the losses that the model finds
  at T = 50.

``make energy`` judges the saving alone. It reports lost frames but does not
fail on them, and its default of 96 frames a setting is too few to show a
loss at the 1% point, so frame losses are measured in the model with ``make
esd-study``.

Without early state decision, every job read and wrote its forward-metric
arrays exactly K times per half-iteration. The block's savings lie within
two points of the model's, which were measured on other frames (section
"Saving under each stop rule": 0.07% and 2.68% with the CRC stop, with or
without the sign count, 8.07% and 22.09% with the sign count alone, 3.26% and
16.79% without a stop, at T = 80 and 50). The miss is therefore one of the
decision rule and not of the RTL. The boundary accesses do not change with
early state decision and dilute the saving slightly.

Iterations at the 1% point
--------------------------

The crc_stop run needs 5.86 full iterations at its 1% point, against a target
of at most three. ``make iter-study`` looks for what sets that figure. It runs
the floating-point decoder with an iteration limit of eight and a genie stop
(``turbo_float.py --genie``), which ends each frame after the first
half-iteration whose decisions equal the sent bits. No stop rule can end a
frame earlier without sending it in error, so the genie bounds what CRC
stopping can reach. It also runs ``dv/energy/stn_iter_study.sv``, the decode
loop of the model with the CRC stop on and a limit of eight, in three variants
on the same 1,000 frames per point:

* model, the decoder of the decoder note (the plain loop gives the same
  decoded bits and half-iterations as ``stn_job_model`` on the frames it was
  checked on),
* train, where the first half-iteration of each decoder takes its segment and
  window boundary vectors from a 32-stage training recursion over the
  neighbouring stages instead of the equiprobable vector,
* train_flip, which adds to train a CRC check of the decisions with one or two
  of the eight least reliable bits inverted when the plain check fails. Each
  pattern is checked through the CRC syndromes of its positions, without a
  second sweep.

============ =========== ====== ====== ==========
decoder      Es/N0 (dB)  frames FER    iterations
============ =========== ====== ====== ==========
float_genie  -4.40       256    0.0117 5.63
float_genie  -4.35       256    0.0039 5.19
float_genie  -4.30       256    0      4.79
float_genie  -4.26       256    0      4.59
float_genie  -4.00       256    0      3.63
float_genie  -3.80       256    0      3.10
model        -4.30       1,000  0.0170 6.11
model        -4.26       1,000  0.0100 5.83
train        -4.30       1,000  0.0140 5.88
train        -4.26       1,000  0.0050 5.60
train_flip   -4.30       1,000  0.0090 5.66
train_flip   -4.26       1,000  0.0030 5.38
============ =========== ====== ====== ==========

* An ideal stop does not reach the target. The floating-point decoder with the
  genie needs 4.6 iterations at -4.26 dB and about 5.6 at its own 1% point
  (-4.39 dB), and it still needs more than three at -3.8 dB, where the FER of
  every decoder here is far below 1%. The 1% point of a K = 6,144 turbo code
  lies in its waterfall, where the decoder needs five to six iterations, so
  three mean iterations at that point cannot be reached by stopping alone.
* The fixed-point decoder spends about 1.2 iterations more than the genie at
  -4.26 dB. Most of that difference comes from the decoder being 0.17 dB
  weaker, and a better decoder does not help the target, because it moves the
  1% point down the waterfall, where more iterations are needed.
* train and train_flip lower the iterations at -4.26 dB by 0.23 and 0.45, but
  almost only because they lower the FER. At its own 1% point (-4.29 dB by
  interpolation) train needs 5.79 iterations against 5.83. train_flip reaches
  1% just below -4.30 dB, where it needs about 5.7. The training variant is a
  gain of about 0.03 dB in the waterfall and could be built for that reason,
  but neither variant is worth building for the iteration target.
* The flipped-bit check passes words that the plain CRC would refuse, so it
  raises the rate of undetected errors. It let none through here, but in a
  separate run of 2,000 frames at -4.26 dB (the simulator of ``make
  iter-study``, ``Vstn_iter_study``, with ``+STUDY_FRAMES=1000
  +STUDY_TRAIN=32 +STUDY_FLIPS=8`` on seeds 1 and 2) it
  let one through, which is far above the rate of the plain CRC24A.

The iteration target is therefore missed by the code itself at this operating
point, not by the stop rule or the fixed-point decoder.

Radix-4 mode
------------

The reference model also runs the radix-4 arithmetic of the decoder note
(section "Radix-4 decoding"), which the next release of the engines is to
follow. We measured it against the same targets before any radix-4 RTL
exists. Without early state decision the mode gives exactly the extrinsics of
the radix-2 decoder with two segments of K / 2 stages (``r4_cross_check`` of
``make test-model``), so it differs from the decoder of the sections above
only in its segment boundaries. The systematic limit stays at 88, so the
limit costs nothing beyond the radix-2 figures.

The accuracy run simulated the float, log_map and log_map_esd sweeps at
their four points from -4.4 to -4.1 dB with the full frame counts of section
"Sweeps", 16,096 frames in 23.2 minutes on two processes of a shared machine:

.. code-block:: text

   make accuracy ACCURACY_RADIX=4 ACCURACY_JOBS=2 \
     ACCURACY_RUNS=float,log_map,log_map_esd ACCURACY_ARGS="--window -4.4 -4.1"

``ACCURACY_RADIX=4`` passes ``+FER_RADIX=4`` to the model and writes the
tables to ``build/accuracy/radix4``. The run reports max_log and crc_stop as
not run and therefore ends with a failure. At full scale the jobs keep the
seeds of the full run in section "Results", so the float points gave that
run's counts again, and the radix-4 log_map sweep decoded the frames of the
radix-2 one. A first run at ``ACCURACY_SCALE=0.5`` (other frames, 8,048 in
12.0 minutes) gave a gap of 0.172 dB (sigma 0.009 dB) with and without early
state decision.

========================================= ======= ====== ========= ====== ======= =================
quantity                                  value   sigma  quadratic target result  measured by
========================================= ======= ====== ========= ====== ======= =================
float log-MAP, Es/N0 at FER 10% (dB)      -4.351  0.005  -4.349                   ``make accuracy``
radix-4 log-MAP, Es/N0 at FER 10% (dB)    -4.178  0.004  -4.174                   ``make accuracy``
gap, radix-4 log-MAP against float (dB)   0.174   0.006  0.175     0.2    met     ``make accuracy``
radix-4 log-MAP with early state          -4.178  0.004  -4.174                   ``make accuracy``
decision (T = 80, S = 4), Es/N0 at FER
10% (dB)
gap, radix-4 log-MAP with early state     0.174   0.006  0.175     0.2    met     ``make accuracy``
decision against float (dB)
========================================= ======= ====== ========= ====== ======= =================

=========== ========== ============ =============== ============
Es/N0 (dB)  float      radix-4      radix-4         radix-2
                       log_map      log_map_esd     log_map
=========== ========== ============ =============== ============
-4.4        0.2051     0.7440       0.7440          0.7473
-4.3        0.0469     0.4067       0.4067          0.4213
-4.2        0.0078     0.1453       0.1453          0.1393
-4.1        0.0020     0.0273       0.0273          0.0273
=========== ========== ============ =============== ============

The radix-2 column repeats the log_map column of section "Points".

* The accuracy target is met in radix-4 mode, with and without early state
  decision, by 0.026 dB, about four sigma of counting error. The radix-4 gap
  lies within 0.002 dB of the radix-2 gap of 0.172 dB on the same frames.
* At T = 80 and S = 4 early state decision failed exactly the frames that
  the decoder without it failed, at every point.

For the energy targets we ran ``make esd-study`` in radix-4 mode with the CRC
stop, a limit of eight and the firmware setting T = 80, S = 4, on the full
1,000 frames a point at three points around the 1% point, and then in radix-2
mode on the same frames at -4.26 dB. The two runs took 11 and 2 minutes on
two processes:

.. code-block:: text

   make esd-study ESD_STUDY_RADIX=4 ESD_STUDY_NAME=radix4 ESD_STUDY_ES_N0="-4.30 -4.26 -4.22" \
     ESD_STUDY_THRESHOLDS=80 ESD_STUDY_STARTS=4 ENERGY_PARALLEL=2
   make esd-study ESD_STUDY_RADIX=2 ESD_STUDY_NAME=radix2 ESD_STUDY_ES_N0=-4.26 \
     ESD_STUDY_THRESHOLDS=80 ESD_STUDY_STARTS=4 ENERGY_PARALLEL=2

A state-metric access is one read or one write of an alpha vector, which in
radix-4 mode is stored once per step of two stages. The decided-state column
counts word reads and writes, a word holding four stages in radix-2 mode and
four even stages in radix-4 mode.

====== ======== ====== ========== ============= ====== ==============
Es/N0  engines  FER    iterations state-metric  saving decided-state
(dB)            off               per bit, off  T = 80 per bit, T = 80
====== ======== ====== ========== ============= ====== ==============
-4.30  radix-4  0.0260 6.095      12.189        0.05%  0.002
-4.26  radix-4  0.0080 5.845      11.690        0.08%  0.003
-4.22  radix-4  0.0010 5.576      11.152        0.07%  0.003
-4.26  radix-2  0.0080 5.856      23.424        0.07%  0.005
====== ======== ====== ========== ============= ====== ==============

No setting lost or gained a frame. Interpolating ln FER between -4.30 and
-4.26 dB puts the radix-4 1% point at -4.268 dB, which rests on 26 and 8
failed frames.

================================================= ========= ====== ======= =====================
quantity (radix-4 mode, 1% point, CRC stop)       value     target result  measured by
================================================= ========= ====== ======= =====================
mean full iterations                              5.89      3      missed  ``make esd-study``
state-metric access saving of early state         0.07%     15%    missed  ``make esd-study``
decision (T = 80, S = 4)
state-metric accesses per bit, radix-4, -4.26 dB  11.69                    ``make esd-study``
the same in radix-2 mode on the same frames       23.42                    ``make esd-study``
================================================= ========= ====== ======= =====================

* Radix-4 steps halve the state-metric accesses per bit (49.9% of radix-2 on
  the same frames, 51.3% with the boundary accesses added), with the same
  frame error count and 0.011 fewer iterations.
* Both energy targets stay missed for the reasons given above for the radix-2
  engines. The iteration count is set by the code at this point, and the
  decisions at T = 80 come too late for the CRC stop to leave them any
  half-iteration.
