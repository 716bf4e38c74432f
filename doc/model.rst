Reference model
===============

The reference model is a set of SystemVerilog classes in the package
``stn_model_pkg`` (``dv/model/stn_model_pkg.sv``). It is written from the
decoder note and the interface note alone, and gives for every job the result
that the block must show at its ports: status, stop reason, CRC result,
half-iterations used, the soft-buffer and halt bits, the decoded or encoded
bytes, the soft buffer written back and the access counters. It is
transaction-level, so it says nothing about cycles or bursts.

The package imports ``stn_pkg`` for the descriptor and the result codes and
compiles with ``-Idv/model``. It reads the QPP table of TS 36.212 from
``dv/tests/fixtures/lte_qpp.txt`` (relative to the repository root) or from the
file named by ``+STN_QPP_TABLE=<path>``.

Classes
-------

======================= =========================================================
class                   role
======================= =========================================================
``stn_job_model``       whole job from descriptor, column table and channel bytes
``stn_job_result``      expected result, with ``compare()`` and ``describe()``
``stn_param_check``     dispatch checks, ``check()`` gives OK, PARAM or QPP
``stn_access_model``    access counters 0 to 9 and the bound of counter 10
``stn_rm_model``        rate recovery, HARQ combining, walks and the geometry
``stn_siso_model``      one constituent decoder, half-iteration by half-iteration
``stn_siso_r4_model``   the same with two radix-4 engines (section "Radix-4
                        mode")
``stn_esd_model``       early-state-decision pieces for a unit testbench
``stn_turbo_model``     half-iteration loop, stop rules and bit packing
``stn_decode_trace``    one ``stn_half_record`` per half-iteration of a decode
``stn_qpp_table``       LTE block sizes, (f1, f2) pairs, pi and the permutation rule
``stn_crc``             CRC register of the stopping rule
``stn_channel``         test data: block with CRC, encoder, rate matching, AWGN
``stn_rng``             seeded xorshift generator with Gaussian samples
======================= =========================================================

Calling the model
-----------------

A scoreboard normally needs two calls:

.. code-block:: systemverilog

   stn_job_result expected;
   expected = stn_job_model::run(desc, perm, llr, sb_in); // perm: int [32]
   error = expected.compare(observed);                    // "" when equal

``run()`` applies the parameter checks first. A job that fails them gets
``STATUS_PARAM`` or ``STATUS_QPP``, no decoded bytes, and the soft-buffer
invalid and halt bits when it asks for a soft-buffer write. A job that passes
is rate-recovered (``sb_in`` holds the Ncb bytes at SB_IN and is needed only
with HARQ), decoded, and returned with ``ceil((K - F) / 8)`` decoded bytes.
``sb_out`` holds the Ncb soft-buffer bytes after the last walk when SB_WRITE
is set, and is empty otherwise. ``access`` holds counters 0 to 9 exactly and
``dropped_max`` the bound of counter 10, and ``compare_access()`` checks the
eleven completion words against them. ``trace`` keeps one ``stn_half_record``
per half-iteration (decided stages, metric and decided-state accesses per
engine, decided bits, flagged words, changed flags).

``stn_job_model::run_encode(desc, perm, info)`` gives the result of an encode
job from the information bytes at LLR_ADDR: the encode checks of the interface
note, then ``encoded``, the ``ceil(E / 8)`` rate-matched bytes, with every
counter zero.

When the testbench injects an AXI error, ``stn_job_model::axi_error(desc,
stream)`` gives the expected result. It returns the parameter-check result for
a job that fails at dispatch, because such a job never reaches the bus, and
``null`` for a stream that the job does not use (``stream_used()`` tells which
streams a job moves data on). After a decoded-bit write error the soft buffer
in memory is complete, and its contents are those in ``run()``'s ``sb_out``.

Test data comes from ``stn_channel``:

.. code-block:: systemverilog

   stn_channel::make_block(k, f, crc_len, crc_poly, c);   // uses $urandom
   stn_channel::encode(k, f, f1, f2, c, d0, d1, d2);     // K + 4 values each
   stn_channel::rate_match(k, f, e, ncb, rv, perm, d0, d1, d2, e_bits);
   stn_channel::channel(e_bits, es_n0_db, seed, llr);    // own generator

``encode()`` marks the filler positions of ``d0`` and ``d1`` with ``NULL_BIT``
(-1). ``channel()`` maps bit 0 to +1, adds noise of variance 1 / (2 Es/N0), and
writes ``round(8 y / sigma^2)`` clipped to [-127, 127], which is 2y/sigma^2 in
units of 1/4 nat. Its noise depends on ``seed`` alone, and ``make_block()``
follows the simulator seed (``+verilator+seed+N``), so a run is reproducible
from the two seeds.

The lower classes can be used on their own. ``stn_siso_model`` keeps the
boundary vectors of both decoders between calls, so a unit test of one SISO
engine creates one object per job and calls ``half_iteration()`` once per
half-iteration with the inputs in the engine's stage order. The tail argument
is X0, Z0, X1, Z1, X2, Z2 of that decoder.

Early state decision
--------------------

``half_iteration_esd()`` adds four arguments to ``half_iteration()``: whether
the half-iteration makes decisions (``h >= 2S - 1``), whether it is the
decoder's first with decisions, the threshold, and the decided flags read with
the a-priori. It returns the decided flag of every output word as well.
``half_iteration()`` is the same call with decisions off and no flags. The
decided states of both decoders stay in the object for the job, and after each
call the object holds ``decided_new``, ``decided_total``, ``metric_stages[t]``
(stages whose alpha was written and read), ``dstate_reads[t]`` and
``dstate_writes[t]`` per engine. ``decided_state()``, ``decided_word()`` and
``word_written()`` give the decided-state memory of an engine as the decoder
note lays it out. The known start state of the decoder note is a decided
neighbour of stages 1 and 2 in every half-iteration with decisions.

Two switches serve diagnosis only and are off in every check. With
``stn_turbo_model::no_exchange`` set, no decided bit is written, so no word is
ever flagged and decisions act through the forward metrics alone. A trace
with ``detail`` set keeps, per half-iteration, the hard decisions, decided
flags and extrinsic memory, and an ``stn_esd_event`` for every accepted
decision (stage, state, margin, P_k, the decided neighbours and the input
word). ``dv/energy/stn_esd_diag.sv`` uses both to replay a frame.

``stn_esd_model`` holds the pieces of one stage as static functions for the
``stn_esd`` testbench. States are 0 to 7 and -1 means undecided.

======================================= =====================================
function                                result
======================================= =====================================
``forward_set(state, steps)``           F_steps(state) as an 8-bit set
``backward_set(state, steps)``          B_steps(state)
``possible(dm2, dm1, dp1, dp2)``        P_k from the decided neighbours
``candidate(alpha[8], thresh)``         the candidate state or -1, alpha as
                                        stored (10 bits)
``decided_bit(state_k, state_k1)``      u_k
``connected(state_k, state_k1)``        one trellis branch joins the two
``stored_vector(alpha, state, set, v)`` the vector the backward unit uses,
                                        10 bits
``pack_word(states[4])``                16-bit decided-state word
``unpack_word(word, states[4])``        its four stages
======================================= =====================================

Access counters
---------------

``stn_access_model::predict()`` sums the per-half-iteration rules of the
interface note over half-iterations 1 to H, taking D(h) and G(h) from the
trace, and adds the LLR writes of every walk and the output reads of the
hard-decision buffer. Counter 10 is bounded by a whole half-iteration H + 1
with no decided stage and every decided-state word written, and the bound is
zero unless the job stops by CRC before its limit without the sign rule also
holding.

Radix-4 mode
------------

The model also decodes as the decoder note's section "Radix-4 decoding"
defines, with two engines of W = K / 2 stages that take a stage pair per step.
The block's engines are radix-2, and every default of the model stays radix-2,
so existing callers and the top-level scoreboard get the same results as
before. The mode is selected as follows:

======================================================= ==========================
caller                                                  selection
======================================================= ==========================
``stn_job_model::run(desc, perm, llr, sb_in, radix4)``  ``radix4 = 1``
``stn_turbo_model::decode(..., trace, radix4)``         ``radix4 = 1``
``stn_access_model::predict(..., result, radix4)``      ``radix4 = 1``
``dv/model/stn_fer.sv``                                 ``+FER_RADIX=4``
``make accuracy``                                       ``ACCURACY_RADIX=4``
``make esd-study``                                      ``ESD_STUDY_RADIX=4``
======================================================= ==========================

``decode()`` also takes ``segments``, the number of radix-2 engines (4 by
default). Two segments give the radix-2 decode of W = K / 2 that the note
compares the radix-4 mode with, and only the self-test uses it.

The decoder is ``stn_siso_r4_model``, a subclass of ``stn_siso_model`` with
the same calls. Besides the note's arithmetic it checks two things:

* Metrics of the recursions are kept as unreduced integers whose low ten bits
  are the stored values. Each comparison is made on the modular difference,
  as the note defines it, and an immediate assertion stops the simulation
  when the true difference reaches 512. This covers the radix-4 forward and
  backward steps, the normalization tree and the odd-stage backward vector.
  ``stn_siso_r4_model::max_difference`` holds the largest difference since a
  test last cleared it.
* The decided-state memory and its used flags are static arrays of both
  engines that persist between jobs and objects, as the RAM persists in a
  block, and every read goes through them with the used flags and the two
  rules of the note's section "Decided-state memory with radix-4 steps".
  ``reset_memory()`` clears the used flags like a reset, ``fill_memory(rng)``
  decides every entry of every word and sets every flag, and with
  ``log_reads`` set each word read is appended to ``read_log`` (engine times
  1,024 plus address).

A decoder's used flags are all cleared in its first pass with decisions, so
no word that an earlier job left can be read at all, and the two rules of the
note act as a second guard. ``r4_read_ahead`` therefore also plants decided
entries beyond ceil(W / 8) and outside the decision stages between passes,
where no job can leave them, and checks that nothing changes.

In a trace record of the mode, ``metric_stages[t]`` counts the alpha vectors
of engine t that were written and read (one per step) and engines 2 and 3
read zero. ``predict()`` then gives ``METRIC_RD`` and ``METRIC_WR`` as K / 2
less the decided even stages, ``BOUNDARY`` as 2 (NW - 1) writes per
half-iteration and as many reads from h = 3 with NW = ceil(W / 32), and the
decided-state counts in words of four entries. The interface note states the
counters for radix-2 engines only, so these rules are the model's own. All
other counters, the sweep reads of the hard-decision buffer among them, follow
the radix-2 rules.

Rules the model fixes
---------------------

The decoder note leaves a few points open. The model takes these rules:

* A job with SB_WRITE that fails the (f1, f2) check is treated like a
  parameter error, so its completion has the soft-buffer invalid and halt bits.
* The extrinsic scale is checked against 1 to 16 in both decoder modes.
* The column table must be a permutation of 0 to 31. Any other table stops the
  simulation, because the note does not say which value a natural position
  gets when two circular-buffer positions map to it.
* An extrinsic sum beyond 12 bits stops the simulation, because the note
  states that it never happens.
* An undecided stage of a decided-state word is written with its state bits
  zero. The note fixes only the bits of stages beyond W.
* A start iteration of 9 to 15 passes the checks and decides nothing, like
  any start beyond the iteration limit.
* ``check()`` still refuses an encode job, as the parameter list of the
  decoder note does, while ``run_encode()`` follows the encode-job section
  of the interface note.
* In radix-4 mode a job's ``DROPPED`` bound takes a whole half-iteration with
  no decided stage and 2 ceil(W / 8) decided-state words read and written.

Self-test
---------

``make test-model`` builds ``dv/unit/model/tb_stn_model.sv`` in
``build/model/test`` and runs it on a fixed seed. It prints one line per test
and closes with "N passed, M failed".

===================== =======================================================
test                  what it checks
===================== =======================================================
crc_catalogue         CRC-8/SMBUS, CRC-12/DECT and CRC-16/XMODEM check values
crc_block             blocks pass their CRC and every sampled one-bit error
                      fails it
qpp_table             188 sizes, every table pair is a permutation
qpp_rule              trial-division rule against an exhaustive search, all
                      pairs at five small K and random pairs at any K
param_checks          every dispatch rule alone, and PARAM ahead of QPP
error_results         status, soft-buffer invalid and halt bits of parameter,
                      QPP and AXI errors
interleaver_matrix    circular-buffer map against the matrix form of the
                      sub-block interleaver, null count, k0
round_trip            noiseless LLRs recovered to the encoded signs for every
                      rv, with filler, Ncb below KW and E below the bound
combining             saturation of inputs and of old plus new values
termination           both encoders re-run on the trellis of the decoder note
                      end in state 0
siso_exact            windowed SISO against a full-block BCJR at K = 40, 200
                      and 1,024 in both modes, once repeated calls have made
                      every boundary vector exact
siso_high_snr         first half-iteration decisions and extrinsic signs at
                      K = 6,144 without noise
output_format         bit and byte order of the decoded bytes
job_plumbing          the job against a decode loop written again in the test
decode_noiseless      K = 40, 1,056 and 6,144 stop by CRC within two
                      half-iterations
decode_noisy          noisy blocks decode with CRC pass after more than one
                      half-iteration
decode_punctured      half rate with filler, reduced Ncb, every rv
stop_rules            limit, sign stability, CRC before sign, CRC failure at
                      the limit
esd_pieces            look-up sets against the trellis, P_k, the candidate
                      test at the threshold, stored vectors, word format
esd_off_identical     eight jobs give the digest of the model before early
                      state decision, also with a start beyond the limit
esd_strong            at a strong channel, pass by pass: no decision at local
                      index 0 or 1, decisions never change, decided states
                      one and two stages apart are joined, stage 2 of
                      engine 0 is reached from state 0 in two steps, every
                      decided bit and flagged word follows the precedence,
                      metric and decided-state accesses per engine, and the
                      job equals a decode loop written again in the test
esd_precedence        own decided bits override flagged words of the other
                      decoder, other flagged words pass on unchanged
esd_disagree          decoders with different parity blocks decide different
                      bits, so the job never becomes sign-stable
esd_first             a job's first half-iteration ignores stale memory and
                      decided states, first decisions followed by a CRC
                      failure at the limit
esd_start_state       the known start state floors the states outside P_1
                      and P_2, which moves the extrinsics of stages 1 and 2
                      and nothing else in a pass with decisions and no
                      decided stage, in both decoders, and stage 2 is
                      decided only in a state reached from state 0
counters              hand-computed counters at K = 40 and K = 1,056, the
                      worked example at K = 6,144, the bound of counter 10,
                      several walks, zero on error
harq                  hand-computed soft buffers of three walks, of 31, 31
                      and -31 ending at 0, of input saturation and of a
                      partial walk, and a retransmission that decodes
encode                encoder and walk written again in the test, with
                      filler, every rv, repetition and padding, and the
                      encode checks
r4_cross_check        radix-4 mode without early state decision, and with
                      a start beyond the limit, against radix-2 with two
                      segments: every extrinsic word of every
                      half-iteration at K = 40, 64, 512, 1,056 and 6,144 in
                      both modes, four segments differing somewhere, the
                      radix-4 counters, noiseless blocks stopping by CRC
r4_metric_range       inputs at their limits (channel ±31, a-priori ±127)
                      in three patterns, one with decisions, at K = 40, 512
                      and 6,144, both modes: the largest compared
                      difference stays below 512 and within the note's
                      bound of 372, and alpha_{k+1} within -503
r4_floor              the strongest inputs at stages 0 to 3 in all 256 sign
                      patterns: the largest difference at engine 0's start
                      stays within 372
r4_decide_stages      K = 512 and 40 at low thresholds: decisions only at
                      even local stages 2 to W - 2, some at both ends of
                      both segments, neighbours joined, stage 2 reached from
                      state 0, pair bits in the written words, memory words
                      as the note lays them out, and every acceptance
                      replayed (candidate margin, P_k from the states of
                      earlier passes rebuilt from the decision records)
r4_read_ahead         K = 64 and 40 after K = 6,144 read no word at or beyond
                      ceil(W / 8) and equal the job after reset, and
                      decided entries planted beyond ceil(W / 8) and outside
                      the decision stages change nothing
r4_clear_start        S = 3 after a job with decisions, also with every word
                      decided and used: no read at h = 5 and 6, h = 7 reads
                      what h = 5 wrote, and the job equals the job after
                      reset
===================== =======================================================

``+MODEL_TEST=<prefix>`` runs only the cases whose names start with the
prefix, ``r4_`` for example, and fails when none does.

The test runs in about 5 s. A K = 6,144 job with eight iterations takes
about 0.15 s in the model, block generation included.

Frame error rate
----------------

``make fer-model`` builds ``dv/model/stn_fer.sv`` in ``build/model/fer`` and
prints one line per Es/N0 point: ``es_n0_db frames errors mean_iterations``.
It is kept out of CI. Each frame is a CRC24A block at rate 1/3 (E = 3K + 12,
Ncb = KW, rv 0), and a frame error is any decoded bit in error. The mean counts
full iterations. The run is set with ``FER_ARGS``:

================== ======== ===============================================
plusarg            default  meaning
================== ======== ===============================================
``+FER_K``         6144     block size
``+FER_FRAMES``    100      frames per point
``+FER_ITER``      6        iteration limit
``+FER_MAX_LOG``   0        1 selects max-log
``+FER_SCALE``     11       max-log extrinsic scale in 1/16
``+FER_CRC_STOP``  0        1 stops on CRC pass
``+FER_SIGN``      0        sign-stability count
``+FER_START``     -4.6     first Es/N0 in dB
``+FER_STEP``      0.1      step in dB
``+FER_POINTS``    8        number of points
``+FER_SEED``      1        channel seed
``+FER_RADIX``     2        4 selects the radix-4 mode
================== ======== ===============================================

The early-state-decision plusargs and the access columns that follow the mean
are listed in the accuracy note, section "Decoders".

Tool note
---------

Verilator 5.052 passes a comparison of a descriptor field given directly as a
one-bit constructor argument without masking it to one bit (the mode reached
``stn_siso_model`` as the whole shifted descriptor word). The model routes the
mode through a variable, and the log-MAP jobs of the self-test carry a scale
other than 16 so that a leak of this kind changes their result.
