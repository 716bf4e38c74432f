Design review
=============

The architecture was reviewed before any RTL, with only the requirements and
the architecture notes as input. Concrete cases were worked through it, and
only faults that could be shown with a failing case were reported. The
recomputation of the budgets stopped after its second finding, so the budgets
beyond those two were not reviewed. A second reading of the architecture
added DR10 to DR12. DR13 comes from the register that the engines put on
their access strobes for timing, which was worked through the same job-edge
cases before it was added. Each finding below changed the architecture.

The column "test or run" names the test, assertion or run that covers the
finding, and the last column gives the outcome of one run of each. The
top-level tests of the table ran on the RTL of this revision with the
plusargs of ``dv/tb/run_list.sh``, seed 1 and the ``+JOBS`` value of the
regression list (``acc_edges`` and ``acc_last_stage`` on seeds 1 and 2), and
a count in parentheses gives the jobs that the run completed. ``make
test-stop``, ``make test-qpp`` and ``make elab-prim`` ran on the same RTL. The
other unit tests and the formal targets passed on it in the last CI run
(test plan, section "CI run"). A row whose run was made on other
RTL says so. Assertions that are on in every test were checked by those same
runs.

.. list-table::
   :header-rows: 1
   :widths: 5 26 7 24 20 18

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - result
   * - DR1
     - A job ends by CRC on the hard-decision buffer that the next job's first
       half-iteration is given (K = 6,144 followed by K = 40). The next job
       overwrites the decoded bits while they are being written out.
     - high
     - Hard-decision buffers are allocated by ownership. The CRC sweep and
       the output stage own their buffers until done, and a half-iteration
       with no free buffer waits.
     - ``crc_both_buffers`` (top level), ``test-stop`` ownership cases, the
       owned-buffer write assertion ``a_write_owner`` of ``stn_stop``
     - passed: ``crc_both_buffers`` (12 jobs), ``make test-stop`` (3 seeds, and
       the write into an owned buffer tripped ``a_write_owner``)
   * - DR2
     - A job with early state decision from iteration 1 reads decided-state
       words, decided flags and hard bits left by the previous job or X after
       reset, and can count a first iteration as sign-stable.
     - high
     - In a job's first half-iteration every extrinsic-word field read is
       taken as zero and the changed flag is forced. In each decoder's first
       half-iteration, boundary vectors read are all zero. Decided-state words
       are read only when a used flag, cleared by the decoder's first
       half-iteration with decisions, says this job wrote them.
     - ``test-siso`` first-half-iteration cases with random memory contents,
       ``retransmit``, ``esd_back_to_back`` and ``esd_after_reset`` (top
       level), ``test-esd`` jobs after reset, ``esd_first`` of
       ``test-model``
     - passed: ``retransmit`` (24 jobs), ``esd_back_to_back``,
       ``esd_after_reset``, ``make test-siso``, ``make test-esd``,
       ``make test-model``
   * - DR3
     - A candidate decision at stage k is not reachable from the state decided
       at k - 1 in the same pass at high SNR.
     - high
     - A pipelined reachability check outside the metric loop accepts a
       candidate only if it is reachable from this pass's accepted decisions
       of k - 1 and k - 2.
     - ``esd_high_snr`` (top level), the reachability assertions of
       ``stn_esd`` (``a_reachable_one``, ``a_reachable_two`` and
       ``a_reachable_origin``) and of the checker bound into it
       (``a_reach_back`` and ``a_reach_ahead``), on in every test,
       ``make formal-esd``
     - passed: ``esd_high_snr``, ``make test-esd``, ``make test-siso``, and
       ``make formal-esd`` (k-induction at W = 10 and 20, every task PASS)
   * - DR4
     - Received decided bits used to prune branches contradict states the
       receiver decided earlier, also across a segment boundary at K = 40.
     - high
     - Received decided bits act as a-priori of the largest magnitude and keep
       their flag, but never prune or mask.
     - ``esd_k40`` and ``esd_conflict`` (top level), ``esd_disagree`` of
       ``test-model``, ``make formal-esd`` on one engine at W = 10 (K = 40)
       up to both ends of its segment
     - passed: ``esd_k40`` (12 jobs), ``esd_conflict``, ``make test-model``,
       and ``make formal-esd``. The proof holds one engine, so decisions in
       two neighbouring segments rest on the argument of the
       early-state-decision note (section "Formal proof") and on ``esd_k40``
   * - DR5
     - Two jobs combine into one soft buffer. A write error in the first
       leaves the buffer partly updated and the second combines with it. A
       read error part-way through the walk does the same.
     - high
     - Separate soft-buffer input and output addresses. A failed job marks the
       soft buffer invalid and dispatch halts until the host resumes.
     - ``axi_err_sbwr``, ``axi_err_llr``, ``halt_several``,
       ``harq_err_sbwr`` and ``harq_err_sbrd`` (top level), ``test-ratedm``
       error cases
     - passed: ``axi_err_sbwr``, ``axi_err_llr``, ``halt_several``,
       ``harq_err_sbwr``, ``harq_err_sbrd``, ``make test-ratedm``
   * - DR6
     - K = 40 with f1 = 3, f2 = 2 is not a permutation yet gives four distinct
       banks every cycle, so the collision check never fires.
     - medium
     - (f1, f2) is checked at dispatch against a constant table of the odd
       prime factors of K.
     - ``test-qpp`` (every K, invalid pairs), ``param_errors`` (top level),
       ``formal-qpp``
     - passed: ``make test-qpp`` (345 valid and 1,327 invalid pairs),
       ``param_errors``, and ``make formal-qpp`` (K = 40, 48, 56 and 64 with
       their pairs and with every pair the check accepts, eight tasks PASS)
   * - DR7
     - The state-metric memory would map to a single-port macro, but it is
       written and read in the same cycle. The decided-state memory sees a
       write and a read-ahead in one cycle.
     - high
     - The state-metric array is two-port. Decided-state words are written
       once, in a cycle with no read.
     - The no-double-access assertion of every single-port RAM wrapper
       (``a_single_access``), on in all tests, ``test-prim`` negative cases,
       the single-access assertion of the decided-state memory in ``stn_esd``
       (``a_ram_single``), the macro counts of ``make elab-prim``, and the
       macros of the netlist of ``make synth``
     - passed: ``make test-prim`` with its seven negative runs, every run of
       this table with the assertions on, and ``make elab-prim``. ``make
       synth`` maps each state-metric array to three two-port
       ``RM_IHPSG13_2P_64x32_c2`` macros and each decided-state memory to one
       single-port macro (implementation note, section "Area by unit")
   * - DR8
     - The second decoder reads systematic at pi(j) and parity-2 at j, so
       parity-1 cannot sleep and the architecture undercounted LLR reads.
     - medium
     - Two LLR word reads are counted in the second half-iteration, and only
       parity-2 sleeps in the first.
     - ``test-llrmem`` chip-select check, and the ``LLR_RD`` counter checked
       against the model on every top-level job
     - passed: ``make test-llrmem``, and the counters of every job of the
       top-level runs of this table
   * - DR9
     - With CRC stopping and at most three mean iterations, the decision
       settings of *Turbo Decoding with Early State Decisions* (Sections
       5.1.3 and 5.1.4, decisions after three iterations at a threshold of
       22 nat) save nothing at the 1% frame-error-rate point.
     - high
     - Decisions take effect in the pass that makes them. Start iteration and
       threshold are studied in the bit-exact model before the RTL. Three
       redesigns of the gating were tried in the model and none reached 15%,
       so the rule of the decoder note was kept. The threshold that loses no
       frame in any stop mode (T = 80) saves 0.08% to 9.3% on the block by
       stop mode, so the 15% target is listed as missed.
     - ``make esd-study``, ``make energy`` (accuracy note, sections "Early
       state decision" and "Energy run")
     - run, target missed: ``make energy`` ran every stop rule at T = 80 and
       T = 50, checked every job against the model and failed its own 15%
       check at T = 80 in each (0.08% with the CRC stop, with or without the
       sign count, 9.30% with the sign count alone, 3.83% without a stop), a
       listed known issue (accuracy note, section "Energy run"). The runs at
       T = 80 were repeated on the release RTL with the same figures, and
       those at T = 50 were made on the RTL before the engines registered
       their access strobes and memory ports. ``make
       esd-study`` ran every stop mode at the 1% point in the model (accuracy
       note, section "Saving under each stop rule")
   * - DR10
     - A job that fails before its first soft-buffer write (LLR read error,
       parameter error) lets the next job combine with a soft buffer that
       still holds an older block.
     - high
     - Dispatch halts after any job with a soft-buffer output that fails
       before all its soft-buffer writes are acknowledged, including failures
       found at dispatch.
     - ``err_llr`` (an LLR read SLVERR on the first beat of a job with
       SB_WRITE), ``param_errors`` with SB_WRITE, ``halt_several``
     - passed: ``err_llr``, ``param_errors``, ``halt_several``
   * - DR11
     - A decided flag persists in the extrinsic word but the meaning of the
       word's value after the other decoder rewrites it is not defined.
     - medium
     - The decoder note defines the flagged word. Its extrinsic field holds
       the decided bit at full magnitude, and a decoder writes it back
       unchanged unless it decides the bit itself.
     - ``esd_conflict`` (top level), ``esd_precedence`` and ``esd_disagree``
       of ``test-model``, the flagged-word cases of ``test-siso``
     - passed: ``esd_conflict``, ``make test-model``, ``make test-siso``
   * - DR12
     - With 10-bit modular metrics, alpha plus beta on a strong channel with
       saturated a-priori values exceeds the modular range, so the extrinsic
       changes sign.
     - high
     - Beta is taken relative to state 0 by modular difference before the
       12-bit extrinsic sums, and the systematic-plus-a-priori term is
       limited to 88 so every metric spread stays below 512.
     - ``test-siso`` saturated-input cases, ``strong_channel`` (top level)
     - passed: ``make test-siso``, ``strong_channel`` (16 jobs)
   * - DR13
     - A registered access strobe reaches the counters a cycle after its
       access. If it also passed the counters' input register, the last
       accesses of a job would arrive after the stage event that ends the
       job, and a strobe held while the engine clock is stopped would be
       counted again.
     - medium
     - ``stn_sched_stats`` takes the engines' strobes without its own input
       register, so they line up with the stage events of their cycle, and the
       top level counts a strobe only after a cycle in which the engine clock
       was enabled (``engine_clocked_r``).
     - ``acc_edges`` and ``acc_last_stage`` (top level), the ``a_take_quiet``
       assertion of ``stn_sched_stats``, ``test-sched`` and ``test-siso``
     - passed: ``acc_edges`` and ``acc_last_stage`` (seeds 1 and 2),
       ``make test-sched``, ``make test-siso``. On a copy without the
       enable qualifier (a deliberate test bug) both tests stopped on
       ``a_take_quiet``. On a copy whose engine strobes also passed the input
       register both passed, because the end of a job leaves more than one
       idle cycle before the next decode takes its counters. The two copies
       were made of the RTL before the engines registered their memory
       ports.

Radix-4 engines
---------------

The section "Radix-4 engines" of the architecture notes was reviewed by
three reviewers who had only the requirements and the architecture notes.
One worked through ordinary operation, one limits, errors and mode changes,
and one the budgets. Each finding below changed the architecture. The
radix-4 arithmetic that came out of it is written in the decoder note,
section "Radix-4 decoding". DR25 came from a later check of that section
against the architecture, with the same rule of a shown failing case.

The block's engines are radix-2, so only the reference model runs the
radix-4 arithmetic. Rows whose fault the model can show name cases of its
self-test (``make test-model``), written from the decoder note, and each of
those cases failed on a deliberate fault planted in a copy of the model
(model note, section "Radix-4 mode"). The other rows can only be covered by
RTL, and their result says so.

.. list-table::
   :header-rows: 1
   :widths: 5 26 7 24 20 18

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - result
   * - DR14
     - Every input at its limit (systematic term 88, parity ±31). The
       architecture bounded the four candidates of a radix-4 state by the
       metric spread plus two branch differences, 600, above the 512 that a
       10-bit modular comparison allows. It could not show that no
       comparison wraps, and it proposed a systematic limit of 70, which
       changes every branch metric of the radix-2 arithmetic.
     - medium
     - The max-star tree of the step compares the two stage-k branches into
       each stage-(k + 1) state first, so every comparison is a radix-2
       comparison. Its bound is 366 in steady state and 372 at engine 0's
       start, and the limit of 88 stays. Worked through exactly, the four
       candidates differ by at most 491, so no input makes the
       architecture's comparison wrap either.
     - ``r4_metric_range`` of ``test-model``, which checks every compared
       difference with inputs at the limits, and the same assertion in the
       engine
     - passed: ``make test-model`` (34 passed, largest compared difference
       357). RTL: not run, the block's engines are radix-2
   * - DR15
     - First transmission at K = 6,144. A column of the sub-block
       interleaver holds positions 32 apart, all of one parity, so with
       (segment, parity) banks a column drains into two banks at two values
       a cycle and the load grows from about 3,150 to about 6,200 cycles.
     - high
     - Each (segment, parity) bank of an LLR set is split into two sub-banks
       by bit 5 of the position (bit 4 of the bank row), which alternates
       down a column, so a drain cycle writes two rows in each segment.
     - load figures of ``make test-ratedm`` against 3,200 and 4,800 cycles,
       ``make latency``
     - not run, the block's engines are radix-2
   * - DR16
     - The state-metric array of a radix-4 engine holds 2 windows x 16
       vectors x 8 metrics x 10 bits = 2,560 bits, below the wrappers'
       4,096-bit threshold, so it would be built from flops. The state-metric
       SRAM counters would read 0 with early state decision on and off, and
       the energy target could not be measured.
     - high
     - The array is mapped to macros whatever its size, three two-port
       64 x 32 macros per engine.
     - macro counts of ``make elab-prim`` and of the netlist of ``make
       synth``, ``make energy``
     - not run, the block's engines are radix-2
   * - DR17
     - K = 512. Engine 0 decides state 5 at stage 256, the first stage of
       engine 1's segment, while engine 1 decides state 0 at stage 258 in
       the same pass. State 5 cannot reach state 0 in two stages.
     - medium
     - Engine t decides only the even stages tW + 2 to tW + W - 2.
     - ``r4_decide_stages`` of ``test-model``
     - passed: ``make test-model`` (34 passed)
   * - DR18
     - A boundary memory of 48 vectors per decoder overflows from K = 3,136
       (49 windows a segment). K = 6,144 needs 96 window boundaries per
       decoder and engine.
     - high
     - ceil(W / 32) vectors per decoder and engine, 96 at K = 6,144 (15,360
       bits per engine), and an assertion on the address.
     - the address assertion of the boundary memory in the engine tests at
       K = 6,144
     - not run, the block's engines are radix-2
   * - DR19
     - K = 6,144 followed by K = 64. The possible set of stage K - 2 reads
       the entry of stage K, which lies beyond engine 1's segment and still
       holds a decision of the earlier job.
     - medium
     - Entries outside the engine's decision stages are taken as undecided,
       and no word at or beyond ceil(W / 8) is read.
     - ``r4_read_ahead`` of ``test-model``
     - passed: ``make test-model`` (34 passed)
   * - DR20
     - Start iteration 2. If the decided-state memory is cleared in the
       first half-iteration of the job, which makes no decisions, the first
       later pass that reads it can take words that no pass of this job
       wrote.
     - medium
     - The used flags of a decoder are cleared at its first half-iteration
       with decisions, as for the radix-2 engines.
     - ``r4_clear_start`` of ``test-model``
     - passed: ``make test-model`` (34 passed)
   * - DR21
     - The budget of W + 64 cycles per half-iteration gives 3,136 cycles at
       K = 6,144 with W = K / 2, and 12 half-iterations (37,632 cycles)
       exceed the 26,000-cycle target on paper.
     - low
     - A radix-4 half-iteration is budgeted at K / 4 + 64 cycles, 1,600 at
       K = 6,144 and 19,200 for 12 half-iterations.
     - ``make latency``
     - not run, the block's engines are radix-2
   * - DR22
     - The margin that the forward and backward radix-4 loops must keep at
       64 MHz was not stated.
     - low
     - At least 3.5 ns of slow-corner slack before layout, and no negative
       slack after routing.
     - ``make timing``, ``make pnr``
     - not run, the block's engines are radix-2
   * - DR23
     - The floor for impossible states was not derived for radix-4 steps.
       With a floor of 384 in engine 0's start vector, systematic term 88 and
       parity 31 at stages 0 and 1, state 0 has the candidates 238, -265,
       -353 and -296, and the outer comparison sees 534, which wraps.
     - medium
     - F <= 505 - 2D with D = 119, and F = 128, the value of the radix-2
       arithmetic.
     - ``r4_floor`` of ``test-model``
     - passed: ``make test-model`` (34 passed)
   * - DR24
     - A read of the alpha array with more cycles of delay than its write
       lets the forward unit's first writes into one half of the array land
       before the backward unit's last reads of the window stored there.
     - low
     - The read delay is no greater than the write delay, asserted in the
       engine.
     - that assertion in the engine tests
     - not run, the block's engines are radix-2
   * - DR25
     - The architecture splits the extrinsic banks into halves by "address
       bit 1" and the LLR banks into sub-banks by "address bit 5" without
       saying of which address. Read as bits of the bank row, the forward
       read of pair 18 (position 36) and the backward write of pair 15
       (position 30) at K = 80 in decoder 1 fall in one half, 523,332 times
       over the LTE table at a write depth of 2, and positions 36 and 68 of
       column 3 at K = 72 drain into one sub-bank.
     - medium
     - Both are bits of the position: halves by position bit 1 (bit 0 of
       the bank row) and sub-banks by position bit 5 (bit 4 of the bank
       row).
     - the halves check of ``make test-qpp`` and ``make formal-qpp``, the
       load figures of ``make test-ratedm``
     - not run, the block's engines are radix-2
