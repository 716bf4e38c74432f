SISO engines
============

The decoder has four ``stn_siso`` engines. Engine ``t`` owns stages ``tW`` to
``tW + W - 1`` of the constituent decoder that runs, and all four start
together and step in lockstep. Each engine is a radix-2, 8-state sliding-window
MAP decoder with the normalized log-domain recursions of J. Lindblom, *Turbo
Decoding with Early State Decisions*, Linköping University, 2008 (Chapter 3).
The arithmetic is the bit-exact one of the decoder note, and this note covers
the hardware that implements it.

.. code-block:: text

   i_in --> fwd: branch metrics, alpha loop, normalization --+--> o_seg_alpha
                                                            |
                       alpha array  n_k file  stage buffer <-+   (ping-pong by window)
                            |          |          |
   boundary memory -----> bwd: beta loop, window sequence ----> o_seg_beta
   tail / exchange ----->   |
                            v
                       ext: relative beta, max-star trees, scaling --> o_out

The RTL is split into ``stn_siso`` (control, memories, start vectors),
``stn_siso_fwd``, ``stn_siso_bwd``, ``stn_siso_acs`` (the eight-state
add-compare-select used by both recursions), ``stn_siso_ext``,
``stn_siso_tail`` and the package ``stn_siso_pkg``. Each engine also contains
one ``stn_esd`` for early state decision, described in its own note. The file
list is ``rtl/siso/siso.f``, which needs ``rtl/esd/esd.f`` beside it.

Ports
-----

Parameters ``FIRST`` and ``LAST`` mark engines 0 and 3. ``FIRST`` also tells
``stn_esd`` that stage 0 of the segment is the known start state. The per-job inputs
are sampled with ``i_start``, so they only need to be stable in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Port
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - 1, 1
     - Gated engine clock and synchronous active-low reset
   * - ``i_mode``
     - ``dec_mode_e``
     - Log-MAP or max-log
   * - ``i_scale``
     - ``SCALE_W``
     - Max-log extrinsic scale, 1 to 16 in 1/16
   * - ``i_seg_len``
     - ``SEG_W``
     - Segment length W, 10 to 1,536
   * - ``i_tail``
     - 12 x ``CH_W``
     - Tail values, index ``4 * stream + (n - K)``. Read by engine 3 only
   * - ``i_start``
     - 1
     - Pulse, starts a half-iteration. Ignored unless the engine is idle
   * - ``i_dec``, ``i_first_job``, ``i_first_dec``
     - 1 each
     - Decoder (0 for decoder 1), first half-iteration of the job, first
       half-iteration of the decoder. Sampled with ``i_start``
   * - ``i_esd_thresh``, ``i_esd_decide``, ``i_esd_read``
     - ``ESD_THRESH_W``, 1, 1
     - Early-state-decision threshold, decisions in this half-iteration, read
       the decided-state memory. Sampled with ``i_start``
   * - ``i_abort``
     - 1
     - Pulse, drops the half-iteration. From the next cycle the engine is idle
       and sends no output and no ``o_done``
   * - ``i_in_valid``, ``i_in``
     - 1, ``siso_in_t``
     - W stages in forward order on consecutive cycles, the first one at
       least one cycle after ``i_start``
   * - ``o_out_valid``, ``o_out``
     - 1, ``siso_out_t``
     - W stages, window 0 from its last stage down to its first, then
       window 1, and so on
   * - ``o_done``
     - 1
     - Pulse in the cycle after the last output
   * - ``o_seg_alpha_valid``, ``o_seg_alpha``
     - 1, ``metric_vec_t``
     - ``alpha_{(t+1)W}``, to engine t + 1
   * - ``o_seg_beta_valid``, ``o_seg_beta``
     - 1, ``metric_vec_t``
     - ``beta_{tW}``, to engine t - 1
   * - ``i_seg_alpha_valid``, ``i_seg_alpha``
     - 1, ``metric_vec_t``
     - From engine t - 1. Unused in engine 0
   * - ``i_seg_beta_valid``, ``i_seg_beta``
     - 1, ``metric_vec_t``
     - From engine t + 1. Unused in engine 3
   * - ``o_acc_metric_rd``, ``o_acc_metric_wr``
     - 1, 1
     - Alpha array read and write enables
   * - ``o_acc_decided_rd``, ``o_acc_decided_wr``
     - 1, 1
     - Decided-state memory read and write enables
   * - ``o_acc_boundary_rd``, ``o_acc_boundary_wr``
     - 1, 1
     - Boundary memory read and write enables

