Early state decision
====================

Every SISO engine contains one ``stn_esd``. It sits beside the forward unit,
at the point where a stage's normalized forward metrics are written to the
alpha array, and it implements the early-state-decision rules of the decoder
note bit-exactly. For each stage of the forward stream it decides whether the
stage is decided, gives the vector that replaces alpha for the backward unit
and tells the engine whether the alpha array is written. It also owns the
engine's decided-state memory and a small per-stage record that the backward
and extrinsic units read.

The add-compare-select loop of the forward unit is not touched. The forward
recursion always continues with the computed metrics, and impossible states
are only held at the floor in the stored vector.

.. code-block:: text

   i_start --> job flags, read of words 0 and 1
                          |
   decided-state RAM --> word slots (4 x 16 bits) --> old terms of P_j
          ^                                              |
          |          i_fwd_alpha --> candidate test --> acceptance --> o_fwd_*
          |                                              ^    |
          +------- word assembly <-----------------------+    +--> stage record
                                          this-pass loop (stages j-1, j-2)
                                                                   |
                                      i_bwd_addr, i_bit_addr ------+--> o_bwd_*, o_bit_*

Design
------

We index the forward stream by the local stage ``j`` (0 to W - 1) of the
engine's segment. Stage ``j`` is presented on ``i_fwd_alpha`` in cycle
``f_j``, and the stream is unbroken, so ``f_j = f_0 + j``. Everything about
stage ``j`` is resolved combinationally in cycle ``f_j``:

* The candidate test marks the states with ``alpha_j(s) + T >= 0``. Every
  normalized vector has a zero and ``T >= 0``, so stage ``j`` is a candidate
  exactly when one state is marked, and that state is ``c``.
* The possible set is ``P_j = P_old & F_1(N_{j-1}) & F_2(N_{j-2})``.
  ``P_old`` is formed from the decisions of earlier half-iterations at
  ``j - 2`` to ``j + 2`` (stages outside 0 to W - 1 add no term), and
  ``N_{j-1}`` and ``N_{j-2}`` are the stages accepted in this pass, kept in
  two registers. This is the only feedback path of the unit, a loop over 8-bit
  sets that is separate from the metric loop.
* In engine 0 (``i_origin``) and a half-iteration with decisions, ``P_old``
  also takes ``F_1(0) = {0, 4}`` at stage 1 and ``F_2(0) = {0, 2, 4, 6}`` at
  stage 2, because stage 0 is the known start state of the decoder note. The
  term depends only on the stage counter, so it stays out of the loop.
* The stage is accepted when decisions are enabled, ``j >= 2``, it is not
  already decided, it is a candidate and ``c`` is in ``P_j``.
* A stage that is decided (read from memory or accepted) is not written to the
  alpha array. Any other stage is written with ``alpha_j(s)`` for ``s`` in
  ``P_j`` and ``min(alpha_j(s), -128)`` for the other states.
* When stages ``j - 1`` and ``j`` are both decided, the decided bit of stage
  ``j - 1`` is ``D_j[2] ^ D_{j-1}[1] ^ D_{j-1}[0]``.

The four trellis look-ups are constant tables of eight 8-bit sets:

===== ========== ============== ========== ==============
state ``F_1``    ``F_2``        ``B_1``    ``B_2``
===== ========== ============== ========== ==============
0     {0, 4}     {0, 2, 4, 6}   {0, 1}     {0, 1, 2, 3}
1     {0, 4}     {0, 2, 4, 6}   {2, 3}     {4, 5, 6, 7}
2     {1, 5}     {0, 2, 4, 6}   {4, 5}     {0, 1, 2, 3}
3     {1, 5}     {0, 2, 4, 6}   {6, 7}     {4, 5, 6, 7}
4     {2, 6}     {1, 3, 5, 7}   {0, 1}     {0, 1, 2, 3}
5     {2, 6}     {1, 3, 5, 7}   {2, 3}     {4, 5, 6, 7}
6     {3, 7}     {1, 3, 5, 7}   {4, 5}     {0, 1, 2, 3}
7     {3, 7}     {1, 3, 5, 7}   {6, 7}     {4, 5, 6, 7}
===== ========== ============== ========== ==============

Two steps apart only half of the states are excluded, because bit ``r1`` of
a state becomes bit ``r3`` two steps later and nothing else is fixed.

Decided-state memory
--------------------

The memory is one ``stn_ram_1p`` of 768 words of 16 bits (12,288 bits, a
macro under synthesis). Word ``i`` of decoder ``d`` is at address
``384 d + i`` and holds local stages ``4i`` to ``4i + 3``, stage ``j`` in bits
``4(j mod 4) + 3`` (decided flag) down to ``4(j mod 4)`` (state), as the
decoder note defines.

A half-iteration with ``i_read`` visits each of the ``ceil(W/4)`` words of
its segment once, and reads a word only if its used flag is set. Words 0 and
1 are visited in the two cycles after ``i_start``. Word ``i >= 2`` is visited
in cycle ``f_{4i-7}``. In the following cycle the word is captured into one
of four word slots (slot ``i mod 4``), as read or, for a word that was not
read, as undecided, and the old terms of stage ``j`` are read from the slots.
Without ``i_read`` the slots are ignored and every stage counts as undecided.

The used flags are 2 x 384 flops, one per word and decoder. A decoder's flags
are cleared by the ``i_start`` of its first decision half-iteration (``i_decide``
without ``i_read``) and by reset, and a word's flag is set when the word is
written. In a half-iteration with ``i_decide`` the word of stages ``4i`` to
``4i + 3`` is assembled as the stages are resolved and written in the cycle
after its last stage, ``f_e + 1`` with ``e = min(4i + 3, W - 1)``, only if
one of its stages was accepted in this half-iteration. Undecided stages and
stages at or beyond W are written as zero. Reads fall in cycles ``f_j`` with
``j mod 4 = 1`` and writes in cycles ``f_j`` with ``j mod 4 = 0`` or after
the last stage, so a read and a write never share a cycle. A half-iteration
without ``i_decide`` neither reads nor writes.

The flags cut the memory's traffic to the words that hold decisions. Without
them every later decision half-iteration would read every word, which at the
energy target's operating point costs more accesses than the decided stages
save in the forward-metric arrays.

The gained flag of the word being assembled (``gained_r``) and the capture
flag of a word read (``capture_used_r``) have no reset. Each is loaded when
its stage or word is taken and is written before it is used, and the
netlist test from X finds every control output known after reset
(implementation note, section "Netlist tests"). They still break the rule
that control state is reset.

Stage record
------------

The stage record is a flop array of 64 entries, addressed like the alpha
array (``j mod 64``). In cycle ``f_j`` entry ``j`` is written with the decided
flag and state of stage ``j`` and a cleared bit, and entry ``j - 1`` gets its
decided bit when one is derived. The backward unit reads the decided flag
combinationally in the cycle of its alpha-array read request, to suppress
that read, and the decided bit one cycle later. The bit then waits a cycle in
the engine and meets its stage at the input of the extrinsic unit.

Timing
------