The receive ports of the segment exchange are not in the unit list of the
microarchitecture note, which only names the senders. The top connects
``o_seg_alpha`` of engine t to ``i_seg_alpha`` of engine t + 1 and
``o_seg_beta`` of engine t to ``i_seg_beta`` of engine t - 1.

Forward unit
------------

An input stage is registered, and the next cycle forms ``G = sat(Ls + La,
88)`` and the branch table. The table holds the four branch metrics indexed by
``{u, p}`` and the four differences ``gamma(u, p) - gamma(!u, !p)``. The two
branches into a state (and out of a state) always form such a complementary
pair, so the comparison of an add-compare-select takes one precomputed
difference and runs beside the two sums:

* ``d = m_first - m_second + diff``, modulo 1,024,
* result ``(d < 0 ? m_second + g_second : m_first + g_first) + T(d)``.

The loop register holds the forward metrics without normalization. Every
comparison and the correction depend on modular differences only, so the
maximum ``O_k`` of the eight loop metrics, the stored ``alpha_k = A_k - O_k``
and ``n_k = O_{k+1} - O_k`` are formed in two pipeline stages after the loop.
They are bit-identical to a subtraction of ``n_k`` inside the loop. The loop
itself is one stage of 10-bit adders, a comparison, a multiplexer and the
correction add.

Stage ``j`` (counted from the first input in cycle 0) leaves the forward
unit in cycle ``j + 5`` and is written to the arrays in cycle ``j + 6``,
after the port registers of the memories: the stored vector of ``stn_esd``
to the alpha array unless the stage is decided, ``n_k`` to the normalization
file and ``{decided, hard, Lp, G}`` to the stage buffer, all at address
``j mod 64``, so the window parity selects the half. ``alpha_W`` leaves on
``o_seg_alpha`` in cycle ``W + 5``. The flags read with the a-priori are
zero in the first half-iteration of a job.

Early state decision changes nothing inside the loop. It sees each
normalized ``alpha_j`` in the cycle of its write and holds impossible states
at the floor in the stored copy only.

Backward unit
-------------

The backward unit runs W steps without a break, window 0 first and each window
from its last stage down. It starts in the cycle in which the last stage of
window 0 is written, so step ``b`` requests its read in cycle ``L0 + 5 + b``,
with ``L0 = min(W, 32)``, and the arrays are read one cycle later from the
port registers. Writes pass the same registers, so for full windows the read
of window ``w`` at address ``31 - i`` falls in the same cycle as the forward
write of window ``w + 1`` at address ``i``. A half is therefore read at every
address one cycle or more before the forward unit writes it again, and the two
ports never meet on one address. The last window, partial or not, follows
without a gap.

A step passes these stages after its request in cycle ``R``:

* ``R + 1``: the arrays are read,
* ``R + 2``: the branch metrics are formed from ``n_k`` and the stage buffer,
* ``R + 3``: the beta loop takes the branch metrics, and the alpha read data,
  held in its own register, goes to the extrinsic unit with the stage.

The alpha-array read of a decided stage is suppressed, and in cycle ``R + 3``
the implied vector (0 at the decided state, -128 elsewhere) replaces the
registered read data. The four branch metrics have ``n_k`` already subtracted,
so the beta loop has the same shape as the alpha loop. In the first step of a
window the loop register takes the window's start vector instead of the result
of the previous step, and that result leaves through the window-end register.

Extrinsic unit
--------------

Four register stages follow the beta loop:

#. ``lambda(s, u) = alpha_k(s) + gp(s, u) + (beta_{k+1}(s') - beta_{k+1}(0))``
   for the 16 branches, 12 bits,
#. the first two levels of both max-star trees,
#. the last level and ``Le = M_0 - M_1``,
#. the hard decision ``G + Le < 0``, the changed flag, and ``sat(Le, 127)`` or
   ``sat((Le * S + 8) >>> 4, 127)`` into the output register.

The output register applies the precedence of the decoder note. The stage's
own decided bit, read from the stage record of ``stn_esd`` in the cycle of
the array read and carried beside the stage, gives a flagged word. Otherwise
a flagged word read is passed on, rebuilt from its hard bit. Otherwise the
computed word is written with a decided flag of 0.

Start vectors and boundaries
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Vector
     - Source
   * - Forward start
     - Engine 0: ``(0, -128, ..., -128)``. Others: the alpha received from
       engine t - 1 in the last half-iteration of the same decoder, or zero in
       the decoder's first half-iteration
   * - Window ``w < NW - 1``
     - Boundary memory entry of window ``w + 1``, or zero in the decoder's
       first half-iteration
   * - Last window
     - Engine 3: the tail vector. Others: the beta received from engine
       t + 1 in the last half-iteration of the same decoder, or zero in the
       decoder's first half-iteration

The boundary memory holds one vector per window and decoder at address
``48 * dec + w``. Window ``w`` reads entry ``w + 1`` in the cycle in which
the read of its first stage is requested, one cycle ahead of the array read,
because the vector passes the read-data register before the beta loop takes
it. The backward unit announces each window start a cycle early for this
(``o_win_next``). Window ``w >= 1`` writes its final beta (the beta at its
first stage) to entry ``w`` four cycles after the next window has read, so a
read and a write never share a cycle. In a decoder's first half-iteration the
memory is written but not read.

Engine t - 1 needs its old copy of ``beta_{tW}`` for its own last window, long
after engine t has sent the new one at the end of window 0. The received
vector therefore waits in a holding register and replaces the stored one when
the half-iteration finishes. The engines run in lockstep, so the vector always
arrives at the end of window 0, long before the finish, and the store takes
the holding register at every finish without a flag. The received alpha is written to its store at
once, because engine t + 1 took its start vector at the start of the
half-iteration.

Engine 3 computes the tail vector from the six tail values of the decoder,
taken at ``i_start``. It is ready four cycles later, well before the last
window is announced (at least 15 cycles after ``i_start``).

In the first half-iteration of a job the a-priori value and the hard bit of
every input are replaced by zero, and every changed flag is 1.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 22 20 22 36

   * - Memory
     - Wrapper
     - Size
     - Accesses per stage and half-iteration
   * - alpha array
     - ``stn_ram_2p``
     - 64 x 80 (5,120 bits)
     - one write, one read
   * - ``n_k`` file
     - ``stn_ram_2p``
     - 64 x 10
     - one write, one read
   * - stage buffer
     - ``stn_ram_2p``
     - 64 x 16
     - one write, one read
   * - boundary memory
     - ``stn_ram_1p``
     - 96 x 80 (7,680 bits)
     - one read and one write per window
   * - decided-state memory (in ``stn_esd``)
     - ``stn_ram_1p``
     - 768 x 16 (12,288 bits)
     - at most one read and one write per four stages

Every enable is high only in cycles with an access, and held low while
``i_rst_n`` is low. The alpha array skips the write and the read of every
decided stage.

Under synthesis the wrappers build the alpha array from three
two-port 64 x 32 macros without bit masks, because every write is a whole
word, and the boundary memory from five single-port 256 x 16 macros, of which
three eighths of the words are used. The decided-state memory is one
single-port macro. The other two arrays stay in flops.

Every input of the alpha array, the ``n_k`` file, the stage buffer and the
boundary memory comes from a register of that memory, and the read data of
the alpha array and of the boundary memory is registered before any logic.
The macro address and data pins are therefore driven by flops, each macro
output loads one flop, and the layout can place each group of registers
beside its macros. This costs one cycle of latency. Note that:

* the address and enable registers are separate copies for each memory, and
  their ``always_ff`` blocks carry the ``keep`` attribute, because Yosys
  merges registers with the same input,
* the wrappers give all tiles of a memory one address net, so one flop drives
  the three alpha macros or the five boundary macros,
* each enable passes one AND gate with ``i_rst_n`` after its register,
  because the register is unknown until the first clock edge in reset and
  the wrappers check every access from cycle 0,