All times are cycles, with ``s`` the cycle of ``i_start``. In ``stn_siso``
the forward stream is the record stream of the forward unit, so ``f_j =
t_0 + j + 5`` for the first input ``t_0 >= s + 1``.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Event
     - Cycle
   * - ``i_start`` samples ``i_dec``, ``i_seg_len``, ``i_thresh``,
       ``i_decide``, ``i_read``, ``i_origin``
     - ``s``
   * - first stage ``i_fwd_valid``
     - ``f_0 >= s + 3``, then W consecutive cycles
   * - ``o_fwd_*`` of stage ``j``
     - ``f_j``, combinational from ``i_fwd_alpha`` and registers
   * - memory read of word 0, word 1
     - ``s + 1``, ``s + 2``, with ``i_read`` and the word's used flag only
   * - memory read of word ``i >= 2``, ``4i < W``
     - ``f_{4i-7}``, with ``i_read`` and the word's used flag only
   * - memory write of word ``i``
     - ``f_e + 1``, ``e = min(4i + 3, W - 1)``, with ``i_decide`` and a
       stage of the word accepted in this half-iteration
   * - ``o_bwd_decided``, ``o_bwd_state`` of stage ``j``
     - valid for ``i_bwd_addr = j mod 64`` in cycles ``f_j + 1`` to
       ``f_j + 64``
   * - ``o_bit_valid``, ``o_bit`` of stage ``j``
     - valid for ``i_bit_addr = j mod 64`` in cycles ``f_j + 2`` to
       ``f_j + 64``

In ``stn_siso`` the backward unit requests the array read of stage ``k`` in a
cycle ``R`` of ``f_k + 1`` to ``f_k + 63``, drives ``i_bwd_addr`` in that
cycle and ``i_bit_addr`` in cycle ``R + 1``, so both reads fall inside their
windows. The arrays themselves are read in cycle ``R + 1``, after the port
registers of the engine.

``i_flush`` and the reset clear the acceptance loop, the stream counter, the
pending word write and the read schedule in the same edge. The memory is never
enabled while ``i_rst_n`` is low.

Ports of ``stn_esd``
--------------------

``stn_esd`` has no parameters. Inputs marked "sampled" are taken with
``i_start`` and need only be stable in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Port
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - 1, 1
     - Engine clock and synchronous active-low reset
   * - ``i_flush``
     - 1
     - Pulse, drops the half-iteration, clears all control state
   * - ``i_start``
     - 1
     - Pulse, starts a half-iteration. Never while a forward stream or a word
       write is pending
   * - ``i_dec``
     - 1
     - Decoder, 0 for decoder 1. Sampled
   * - ``i_seg_len``
     - ``SEG_W``
     - Segment length W, 10 to 1,536. Sampled
   * - ``i_thresh``
     - ``ESD_THRESH_W``
     - Threshold T, 0 to 255. Sampled
   * - ``i_decide``
     - 1
     - Decisions in this half-iteration. Sampled
   * - ``i_read``
     - 1
     - Read the decided-state memory, a later decision half-iteration of the
       decoder. Requires ``i_decide``. Sampled
   * - ``i_origin``
     - 1
     - Engine 0, whose stage 0 is the block's known start state. Sampled
   * - ``i_fwd_valid``
     - 1
     - Stage ``j`` of the forward stream, W consecutive cycles per
       half-iteration
   * - ``i_fwd_alpha``
     - ``metric_vec_t``
     - Normalized ``alpha_j``, every state in [-511, 0] with a zero
   * - ``o_fwd_write``
     - 1
     - Write the alpha array for stage ``j``, ``i_fwd_valid`` and not decided
   * - ``o_fwd_alpha``
     - ``metric_vec_t``
     - Vector written for stage ``j`` (``alpha_j`` held at the floor outside
       ``P_j``)
   * - ``o_fwd_decided``
     - 1
     - Stage ``j`` is decided, earlier or in this pass
   * - ``o_fwd_accept``
     - 1
     - Stage ``j`` is accepted in this pass
   * - ``o_fwd_state``
     - ``STATE_W``
     - ``D_j``, meaningful only with ``o_fwd_decided``
   * - ``i_bwd_addr``
     - ``BUF_ADDR_W``
     - Stage-record address of the backward read
   * - ``o_bwd_decided``, ``o_bwd_state``
     - 1, ``STATE_W``
     - Decided flag and state at ``i_bwd_addr``, combinational
   * - ``i_bit_addr``
     - ``BUF_ADDR_W``
     - Stage-record address of the decided-bit read
   * - ``o_bit_valid``, ``o_bit``
     - 1, 1
     - Decided bit ``u_j`` at ``i_bit_addr`` and whether there is one,
       combinational
   * - ``o_acc_decided_rd``, ``o_acc_decided_wr``
     - 1, 1
     - The memory's read and write enables