* Yosys folds the read address registers of the two flop arrays into their
  read ports and builds one shared address register again, which drives
  standard cells only.

The segment stores ``seg_alpha_store`` and ``seg_beta_store`` (one vector per
decoder) are registers but do not carry the ``_r`` suffix.

Control, abort and reset
------------------------

The engine is idle or running. ``i_start`` is taken only when idle, and the
engine returns to idle when the last output leaves. ``i_abort`` and the reset
clear the state, every valid bit of the three pipelines and the memory enable
registers in the same edge, so no access follows an abort and a start in the
next cycle finds empty pipelines. Stored vectors and memory contents are not
reset, and the flags of the next job's first half-iteration make them unused
until they are rewritten.

The shifts of the implied vector and the decided bit (``implied_r``,
``implied_state_r`` and ``bit_valid_r``) and the start select
``start_from_segment_r`` steer the engine but have no reset. Each is written
before it is used, and the netlist test from X finds every control output
known after reset (implementation note, section "Netlist tests"). They still
break the rule that control state is reset.

Latency
-------

From the first input to ``o_done`` a half-iteration takes ``W + L0 + 12``
cycles, which is ``W + 44`` for every W of 32 and above (1,580 cycles at K =
6,144) and 32 cycles at K = 40.

Assertions
----------

* inputs only while the engine expects them, and on consecutive cycles,
* ``i_start`` only when idle, and a scale of 1 to 16 in max-log mode,
* exactly W outputs before ``o_done``,
* no read and write of one address of the stage arrays in a cycle, and no
  read and write of the boundary memory in one cycle,
* the register copies in front of the memories hold the same values,
* every alpha written lies in [-511, 0] as signed 10 bits and contains a 0,
  and every alpha read lies in [-511, 0],
* a decided stage is neither written to nor read from the alpha array,
* every start vector and every output of both add-compare-select arrays has
  all states within 511 of the modular maximum,
* ``Le`` within ±1,605, extrinsic within ±127, a flagged output word at ±127
  in agreement with its hard bit, and no flagged word read in the first
  half-iteration of a job,
* the tail vector is ready when the last window of engine 3 starts, and
  segment vectors arrive only while the engine runs,
* the neighbour's beta has arrived before the half-iteration finishes.

Timing
------

The slack of both add-compare-select loops of the engine with its
``stn_esd`` is measured before layout by ``make timing-siso`` and ``make
timing`` (early-state-decision note, section "Verification", and the
implementation note, section "Results"), and after routing by ``make pnr
UNIT=stn_siso`` (implementation note, section "Layout results").

Verification
------------

``make test-siso`` builds ``dv/unit/siso/tb_stn_siso.sv``, four engines wired
as in the block, and compares every extrinsic, hard bit, changed flag and
decided flag of every stage with ``stn_siso_model`` of the reference model.
It also counts every access strobe of each engine per half-iteration and
compares the counts with those of the model. The testbench
drives each engine's stages from arrays in the decoder's stage order and
reorders the outputs by stage. Half-iterations alternate between the decoders,
and the model's extrinsics are fed back through a random permutation, the same
for both. Code blocks come from a recursive systematic encoder in the
testbench with Gaussian noise.

The cases are K = 40, 128, 136, 1,000, 2,048 and 6,144 in both modes, low and
high noise, saturated channel values with a-priori values of ±127, a-priori
values over the whole range, a sweep of the scale from 1 to 16, an abort and a
reset in the middle of the inputs and of the outputs each followed by a new
job in the first cycle after, and stale extrinsic words (a-priori -128 and
decided flags included) in the first half-iteration. Twelve more cases run
early state decision, as the early-state-decision note lists.

Two negative runs break the input rules on purpose (a gap in the inputs and
one stage too many) and pass only if ``a_in_consecutive`` and
``a_in_expected`` stop the simulation.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - seed 1, 47 cases
     - 214 passed, 0 failed
   * - seed 2, 47 cases
     - 214 passed, 0 failed
   * - negative runs
     - 2 passed, 0 failed
   * - latency at K = 6,144
     - 1,580 cycles from the first input to ``o_done`` (W + 44)