Early-state-decision ports of ``stn_siso``
------------------------------------------

The three job inputs are sampled with ``i_start``, like the other
half-iteration inputs. The scheduler sets ``i_esd_decide`` when the job has
early state decision on and ``h >= 2S - 1``, and ``i_esd_read`` when it is on
and ``h >= 2S + 1``.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Port
     - Type
     - Meaning
   * - ``i_esd_thresh``
     - ``ESD_THRESH_W``
     - Threshold T
   * - ``i_esd_decide``
     - 1
     - Decisions in this half-iteration
   * - ``i_esd_read``
     - 1
     - Read the decided-state memory
   * - ``o_acc_metric_rd``, ``o_acc_metric_wr``
     - 1, 1
     - Alpha array read and write enables
   * - ``o_acc_decided_rd``, ``o_acc_decided_wr``
     - 1, 1
     - Decided-state memory read and write enables
   * - ``o_acc_boundary_rd``, ``o_acc_boundary_wr``
     - 1, 1
     - Boundary memory read and write enables

The strobes come from registers in the engine's gated clock domain. While
the engine clock runs, a strobe is high in exactly the cycles that follow a
cycle in which its wrapper enable is high. It is low in the cycle after reset
and holds its value while the engine clock is stopped. A counter on the
ungated clock must count a strobe only in the cycle after one in which the
engine clock was enabled. The top level keeps that enable in a register for
each engine (``engine_clocked_r``). The engine registers the strobes because
the decided-stage logic settles the alpha enables late in the cycle, and the
path from ``u_esd.stage_r`` to an unregistered ``o_acc_metric_wr`` left no
margin for the output delay of a unit port.

Engine integration
------------------

The engine ties ``i_origin`` to its ``FIRST`` parameter. It connects the record
stream of the forward unit to ``i_fwd_*`` and
writes ``o_fwd_alpha`` to the alpha array under ``o_fwd_write``. The
normalization file and the stage buffer are still written for every stage,
because the backward recursion needs them. The alpha-array read of a stage
is suppressed when ``o_bwd_decided`` is set, and three cycles later, when the
registered read data would reach the extrinsic unit, the implied vector
replaces it, 0 at ``D_k`` and -128 elsewhere.
Note that a stored vector can lose its zero, when the largest state lies
outside ``P_j``, so the backward unit only checks that what it reads lies in
[-511, 0].

The stage buffer carries the decided flag read with the a-priori (0 in the
first half-iteration of a job). The extrinsic unit applies the precedence of
the decoder note in its output register:

#. own decided bit ``u``: extrinsic ``u ? -127 : 127``, hard bit ``u``,
   decided flag 1,
#. otherwise a flagged word read: extrinsic ``h ? -127 : 127`` with the hard
   bit ``h`` read, decided flag 1,
#. otherwise the computed word with decided flag 0.

The changed flag is ``hard != h`` in every case, and 1 in the first
half-iteration of the job. The second rule rebuilds the flagged word from its
hard bit, which gives the word read unchanged because every flagged word the
block writes has that form.

With ``i_esd_decide`` low nothing is decided, ``P_j`` holds every state and
the memory is idle, so the engine's outputs are those of the engine without
early state decision. The latency from the first input to ``o_done`` stays
``W + L0 + 12`` (SISO engines note, section "Latency").

Boundary memory
---------------

The boundary-memory accesses of a window boundary are kept even when the
stage at the boundary is decided. The boundary memory holds backward
metrics, the beta that window ``w + 1`` ended with, and the decoder note
stores it exactly as the backward recursion produced it. Early state decision
replaces only the forward metrics of a decided stage by the implied vector,
and the backward recursion is unchanged, so a decided boundary stage still has
a computed beta in which the seven other states keep their own values.

Those values are used. They enter the extrinsic of the stage before the
boundary through ``b(s')`` for every next state, not only ``D_k``, and they
start the backward recursion of the whole window ``w``. Replacing the stored
beta by an implied vector would therefore change decoded values. It would
need a new rule in the decoder note, the same rule in the reference model and
a new accuracy run against the 0.2 dB accuracy target, which is not
a small or safe change to make in the engine alone.

The gain would also be small. A window of 32 stages makes one boundary read
and one write against up to 64 alpha-array accesses, so even with every
boundary decided the boundary accesses are about 3% of the state-metric
accesses. The forward segment boundary (the alpha received from engine
t - 1) sits in flops, not in the boundary memory, and is not counted.

Assertions
----------

``stn_esd`` ends with these concurrent assertions:

* the decided-state memory is never read and written in one cycle,
* ``i_start`` never comes while a stream or a word write is pending,
  ``i_read`` only with ``i_decide``, and ``i_fwd_valid`` on W consecutive
  cycles,
* no stage with ``j < 2`` is accepted, and nothing is accepted without
  ``i_decide``,
* a decided stage never has ``o_fwd_write`` set,
* when stages ``j - 1`` and ``j`` are both decided, ``D_j`` is in
  ``F_1(D_{j-1})``, and when ``j - 2`` and ``j`` are, ``D_j`` is in
  ``F_2(D_{j-2})``,
* in engine 0, stage 2 is decided only in an even state, ``F_2(0)``,
* a derived decided bit agrees with its two states, so the branch from
  ``D_{j-1}`` with input ``u_{j-1}`` ends in ``D_j``,
* every accepted state has ``alpha_j(c) = 0`` and all other states below
  ``-T``.

The two reachability assertions also cover decisions read from the memory,
so they hold only while the words read are ones this unit wrote earlier in
the job. The used flags make this true in the block, because a word is read
only after this job wrote it and the flags are cleared by the first decision
half-iteration of each decoder. A formal proof of ``stn_esd`` alone must
still assume that the memory returns what was written, for example by
starting each decoder with a pass without ``i_read``.

``stn_siso`` adds that a stage decided in the record is never read from the
alpha array and a decided stage of the forward stream never written, that an
accepted state is the zero of its computed vector, that every flagged output
word carries ±127 in agreement with its hard bit, and that nothing flagged is
read in the first half-iteration of a job.

Verification
------------

``make test-siso`` runs the engine testbench against ``stn_siso_model`` with
early state decision on and off. The cases with decisions cover K = 40, 136,
256, 512, 1,000 and 6,144, both modes, thresholds 0 to 255, start iterations
1 and 2, saturated channel values (the high-SNR case of the acceptance check),
an abort and a reset in a decision half-iteration, and stale decided flags in
the first half-iteration. Every output word (extrinsic, hard bit, changed and
decided flags) and the per-engine count of every access strobe are compared
with the model.

The seed 1, latency and timing rows below were run on the RTL with the
registered memory ports of the engine. The seed 2 row and the two top-level
rows come from earlier runs, the top-level ones while the regression list
held 50 runs. ``make test-siso`` on both seeds and ``make test-top`` on its
118 runs pass (one listed known issue fails as listed) in an earlier CI run
(the last one is in the test plan, section "CI run").

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``make test-siso``, seed 1, 47 cases
     - 214 passed, 0 failed, 20,059 stages decided
   * - ``make test-siso``, seed 2, 47 cases
     - 214 passed, 0 failed, 20,234 stages decided
   * - ``make test-siso``, latency at K = 6,144, decisions on
     - 1,580 cycles from the first input to ``o_done`` (W + 44)
   * - ``make timing-siso``, forward and backward loop slack
     - 8.702 and 8.649 ns with the unit, its start-state term and the port
       registers of the engine's memories
   * - ``make timing-siso``, worst setup slack of the engine
     - 6.518 ns, in the max-star trees of the extrinsic unit, so every path
       through ``stn_esd`` has at least that much
   * - ``make test-top``, the ``esd_*`` runs of
       ``dv/tests/cases/regression.list``
       (``esd_random`` and ``esd_k40`` on seeds 1 and 2, ``esd_crc_fail``,
       ``esd_high_snr``, ``esd_conflict``, ``esd_back_to_back`` and
       ``esd_after_reset`` on seed 1)
     - 9 passed, 0 failed, no job differed from the reference model
   * - top level, the other 41 runs of the same list (``dv/tb/run_list.sh``,
       as ``make test-top`` runs it)
     - 41 passed, 0 failed

Unit testbench and proof
~~~~~~~~~~~~~~~~~~~~~~~~

``make test-esd`` builds ``dv/unit/esd/tb_stn_esd.sv``, four units side by
side like the four engines, and drives them in lockstep with the cycle timing
of the port table. Expected values come from ``stn_esd_model``. The testbench
replays each pass in forward order with the model's possible set, candidate
test, stored vector, decided bit and word packing, and applies the memory
rules of the decoder note. In every cycle it checks:

* ``o_fwd_decided``, ``o_fwd_accept``, ``o_fwd_state`` and ``o_fwd_write`` of
  every stage, and ``o_fwd_alpha`` of every written stage,
* ``o_bwd_decided``, ``o_bwd_state``, ``o_bit_valid`` and ``o_bit`` whenever
  the address names an entry inside its window, at the addresses the backward
  unit uses during its reads and at random ones in every other cycle,
* ``o_acc_decided_rd`` and ``o_acc_decided_wr`` against the cycles of the
  timing table, which fixes their counts as well, and no strobe in reset.

The words in the memory are not visible at the ports. They are checked
through the stages that a later pass reports as decided. For blocks decoded
in the model, the decided state of every stage and the word counts of every
engine are also compared with ``stn_siso_model``, so the replay and the
model's decoder check each other.

Forward metrics come from two sources. Random vectors keep the stored-alpha
rule (every state in [-511, 0], exactly one zero) and follow one trellis path
per engine and job. A tenth of the zeros lie off the path, and some vectors
put their second value on the threshold, just below it, or at a second zero.
Decoded blocks come from ``stn_siso_model`` with early state decision on, so
later passes see the decided bits of earlier ones. The pass inputs carry
random values outside the start cycle, and a quarter of the jobs start every
stream three cycles after its start and every pass right after the last.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Case
     - Jobs
     - Contents
   * - ``k40_random``
     - 12
     - K = 40, random vectors, thresholds 0 to 120 with 0 and 255 often, start
       iteration 1 to 3, up to 16 half-iterations
   * - ``siso_strong``
     - 4
     - K = 40, 128, 1,024 and 6,144, saturated channel values, T = 40, decisions
       from half-iteration 1 (the high-SNR case of DR3)
   * - ``siso_noisy``
     - 4
     - K = 40, 256, 1,056 and 6,144 at Es/N0 of -4 to 0 dB, T = 8 to 60, start
       iteration 1 to 3
   * - ``pair_first``, ``pair_second``
     - 2 + 2
     - one K, the second job deciding from iteration 1 on the words the first
       left behind (DR2)
   * - ``random_k``
     - 6
     - K drawn from the whole LTE table, random vectors
   * - ``esd_off``, ``start_beyond_limit``
     - 2
     - nothing decided, vectors unchanged, no memory access
   * - ``reset_mid``, ``flush_mid``, ``after_cut``
     - 6 + 6
     - a reset of one to three cycles or a flush during the stream or the
       record reads of a pass, at K = 40 and 6,144, and the next job in the
       first cycle after it
   * - ``start_state``
     - 4
     - K = 40 (three jobs) and 6,144, every vector strong from the first stage,
       engine 0 on a path from state 4 to 7, so its stage-2 candidates are odd
       and must be rejected and its stage-1 vectors are held at the floor
       outside ``{0, 4}``

The first job of a run decides from iteration 1 on the memory as it came out
of power-up, because the simulator starts every array random. The
testbench's own replay applies the known start state to engine 0. Two cover
points, a stage-2 candidate rejected by it and a stage-1 vector it changes,
must be hit in every run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``make test-esd``, seed 1
     - 48 passed, 0 failed, 3,644,192 checks, 57 stage-2 candidates
       rejected by the start state
   * - ``make test-esd``, seed 2
     - 48 passed, 0 failed, 2,575,291 checks, 64 rejected
   * - ``make test-esd``, seed 3
     - 48 passed, 0 failed, 3,661,303 checks, 67 rejected
   * - ``make test-esd``, seed 1, unit without the start-state term
     - 14 passed, 34 failed, every ``start_state`` job among the failures
       (run with assertions off, since ``a_vector`` stops it otherwise)

Reachability properties
~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/esd/stn_esd_props.sv`` states the block's reachability property on
the ports of ``stn_esd``. ``dv/unit/esd/stn_esd_bind.sv`` binds it to every
instance, and ``test-esd``, ``test-siso`` and the top-level testbench compile
the bind. The checker follows the forward stream, keeps for each decoder the
states the unit reported in the job, and keeps a copy of the stage record.
Each property is a clocked assertion of one expression, so Verilator and
SymbiYosys read the same file.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Rule
   * - ``a_reach_back``
     - a decided stage lies in ``F_1`` of a decided stage ``j - 1`` and in
       ``F_2`` of a decided stage ``j - 2`` of the same pass, where engine 0
       counts stage 0 as decided in state 0
   * - ``a_reach_ahead``
     - a decided stage lies in ``B_1`` and ``B_2`` of stages ``j + 1`` and
       ``j + 2`` decided in earlier passes
   * - ``a_accept``
     - an accepted stage has ``j >= 2``, was not decided, passes the threshold
       test and lies in ``P_j``
   * - ``a_persist``, ``a_no_phantom``
     - a stage decided earlier in the job is reported decided with its state,
       and nothing else is reported as decided earlier (DR2)
   * - ``a_off``, ``a_write``, ``a_state``, ``a_vector``
     - nothing decided without ``i_decide``, the alpha array written exactly
       for undecided stages with the vector held at the floor outside
       ``P_j``, and state 0 for undecided stages
   * - ``a_record``, ``a_bit``
     - the record reads back the forward stream, and a decided bit comes from
       two decided neighbours of one pass and equals the input of their branch
   * - ``a_memory``, ``a_counts``
     - one access a cycle and none in reset, reads only in a reading pass, and
       a whole pass reads the words that held a decision when it started and
       writes the ones that gained a decision
   * - ``a_read_order``, ``a_start``
     - the rules for the environment: ``i_read`` only after the decoder's first
       decision pass of the job and with its W, no start during a stream

With the bind compiled in, ``make test-siso`` and the nine top-level
``esd_*`` runs listed above finish with no assertion failing.

Formal proof
~~~~~~~~~~~~

``make formal-esd`` runs SymbiYosys on ``dv/formal/esd/stn_esd_formal.sv``,
which holds one ``stn_esd`` at W = 10 (K = 40) or W = 20 (K = 80) and
instances the same checker. W = 10 has a partial last word, and W = 20 has
five words, so the read-ahead reads words in mid-stream and reuses a word
slot. The harness resets the unit in
cycle 0 and allows a reset or a flush in any later cycle. It starts passes
with any decoder, threshold and ``i_decide``, and sets ``i_read`` only after
the decoder's first decision pass of the job, as the scheduler does. Each
stream begins three or more cycles after its start, the forward metrics are
unconstrained apart from the stored-alpha rule, and the record is read at
any address up to W + 1. ``i_origin`` is free in cycle 0 and then held, so
the proof covers engine 0 and the other engines. The RAM wrapper is replaced
by ``dv/formal/esd/stn_ram_1p_formal.sv``, a behavioural RAM with the
wrapper's ports that keeps the words of one segment for each decoder and
starts unconstrained, so every word holds an arbitrary value until the unit
writes it. It also asserts the single-port rule and that the unit touches no
other word. The wrapper's own mapping is tested by ``test-prim``.

The proof is unbounded, by k-induction. A bounded check from reset would need
several whole passes to reach decisions read back from the memory, and at
depth 44 it did not finish in 40 minutes. Instead the harness asserts
invariants that tie every long-lived register to the position in the pass,
so the induction step cannot start from a state the unit never reaches. The
harness keeps a copy of the checker's decisions as they stood when the pass
started, and asserts that:

* the unit's stage counter, read-ahead schedule, capture register, word slots
  and RAM read data agree with the harness and hold the pass-start decisions,
* the acceptance registers, the decided-bit registers and the checker's
  neighbour view hold the decisions of stages ``j - 1`` and ``j - 2``,
* the word being assembled, the pending word write, every used flag and
  every memory word of a decoder with decisions hold the checker's decisions
  (pass-start ones until the word is written back),
* the checker's decisions of each decoder are consistent among themselves
  (pairs one and two stages apart, stage 2 even in engine 0, nothing below
  stage 2),
* the access counters of the checker and the stage record agree with the
  unit, and every stored pair with a decided bit is one trellis branch.

These invariants refer to internal signals and to the harness's schedule,
so they are proof lemmas of the harness, proved together with the checker. They
are not bound in simulation. The block's properties are the checker's
assertions above, which every simulation with ``stn_esd`` runs.
The harness reads the unit with ``SYNTHESIS`` undefined, so the unit's own
assertions are proved as well.

.. list-table::
   :header-rows: 1
   :widths: 12 42 22 12 12

   * - Task
     - Assertions
     - Method
     - Result
     - Run time
   * - ``prove_w10``
     - every checker assertion (``a_accept`` to ``a_start``, 15), the 16
       assertions of ``stn_esd``, the two RAM rules and the harness invariants
       (287 once the loops are unrolled), W = 10
     - k-induction, depth 4, smtbmc with yices
     - PASS
     - 93 s
   * - ``prove_w20``
     - the same at W = 20 (427 harness invariants unrolled)
     - k-induction, depth 4, smtbmc with yices
     - PASS
     - 148 s
   * - ``cover``
     - three cover points: a later pass accepts a stage next to an earlier
       decision while a decided bit is read (step 24), engine 0 rejects an
       odd stage-2 candidate (step 7), engine 0 accepts stage 2 (step 7)
     - smtbmc with yices, depth 40, W = 10
     - PASS
     - 75 s

The whole target took 149 s of wall time (``make formal-esd``, ``sby -j 2``)
on a shared machine with a load average near 30. The target fails unless
every task reports PASS, and it stops a run after 20 minutes.

We checked that the proof is not vacuous with three deliberate test bugs, each
applied to a copy of the unit. The copies had no start-state term, one set of
the ``B_1`` look-up cleared, or the possible set left out of the acceptance.
Each time the W = 10 proof failed (``a_vector``, ``a_vector``, and
``a_accept`` with ``a_reach_ahead``).

The proof covers one engine. Engines decide only in their own segments, the
possible set never looks past a segment edge, and no stage with ``j < 2`` is
decided. Decided stages of neighbouring segments are therefore at least three
stages apart, and three inputs set all three register bits, so every state
reaches every other state over such a gap. A decided bit needs stages ``j``
and ``j + 1`` of one segment. The property of the whole constituent decoder
is therefore the property of each segment, which the proof covers at W = 10
and 20 and the simulations at the W of the jobs they run.

Decided bits that arrive from the other decoder (DR4) are not an input of
``stn_esd``. The engine and top-level tests above exercise them.
