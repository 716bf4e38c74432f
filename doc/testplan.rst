Test plan
=========

The top-level testbench drives ``stn_top`` through its two bus ports and checks
every job against the reference model (``stn_model_pkg``). It is class-based
SystemVerilog in Verilator, with no UVM. Every test runs from a fixed seed and
prints one verdict line and, for each failed check, a case line that names the
seed, the job, the field, the expected value and the value seen.

Testbench
---------

The testbench lives in ``dv/tb``:

============================ ==================================================
file                         contents
============================ ==================================================
``stn_tb_top.sv``            clock, reset, block, protocol checker, watchdog
``stn_tb_axi_if.sv``         AXI4 signals between block and memory model
``stn_tb_axil_if.sv``        AXI4-Lite signals, ``o_irq`` and the cycle count
``stn_tb_axi_checker.sv``    concurrent assertions on both ports
``stn_tb_invariants.sv``     job and buffer invariants across units, bound
                             into ``stn_top`` (formal note, section
                             "Invariants in simulation")
``stn_tb_axi_mem.svh``       AXI4 memory model
``stn_tb_axil_host.svh``     AXI4-Lite host driver
``stn_tb_job.svh``           job class with its constraints, job generator
``stn_tb_expect.svh``        expected results, access counters, encoder output
``stn_tb_windows.svh``       buffers each stream may touch
``stn_tb_scoreboard.svh``    completion and memory checks
``stn_tb_env.svh``           ring fill, completion consumer, halt and reset
``stn_tb_tests.svh``         the decode, error, reset and ring tests below
``stn_tb_feature_tests.svh`` early state decision, HARQ, repetition, encode
                             and energy tests
``stn_tb_cover_tests.svh``   directed tests of bus, queue and reset cover
                             points
``stn_tb_gls_tests.svh``     the netlist test ``gls`` and its recording for
                             the replay on the netlist
``stn_tb_edge_tests.svh``    access counters at job edges
``stn_tb_spec_tests.svh``    register, ring and interrupt rules where
                             requests meet, CYCLES against the ports
``stn_tb_limit_tests.svh``   the data path at the limits of the
                             specification (``lim_*``)
``stn_tb_reset_tests.svh``   resets in every phase of a job, at random and
                             against the host port (``reset_phases``,
                             ``reset_random``, ``reset_host``)
``stn_tb_host_tests.svh``    register map, AXI4-Lite order and backpressure,
                             host writes in the posting cycle, completion
                             reads under load
``stn_tb_error_tests.svh``   AXI4 error responses on every stream
                             (``err_*``)
``stn_tb_perf_tests.svh``    cycle counts at the ports against the memory
                             latency (``perf_*``)
``stn_tb_stop_tests.svh``    the full sweep queue of ``stn_stop``
                             (``stop_queue_full``), a class of its own that
                             ``stn_tb_tests`` starts
``stn_tb_cycles_tests.svh``  CYCLES when the read address channel is busy
                             (``spec_cycles_ar_wait``), a class of its own
                             that ``stn_tb_tests`` starts
``stn_tb_report.svh``        cover-point counts, verdict and case lines
``stn_tb_pkg.sv``            package that includes the classes above
============================ ==================================================

The test classes form one chain of subclasses in the order of the table, from
``stn_tb_tests`` to ``stn_tb_host_tests``, and ``stn_tb_top`` builds the last
one. The ``run`` task of each class starts the tests it defines and passes any
other name to its parent, so a new class of tests goes on top of the chain. The
base class fails a name that no class knows.

The memory model is a sparse memory of 64-bit words. Each cycle it draws
AWREADY, WREADY and ARREADY at random, returns read bursts after a random
latency with random gaps in RVALID, and answers write bursts with random BVALID
gaps. Responses of different IDs pass each other, and R beats of different IDs
interleave, while each ID stays in order. An error can be armed on one word of
one stream, so that the read beat of that word, or the write burst that
covers it, answers SLVERR or DECERR. The ``err_*`` tests also use these
kinds of error: the error lets a number of earlier accesses to its word pass
(a later walk of a soft buffer), answers every beat of the read burst that
holds the word, returns the errored beat with its data inverted, drops the
data of the errored write burst, or holds the errored write response back for
a number of cycles. Reset empties every queue, so transactions open at
reset are abandoned, as the interface requires.

Each job registers the buffers its streams may touch: the LLR words for ID 0,
SB_IN for ID 1 in a HARQ job and SB_OUT for ID 1 when the load makes more than
one walk, the soft buffer for ID 2, the decoded bytes for ID 3, and for an
encode job the input words for ID 4 and the output bytes for ID 5. A read burst outside
the buffers of the queued jobs fails, and so does every strobed byte written
outside them. The strobes of every written beat must be exactly the lanes of
its word that fall in one run of the buffer. The decoded bytes are one run, and
the soft buffer is two, from k0 to Ncb and from 0 to k0, so a beat is partial
only at the ends of a buffer and at k0. A job that fails at dispatch registers
nothing, so any access it makes fails.

Jobs of one HARQ chain can share a soft buffer, so their ID 2 windows overlap.
Loads run one at a time in ring order, so a soft-buffer write belongs to the
earliest job that has not yet made its ``WK * Ncb`` byte writes. Each window
keeps the last value written to every byte, and the soft buffer of a job is
checked against that image, because memory may already hold the next job's
values when the completion is read.

A job queued behind a job that will halt dispatch is held. Whether it was
dispatched before the halt is known only from ``DISPATCH_IDX``, so the first
access of a held job is recorded and judged when the host resumes.

The host driver presents AW and W after independent random delays and holds
BREADY and RREADY low at random. The ring filler writes the 16 descriptor words
(the reserved words with random values) and advances ``RING_PI`` after one or
more jobs. It can present the first descriptor word with no delay, so a job can
be submitted in the first cycle out of reset. The completion consumer waits for
``o_irq`` when the interrupt is enabled and the next job asks for it, and polls
``CQ_PI`` otherwise. It reads all 16 words of each new completion, checks them
and advances ``CQ_CI``.

Halt and resume follow the interface note. When the consumer reads the first
completion that the model marks as halting, it reads ``STATUS`` (halted bit
set) and ``DISPATCH_IDX``, which fixes the jobs dispatched before the halt.
Those jobs still run, and by the interface note none of them halts as well.
Once all of them are in, the driver writes one ``RESUME``, after checking:

* ``STATUS`` still halted, and ``DISPATCH_IDX`` and ``CQ_PI`` both at the value
  read at the halt,
* ``HALT`` naming the halting job,
* no completion and no recorded access of any job at or after that
  ``DISPATCH_IDX``.

The one ``RESUME`` serves every halting job before ``DISPATCH_IDX``. Right
after it, ``HALT`` must read clear or name a halting job further on, because a
job behind may halt again at once.

The job is a class with rand fields and constraint blocks, and the generator
calls ``randomize()`` once per job. The constraints tie K to the LTE table
through its index, R to K, F to K and the CRC length, Ncb to KPI and KW, and E
to at least K/3 and at most ``Ncb - 3 ND - 2F``, or above it with SB_WRITE for
repetition. The other fields are rv, the Eb/N0, the mode, the scale, the CRC
(CRC24A, CRC24B, CRC16, CRC8 or none), the stop rules, the iteration limit,
SB_WRITE, IRQ and the early-state-decision threshold and start. The solver
spreads values poorly across implication branches, so the generator draws the
shape of each job (size class skewed to small K with K = 40 and 6,144 among
them, filler or none, Ncb at KW or below, E at its bound or below, repetition,
early state decision) from its own seed and passes it in as state variables.
The QPP pair is the table's pair for K or, in the random tests, a random valid
pair (f1 odd, f2 even, every odd prime factor of K dividing f2 and not f1).
Arrays are never randomized. It makes the
information bits with their CRC, encodes, rate matches and sends them through
the noisy channel with ``stn_channel``, or through a noiseless channel whose
bytes are all at 31 or beyond (-128 among them). It takes the expected result
from the model's rate recovery (``stn_rm_model::recover``, with the saturated
SB_IN bytes of a HARQ job) and turbo loop (``stn_turbo_model::decode`` with a
trace), or from ``stn_job_model::axi_error`` when an error is armed on the
job. A HARQ chain is several transmissions of one block with their own rv, E
and noise, into one soft buffer (SB_IN equal to SB_OUT) or alternating between
two, and each job's old soft buffer is the previous job's expected output.
An encode job's bytes come from the model's encoder and rate matcher
(``stn_channel::encode`` and ``rate_match``), repeated every N bits. A further transmission of a block keeps its information
bits and descriptor and draws its own seed, so it can be sent again with
another rv, E or noise.

The scoreboard checks, for every completion in ring order:

* STATUS, STOP, CRC, SB_INVALID, HALT and HALF_ITERS against the model, and the
  reserved bits of RESULT at zero,
* TAG, CYCLES (zero after a dispatch error, above zero otherwise, and within
  the port times in ``spec_cycles``) and the reserved words at zero,
* access counters 0 to 9 exactly, computed from the access-counter rules of
  the interface note with the decided stages and decided-state words of each
  half-iteration taken from the model's trace, and ``DROPPED`` at most one
  whole half-iteration H + 1 and zero unless the stop is by CRC. Every counter
  is zero for an encode job and for a job that ends with an error,
* the decoded bytes of a successful job, the decoded buffer of a failed job
  left untouched (except after a decoded-bit write error), and the eight bytes
  after the decoded buffer untouched,
* the soft buffer of a successful job with SB_WRITE, written exactly
  ``WK * Ncb`` times, the bytes after it, and a separate SB_IN left untouched,
* the E rate-matched bits of an encode job and the bytes after them, its
  output untouched after an input read error, and every output byte old or
  new after an output write error,
* every byte of the decoded buffer and of the soft buffer of a successful job
  strobed at least once, so a byte that already held its value is not missed,
* on a noiseless channel, the decoded bytes and the model's decoded bytes
  against the transmitted bits. This expectation does not depend on the model,
  and a model that misses it is reported as a model case.

``CQ_PI`` may never run ahead of the jobs behind ``RING_PI``, a job held by a
halt may not complete, and at the end ``CQ_PI`` and ``DISPATCH_IDX`` must equal
``RING_PI`` with the block idle and no AXI4 transfer open.

Protocol assertions
-------------------

``stn_tb_axi_checker`` holds these rules as concurrent assertions, on in every
test:

* while ``i_rst_n`` is low, every AXI4-Lite READY and VALID output, every AXI4
  VALID and READY output and ``o_irq`` are low,
* ``o_axi_rready`` is high from the second cycle out of reset,
* AW and AR have a length of at most 16 beats, size 3, INCR, cache 4'b0011,
  prot 0, an 8-byte aligned address and no 4 KB crossing,
* AW IDs are write streams (2, 3, 5) and AR IDs are read streams (0, 1, 4),
* AW, AR and W hold their payload until accepted,
* at most eight read bursts are outstanding,
* the strobes of every W beat form one run of lanes. A write command is one
  run of bytes of one ID, split into bursts, and only its first beat may start
  above lane 0 and only its last may end below lane 7. So within a burst the
  inner beats are full, and a burst that goes on from the byte after the end of
  the previous burst of its ID needs that burst to have ended at lane 7 (an
  inner burst boundary of a command has full beats on both sides). Two
  commands of one ID whose runs meet inside a word would look like one
  command, and no test writes such a pair,
* AXI4-Lite responses are OKAY or SLVERR, a refused read returns zero, B
  follows both AW and W, and each channel serves one access at a time,
* the memory model's own B and R hold until accepted.

The memory model also checks WLAST on every beat.

Tests
-----

============================ ======= ==============================================
test                         finding checks
============================ ======= ==============================================
``k40``                      ---     K = 40 (one ten-stage window per engine) in
                                     both modes, several scales, CRC and sign
                                     stopping and every iteration limit
``strong_channel``           DR12    noiseless rate-1/3 blocks (E = 3(K + 4),
                                     Ncb = KW, every channel value saturated),
                                     all-zero and random blocks at K = 40, 1,056
                                     and 6,144 in both modes, CRC and sign
                                     stopping off, eight iterations so the
                                     a-priori values saturate, plus random K:
                                     the model and the decoded bytes against the
                                     transmitted bits. At each of the three sizes
                                     and in both modes, one more block carries
                                     the parity-2 values of the block with the
                                     bits at decoder-2 stages j and j + 7
                                     flipped, so that in the last half-iteration
                                     Ls + La reaches 158 at those bits and the
                                     limit of 88 lets parity 2 decide them
                                     (expected from the model only).
                                     Preconditions on each such block: the last
                                     half-iteration's inputs, run through the
                                     test's own forward recursion, would put two
                                     compared candidates more than 357 apart
                                     without the limit, and some decoded bit goes
                                     against an Ls + La beyond it
``crc_both_buffers``         DR1     back-to-back jobs that stop by CRC on odd
                                     and on even half-iterations, K = 6,144
                                     followed by K = 40, with heavy write
                                     back-pressure on the decoded-bit output
``stop_queue_full``          ---     K = 40 jobs back to back, one in four at
                                     K = 6,144, with F = 0, a 24-bit CRC, CRC
                                     stopping on, no sign rule, eight
                                     iterations and Eb/N0 of 0 to 2 dB, under
                                     write back-pressure. Precondition: a cycle
                                     with both sweep-queue entries valid
                                     (``stop_queue_full``, counted by the
                                     invariant checker). It fails there, as
                                     listed in the known issues
``sign_successor``           ---     sign counts of 1 and 2 at limits of 2 to
                                     8, CRC off or failing against another
                                     generator, a K = 6,144 job, then a strong
                                     K = 40 job that the model ends by the sign
                                     rule before its limit, then K = 40 and a
                                     random K, back to back, with write
                                     back-pressure for the first half of the
                                     completions. A half-iteration started
                                     after a sign stop shows in DROPPED.
                                     Preconditions: a third of the jobs end by
                                     the sign rule before the limit
                                     (``sign_stop_before_limit``), the planned
                                     number of them behind a held K = 6,144
                                     output (``sign_stop_behind_held_output``),
                                     and one job runs to its limit
``reset_queue_full``         ---     reset during the decode of a K = 6,144 job
                                     with 16 jobs queued, a write and a read in
                                     the first cycle out of reset, every index,
                                     IRQ_ENABLE and PERM back at their reset
                                     values, no AXI4 traffic until new jobs, then
                                     a fresh job set
``reset_axil``               ---     reset alone with an access in the first
                                     cycle after, reset between AW and W (the
                                     stale address must not complete with later
                                     data), reset while a read waits (RREADY
                                     held low), reset in the cycle a write and a
                                     read are first presented (neither may be
                                     taken) with an access in the first cycle
                                     after, then jobs. Every edge of the four
                                     resets is judged at the port: no READY and
                                     no B or R VALID of the block in reset, AW
                                     taken without W before the second reset, AR
                                     taken and R not before the third, AW, W and
                                     AR low at the edge before the fourth and
                                     high at its first edge, and each access of
                                     the first cycle after a reset valid at the
                                     first edge that samples the reset released
                                     and held there until taken
``reset_axi``                ---     reset with at least two read bursts open,
                                     reset with a write burst part-way through
                                     its data (slow WREADY), and reset under
                                     ordinary traffic. The memory model records
                                     what was open, and the test fails if the
                                     wanted state was not reached. After each
                                     reset a job is submitted with its first
                                     descriptor word in the first cycle, and it
                                     and the jobs after it must pass, with no
                                     access to the abandoned jobs' buffers
``axi_err_llr``              DR5     SLVERR part-way through the LLR walk of a
                                     job with SB_WRITE and jobs queued behind:
                                     status, SB_INVALID, HALT, the halt and
                                     resume checks above after a hold of 4,000
                                     cycles, then the jobs behind complete.
                                     DECERR on the first and last LLR beat
                                     without SB_WRITE (no halt)
``axi_err_sbwr``             DR5     SLVERR in the middle of a soft-buffer
                                     write-back with dependent jobs behind, same
                                     checks. DECERR (odd seeds) or SLVERR (even
                                     seeds) on a decoded-bit write (status
                                     only, no halt)
``halt_several``             DR5,    groups submitted with one ``RING_PI`` write:
                             DR10    two parameter errors with SB_WRITE one after
                                     the other, an LLR read error near the end of
                                     a K = 6,144 walk followed by a parameter
                                     error, and a soft-buffer write error, a
                                     valid job and a parameter error, each with
                                     valid jobs behind. Every ``RESUME`` checks
                                     ``HALT`` against the halting job,
                                     and everything completes
``param_errors``             DR6     invalid (f1, f2) pairs at K = 40 (f1 = 3,
                                     f2 = 2 among them), 104, 1,008, 6,144 and
                                     random K, and every other parameter error,
                                     each with no AXI4 access and CYCLES zero,
                                     the halt rule for errors with SB_WRITE, and
                                     valid jobs in between
``ring_rules``               ---     refused accesses (SLVERR, no effect),
                                     strobes, PERM and descriptor writes while
                                     busy, RING_PI and CQ_CI limits, a full ring,
                                     completion order, IRQ_ENABLE and per-job
                                     IRQ bits, RESUME while running, write served
                                     before a read, index wrap
``retransmit``               DR2     one block sent as rv 0, 2, 3 and 1, each a
                                     first transmission with its own E, noise and
                                     soft buffer, and pairs of back-to-back jobs
                                     of one block, the first running eight
                                     iterations, the second one to three (with
                                     the same bytes or new noise, sometimes the
                                     other mode, sign count 0 or 1), so the
                                     second starts on the first one's
                                     extrinsics, hard bits and boundary
                                     vectors. Every result against the model,
                                     which starts each job clean
``random``                   ---     random jobs over the whole K range with
                                     random bus timing and PERM changes
``latency``                  ---     K = 6,144, six iterations, no stopping,
                                     back to back with a fixed-latency memory:
                                     CYCLES of each job at most 26,000 and the
                                     steady-state cycles per job
``esd_random``               ---     random jobs, half with early state decision
                                     at random thresholds and start iterations,
                                     random QPP pairs, counters included
``esd_crc_fail``             ---     decisions in half-iteration 1 (S = 1,
                                     noiseless) on a block whose CRC16 fails, so
                                     the job runs to its limit with CRC fail
``esd_high_snr``             DR3     noiseless blocks at K = 40 to 6,144, T = 40:
                                     the model must show decisions on both sides
                                     of a window edge and next to every segment
                                     boundary, none at local stages 0 and 1
``esd_k40``                  DR4     K = 40 with decisions at the ten-stage
                                     segment ends, noiseless and noisy, several
                                     start iterations
``esd_conflict``             DR4,    systematic and parity 1 of one block,
                             DR11    parity 2 of a block with a burst of eight
                                     bits flipped, T at most 30: jobs are kept
                                     only where the model's two decoders decide
                                     some bit differently
``esd_back_to_back``         DR2     pairs of one block, the first deciding more
                                     than K/2 stages over eight iterations, the
                                     second with new noise reading what the
                                     first left
``esd_after_reset``          DR2     an ESD job from iteration 1 on the memory of
                                     power-up (randomized), then a reset in the
                                     middle of an ESD decode and an ESD job in
                                     the first cycle after it
``acc_edges``                ---     back-to-back decode jobs with early state
                                     decision (T = 10 to 60, S = 1 or 2) at
                                     K = 40, 136, 6,144 and random K, mostly
                                     small, with CRC, sign, both or no stop rule
                                     and limits of 1 to 8, all queued at once on
                                     a fast memory:
                                     every counter against the model. The log
                                     counts the jobs with decided stages and the
                                     loads done before the output of the job
                                     ahead, and the test fails if no job decided
                                     a stage
``acc_last_stage``           ---     jobs that run to their limit and end on a
                                     decided stage: the model must report the
                                     last stage of a segment decided in the last
                                     half-iteration, accepted in it (S equal to
                                     the limit) or decided earlier and read
                                     (S = 1), at K = 40, 136, 528, 6,144 and
                                     random K. Each is followed by a K = 40 job
                                     with decisions from half-iteration 1, whose
                                     load must end before the output of the job
                                     ahead begins
``harq_saturate``            ---     chains of four or five transmissions in rv
                                     orders such as 0, 2, 3, 1, noiseless, E up
                                     to 1.8 N, shared and separate buffers: more
                                     than a quarter of the soft buffer at the
                                     6-bit limit
``harq_repeat``              ---     E of two to seven times N at K = 40 and
                                     6,144, with and without filler and HARQ
``harq_err_sbwr``            DR5     soft-buffer write error in a combining job,
                                     the next transmission queued behind on the
                                     same buffer: halt, no access before RESUME,
                                     then it combines with what memory holds
``harq_err_sbrd``            DR5     the same with a soft-buffer read error, and a
                                     read error while a first transmission reads
                                     back its soft buffer for its second walk
``harq_reset``               ---     reset with 16 jobs queued while a combining
                                     job reads its soft buffer, first-cycle
                                     access, reset state, a fresh job set
``random_harq``              ---     random jobs with HARQ chains interleaved,
                                     shared and separate buffers, repetition,
                                     HARQ with SB_WRITE clear on random SB_IN
                                     bytes, early state decision, random QPP
                                     pairs
``latency_harq``             ---     back-to-back retransmissions at K = 6,144,
                                     E = 18,444, six iterations, no stopping:
                                     CYCLES at most 26,000
``enc_random``               ---     encode jobs mixed with decode jobs, every
                                     rv, filler, Ncb below KW, E from 1 to four
                                     times N, every ignored field at random
``enc_k40``                  ---     K = 40 encode jobs with filler, every rv, E
                                     up to eight times N and E = 32,767
``enc_err``                  ---     input read and output write errors in the
                                     middle of encode jobs with decode jobs on
                                     both sides
``enc_reset``                ---     reset during a K = 6,144 encode job with 16
                                     jobs queued, then a fresh mixed job set
``enc_loop``                 ---     the bits an encode job wrote, as +-31 LLRs,
                                     decoded back to the information bits
``latency_enc``              ---     K = 6,144 encode jobs at E = 18,444:
                                     CYCLES at most 26,000
``perf_latency``             ---     back-to-back K = 6,144 jobs at E = 18,444
                                     and Ncb = 18,528 (a first transmission,
                                     then one block in rv 0, 2, 3, 1 and 0 on
                                     one soft buffer), six iterations, CRC24A,
                                     no stopping, on a memory that takes every
                                     handshake at once with a read and write
                                     latency of 8, 16, 32, 64 and 128 cycles:
                                     every job against the model, CYCLES
                                     equal to the port figure, and at most
                                     26,000 cycles from the first LLR request
                                     to the posting at 8 to 64 cycles, which
                                     eight outstanding 16-beat reads hide
                                     (section "Throughput with a slow memory")
``perf_latency_edge``        ---     the same at 96, 104 and 112 cycles, near
                                     the largest latency those reads hide,
                                     with the target judged at all three
``perf_backpressure``        ---     the same job set on the default memory
                                     model and host, with random READY, VALID
                                     and latency on every channel: every job
                                     against the model and CYCLES equal to the
                                     port figure. The cycles are printed and
                                     have no target
``reads_open8``              ---     an encode job of K = 6,144 beside a
                                     combining decode job, in both ring orders,
                                     with ARREADY always high and a read latency
                                     of 150 to 450 cycles, so the LLR,
                                     soft-buffer and encoder reads are open at
                                     once. Read bursts are counted at the port
                                     from the AR to the RLAST handshake: eight
                                     must be open at some point and never more
                                     than the interface note's eight.
                                     Preconditions: 32 edges in a row with eight
                                     open, ARREADY high and no R beat, so the
                                     block holds its next read back itself, and
                                     an edge with bursts of IDs 0, 1 and 4 open
``reset_sb_write``           ---     reset while soft-buffer write bursts are
                                     open (slow B channel) in a first
                                     transmission, a combining job and a job of
                                     two walks or more, each with jobs queued
                                     behind: the memory model must record an
                                     open ID 2 burst at the reset, then a
                                     first-cycle access, the reset state, no
                                     AXI4 traffic until new jobs, and a job
                                     submitted in the first cycle
``queue_full``               ---     16 jobs complete while the host reads
                                     nothing, with the interrupt masked: STATUS,
                                     IRQ_STATUS set with ``o_irq`` low, RING_PI,
                                     CQ_CI and descriptor writes refused, then
                                     ``o_irq`` high once unmasked and low after
                                     the 16 completions are consumed. Then 16
                                     more from index 16 on, a reset with the
                                     queue full, a first-cycle access, the
                                     reset state and fresh jobs
``spec_slot_owner``          ---     every word of every owned slot refused
                                     (random strobes, none among them) and
                                     unchanged, whether its job is queued,
                                     running or posted and not consumed, the
                                     slot free in the first access after CQ_CI
                                     passes it, RING_PI and CQ_CI rewritten,
                                     moved back, past their limits and written
                                     without strobes, at CQ_CI = 0 and with a
                                     full ring across the index wrap, where the
                                     slot at RING_PI is the one at CQ_CI, then
                                     both host channels on owned slots while a
                                     full ring of jobs runs
``spec_perm_busy``           ---     PERM refused from the RING_PI write on
                                     (also without strobes, and while dispatch
                                     is halted with a job held), taken once
                                     every job is posted though none is
                                     consumed, decode and encode jobs on the
                                     new table, and a table with a repeated entry
                                     taken while idle, every job on it a
                                     parameter error, the one with SB_WRITE
                                     halting
``spec_same_cycle``          ---     a write and a read presented in one cycle,
                                     the read on the register the write
                                     changes or would change: PERM, descriptor
                                     words (strobed, owned), STATUS after the
                                     RING_PI write, RING_PI, CQ_CI, IRQ_STATUS
                                     beside IRQ_ENABLE and beside the CQ_CI
                                     write that consumes the only interrupting
                                     completion, STATUS and HALT beside RESUME,
                                     RESUME without strobes, a read of RESUME,
                                     writes without strobes or without byte 0
                                     and at an unaligned address
``spec_irq_race``            ---     short decode jobs, encode jobs and parameter
                                     errors with random IRQ bits complete while the
                                     host consumes some of them and toggles
                                     IRQ_ENABLE, each write beside a read of
                                     IRQ_STATUS: IRQ_STATUS judged between two
                                     reads of CQ_PI, ``o_irq`` where CQ_PI did not
                                     move and never high two cycles after
                                     IRQ_ENABLE is cleared, every completion word
                                     read again before CQ_CI passes it
``spec_reset_halted``        ---     reset while dispatch is halted with jobs
                                     held (a one-cycle reset and a read of HALT
                                     in the first cycle, then with an
                                     interrupting completion pending and a
                                     descriptor word in the first cycle): the
                                     reset state, and the next jobs run without
                                     RESUME
``spec_dropped_zero``        ---     CRC stops at the iteration limit, where
                                     ``DROPPED`` must be zero, and below it, on
                                     a write-throttled memory
``spec_shared_output``       ---     two decode or two encode jobs writing one
                                     output buffer, the second shorter: what
                                     each wrote, and memory left with the
                                     second one's bytes over the first one's
``spec_cycles``              ---     CYCLES of decode (HARQ among them) and encode
                                     jobs within the port times: at least from the
                                     first AR handshake of the job's input to its
                                     last write response, at most from its first
                                     ARVALID to the CQ_PI read that shows it
``spec_cycles_ar_wait``      ---     CYCLES of the oldest unposted job exactly,
                                     from its first ARVALID to the cycle before
                                     the ``o_irq`` rise of its posting, when its
                                     first read falls due on a busy read address
                                     channel: a decode job behind an encode burst
                                     held by ARREADY low for 1, 5 and 20 cycles
                                     from that cycle (and a combining job), and an
                                     encode job behind a combining load with eight
                                     read bursts open, in two fill orders. The
                                     cycle in which the request falls due is taken
                                     from a copy of the job on a free channel,
                                     whose CYCLES is checked exactly as well.
                                     Two more encode jobs wait behind a
                                     combining load held on the channel, with
                                     ARREADY back 1 and 20 cycles after their
                                     input read fell due. Precondition: a burst
                                     of the load's other stream first shown on
                                     ARVALID after the input read fell due and
                                     taken before the encode job's first ARVALID,
                                     which the round-robin grants ahead of it
``reset_host``               ---     resets against the AXI4-Lite port: a reset
                                     alone held 12 to 20 cycles; the W of a
                                     write taken alone, then after the reset
                                     its AW alone with the new W six cycles
                                     later (a block that kept the old beat
                                     answers at once); R held by RREADY low and
                                     B held by BREADY low, then a write and a
                                     read in the first cycle; a write and a
                                     read presented in the first reset cycle
                                     and held through up to eight, served after
                                     it; two resets one cycle apart with an
                                     access in the cycle between. After each
                                     reset the register check below, then jobs
``reset_phases``             ---     one reset in each phase of a job, once the
                                     memory model shows it: right after the
                                     RING_PI write, before the first read;
                                     eight read bursts open (a combining load
                                     of K = 6,144 beside an encode job, slow
                                     reads); LLR, soft-buffer and encoder read
                                     bursts open; a decode of K above 2,048
                                     with the bus idle (half with early state
                                     decision); soft-buffer, decoded-bit and
                                     encoder write bursts open; and from three
                                     cycles before to one after the cycle where
                                     a lone job's ``o_irq`` rose after its last
                                     decoded-bit write response in a first run.
                                     The state wanted must be open at the reset.
                                     After each, an access in the first cycle,
                                     the register check and no AXI4 burst for
                                     300 cycles (unless that access was a job's
                                     first descriptor word), then a fresh job.
                                     The job cut in its decode, and a
                                     combining job with its own SB_IN cut in
                                     its soft-buffer write-back, are sent
                                     again as that fresh job with the same
                                     bytes: SB_IN unchanged and the result
                                     against the model
``reset_random``             ---     JOBS rounds of up to 16 random decode,
                                     combining, early-state-decision and encode
                                     jobs and parameter errors that halt
                                     dispatch, on one of five bus profiles.
                                     Once the first job is checked, a reset
                                     held 1 to 40 cycles falls at a random
                                     cycle (a third shortly after a chosen
                                     completion, a third while a burst is
                                     open), sometimes with an AXI4-Lite read,
                                     half write or unanswered write open. A
                                     fifth of the rounds fill the ring and read
                                     no completion before their reset. The
                                     checks of ``reset_phases`` follow each
                                     reset, the jobs completed before the next
                                     reset are checked, then four more
``host_regmap``              ---     every word address read out of reset: the
                                     reset value of every register under the
                                     bits the interface note fixes, SLVERR with
                                     zero data at every address not listed;
                                     every descriptor word written whole and
                                     with random strobes and read back; refused
                                     writes (any strobes, any byte of the word)
                                     to every hole, read-only register and
                                     completion word, then every word read again
                                     unchanged with no AXI4 traffic; writes at
                                     byte addresses, bits above each field of
                                     IRQ_ENABLE, RING_PI, CQ_CI and PERM, a
                                     doorbell on an empty ring; decode and
                                     encode jobs on a table written with bits
                                     above each entry and with random bits
                                     outside every descriptor field. ID and
                                     VERSION are checked against the values of
                                     the interface note, not the package
``host_axil_order``          ---     AW before W, W before AW and both together,
                                     with and without a held BREADY; a read of
                                     the same register placed while one half of
                                     the write is held back (answered before W
                                     or AW is presented: old value), in the cycle
                                     the last half is presented (new value),
                                     with AW while W follows, and while the
                                     write's response is held (new value); a
                                     write while the read's answer waits for
                                     RREADY (old value, then new); a second write
                                     or read presented behind a held response or
                                     answer, taken no earlier than it; refused
                                     writes in each order. Registers are
                                     IRQ_ENABLE, PERM entries and descriptor
                                     words, and ``o_irq`` stays low throughout
``host_irq_clear``           ---     job A posted with its interrupt bit and
                                     read, job B running, and the CQ_CI write
                                     that consumes A placed at a swept offset
                                     from B's decoded-bit write address on a
                                     fixed-latency memory. ``o_irq`` drops for
                                     as many cycles as CQ_CI leads the posting
                                     of B, so the offset where the drop goes
                                     from one cycle to none puts the write in
                                     the posting cycle, and IRQ_STATUS and
                                     ``o_irq`` must stay set there. Around that
                                     offset: B without its interrupt bit, CQ_CI
                                     written past B itself (refused before the
                                     posting, taken after, never the other way
                                     round), and PERM written while B is the
                                     only job (the same order against the end
                                     of busy), each answer matching what is
                                     read back. Then IRQ_ENABLE set and cleared
                                     around the posting of the only interrupting
                                     job: ``o_irq`` rises exactly at the later of
                                     the two effects, or is high exactly from
                                     the posting to the clear, with the posting
                                     delay and the delay of each IRQ_ENABLE write
                                     measured first
``host_resume_race``         DR5     three kinds of parameter error with
                                     SB_WRITE, and a K = 40 job whose soft-buffer
                                     write-back gets an error response (a
                                     damaged soft buffer), each with its
                                     interrupt bit and a short job held behind it,
                                     and RESUME aimed at the cycles around the
                                     posting, which ``o_irq`` shows one cycle
                                     late. By the interface note a RESUME acts
                                     in the cycle after its later handshake,
                                     and the halting completion arrives three
                                     cycles before its ``o_irq`` rise. A RESUME
                                     acting at or before the arrival must
                                     leave dispatch halted
                                     (HALT naming the job, and no access of the
                                     held job for 600 cycles unless
                                     DISPATCH_IDX shows it dispatched before
                                     the halt), a later one must release it. A CQ_PI read presented after
                                     the RESUME response that still shows the
                                     halting job unposted requires dispatch
                                     halted without any assumed delay
``host_ring``                ---     a doorbell on an empty ring (no fetch), a
                                     full ring rung again at its index and one
                                     past it, IRQ_STATUS with the completion
                                     queue full; then jobs streamed through a
                                     nearly full ring while one process reads
                                     random words of posted completions and of
                                     the slot at CQ_PI and another sends refused
                                     writes to completion words and to reserved
                                     words of owned slots. Every word read below
                                     CQ_PI must equal the model (RESULT, TAG,
                                     counters 0 to 9, reserved words) and every
                                     later read of it, and slots are rewritten
                                     as soon as CQ_CI passes them
``energy``                   DR9     K = 6,144 jobs for ``make energy``, below
``gls``                      ---     the jobs that ``make gls`` replays on the
                                     netlist: K = 40, a HARQ pair at K = 512 on
                                     two soft buffers, an encode job at K = 256
                                     and a K = 512 job with a 24-bit CRC, the
                                     CRC stop and early state decision that
                                     reads a decided state back; a SLVERR in a
                                     soft-buffer write-back and a DECERR part-way
                                     through a soft-buffer read, each with the
                                     halt, RESUME and the dependent job; a reset
                                     in a decode with the ring full, and one
                                     with read bursts outstanding and a write
                                     burst open, each followed by an access in
                                     the first cycle and one job, the last with
                                     three circular-buffer walks (implementation
                                     note, section "Netlist tests")
``lim_walks``                ---     E = 32,767 with SB_WRITE: 745 walks at K = 40
                                     (Ncb = KPI + 1, rv 3, so k0 = Ncb - 1 and the
                                     walk starts on the last position), 328 walks
                                     with filler, 6 at K = 6,144 with Ncb = KPI and
                                     with k0 = Ncb - 1, 2 at Ncb = KW, and random K;
                                     800 walks of E = 4,000 at K = 40 with F = 39
                                     (N = 5). First transmissions and combining on
                                     separate and on equal SB_IN and SB_OUT, two
                                     walks or more in the model. Two K = 6,144 jobs
                                     with E = 32,767, a limit of 8 and early state
                                     decision from iteration 1 at T = 0, combining
                                     in place, with no stop rule and with both
``lim_walks_max``            ---     the most walks the fields allow, one job at a
                                     time: E = 32,767 at K = 40 with F = 0, 20 and
                                     39 and Ncb of KPI or KPI + 1, so N is 44, 24
                                     and 5 and the load makes 745, 1,366 and 6,554
                                     walks. Seed 1 reports CYCLES of 147,740,
                                     270,696 and 1,258,577
``lim_short``                ---     E of 1, 2, 3, 7, 8 and 9 at K = 40, E from 1
                                     to K - 1 at K = 6,144 in every rv and at random
                                     K, with and without filler, HARQ on separate or
                                     equal buffers and SB_WRITE
``lim_geometry``             ---     K = 56 (ND = 4) with F = 28 to 40, so the first
                                     row of d0 and d1 is null; F = K - 1 at K = 40
                                     with N = 5; F at the end of each segment of
                                     K = 6,144 up to K - 1, so the CRC sweep starts
                                     in a later segment; Ncb = KPI + 1 in every rv;
                                     E at the one-walk bound without SB_WRITE, one
                                     above it (one walk with SB_WRITE), at N and at
                                     N + 1 (two walks, the second taking one byte)
``lim_harq_retry``           DR5     a chain of six transmissions in rv order 0, 2,
                                     3, 1, 0, 2 on two buffers, an error in the
                                     second one's write-back or soft-buffer read,
                                     an encode and a decode job queued behind it:
                                     halt, then the same transmission retried from
                                     its intact SB_IN must give the soft buffer the
                                     failed job would have given, and the chain
                                     goes on. On one shared buffer the host restarts
                                     with the first transmission instead
``lim_iter_stop``            ---     every iteration limit 1 to 8 with each stop
                                     rule (none, CRC, sign, both) in both modes,
                                     max-log scales 1 and 16 among them: every stop
                                     reason in each mode, exactly 2L half-iterations
                                     with no rule. The sign rule met at the limit
                                     (sign count L - 1, stable from iteration 2,
                                     limits 2 to 8), and sign counts of L to 15 that
                                     the limit never reaches
``lim_esd_edges``            ---     thresholds 0, 1, 121, 122 and 255 with starts
                                     of 1, L, L + 1 and 15 at limits 1, 2, 5 and 8,
                                     noiseless and noisy: no stage decided at
                                     T >= 122 or a start beyond the limit, none before
                                     half-iteration 2S - 1 with the start at the
                                     limit, stages decided at T = 0;
                                     K = 6,144 at T = 0 over eight iterations and at
                                     T = 121 and 255
``lim_enc_mix``              ---     sixteen jobs behind one RING_PI write,
                                     alternating encode and decode: encode at K = 40
                                     and 6,144 with E of 1, N - 1, N, N + 1 and
                                     32,767, F = K - 1, k0 = Ncb - 1, and decode jobs
                                     of the rate-recovery limits. Then encode jobs
                                     decoded back from their output with E = 32,767
                                     (two walks at K = 6,144, 249 at K = 40): the
                                     information bits
``lim_perm_switch``          ---     five PERM tables loaded while idle (identity,
                                     reversed, shuffled, the standard table with two
                                     entries swapped), each with decode jobs that
                                     differ in K, F, Ncb and rv, an encode job, a
                                     combining job on a soft buffer written under
                                     the table before, a decode and an encode job
                                     in rv 3 at Ncb = KPI + 1, whose walk starts on
                                     position KPI (a value, not a null, once
                                     P[0] >= ND), and an encode job decoded back on
                                     the same table
``lim_corners``              ---     random jobs with each field at an end of its
                                     range: K of 40, 56, 6,144 or random, F of 0,
                                     K - 1, K/4 or small, Ncb of KPI, KPI + 1,
                                     KW - 1 or KW, E of 1, the one-walk bound, N,
                                     N + 1 or 32,767 (loads kept to 300 walks),
                                     limits 1 and 8, sign counts 0, 1 and 15,
                                     scales 1 and 16, thresholds 0 and 255 with
                                     starts 1, L and 15, first transmissions and
                                     both kinds of HARQ, noiseless or noisy
``err_llr``                  DR5     six rounds, SLVERR and DECERR each on the
                                     first, middle and last LLR beat of a decode
                                     job. Each round has a decode job ahead that
                                     runs to its iteration limit and an encode job
                                     beside it, then the failed job (with SB_WRITE
                                     in every other round, some combining), the
                                     next transmission of its block queued on its
                                     soft buffer when it halts, and a decode job
                                     behind: status, SB_INVALID, HALT, the halt and
                                     resume checks after a hold, every job around
                                     it against the model, and the error checks
                                     below. A seventh round puts the failed job,
                                     without SB_WRITE, first in the ring with the
                                     encode job behind, so that its CYCLES is
                                     checked exactly against the ``o_irq`` rise
                                     with the encode job beside its load
``err_sbrd``                 DR5     the same on the soft-buffer read: combining
                                     jobs with and without SB_WRITE, one of
                                     three walks, and a first transmission whose
                                     last read is in its second walk, of its own
                                     output
``err_sbwr``                 DR5     the same on the soft-buffer write responses,
                                     every failed job halting, the last response in
                                     the second or third walk
``err_decwr``                ---     the same on the decoded-bit write responses:
                                     no halt, the job behind loading or decoding at
                                     the error completes, decoded bytes old or
                                     decoded, and the soft buffer of a job with
                                     SB_WRITE whole
``err_encrd``, ``err_encwr`` ---     the same on the encoder input read and output
                                     write, with decode jobs ahead and behind.
                                     Both have the seventh round too, with a
                                     K = 6,144 encode job first in the ring.
                                     ``err_encrd`` fails it on its last read beat
                                     while the decode job behind it loads, and
                                     ``err_encwr`` on its middle write response
                                     while a decode job behind it runs to its
                                     iteration limit
``err_double``               DR5     two errors in one job: an LLR or soft-buffer
                                     read error followed by the held-back error
                                     response of an earlier soft-buffer write
                                     burst, LLR and soft-buffer read DECERR on the
                                     first beat of each stream in one combining
                                     job, and a read error that ends a decode or
                                     encode job with an error armed on its output,
                                     which must never be written. Every error
                                     armed in the first three cases must answer
``err_halt_queue``           DR5     a soft-buffer write error and an LLR read
                                     DECERR in the middle of a load with ten jobs
                                     behind (two transmissions on the damaged soft
                                     buffer, encode jobs, HARQ without SB_WRITE, a
                                     parameter error with SB_WRITE that halts again
                                     after RESUME, plain decode jobs): STATUS busy
                                     and halted during the hold, nothing behind
                                     started, every job after RESUME against the
                                     model
============================ ======= ==============================================

The ``lim_*`` tests take every expected value from the model, except that an
encode job decoded back must give its information bits. For every job with
SB_WRITE in ``lim_walks``, ``lim_walks_max``, ``lim_short``, ``lim_geometry``,
``lim_enc_mix`` and ``lim_corners`` they also watch the ID 2 bursts at the
port. Each walk writes bytes k0 to Ncb - 1 and then 0 to k0 - 1 as one command
each, so its beats must visit the words from the one holding k0 to the last
and then from the first to the one holding k0 - 1, once per walk, and every
beat must be acknowledged. In a job whose SB_IN is not SB_OUT, the first
read of SB_OUT (for walk 2) must come after the responses of all of walk 1's
beats (interface note, section "Where requests meet"). Each test checks on
the model that its case is reached (two walks or more, a sign stop at
half-iteration 2L, no decided stage at T >= 122 and so on) and fails as a
test precondition otherwise. Each one was also run once against a scratch copy
of the model with one fault planted for it, and failed on the block's
results. The run times are the simulator's CPU seconds on seed 1, from
``dv/tb/run_list.sh`` with two runs in parallel on a machine running three
layout jobs (wall times were 10 to 95 seconds).

===================== ============================================= ========
test                  fault planted in the model copy               run time
===================== ============================================= ========
``lim_walks``         a load of more than 100 walks skips its last  41 s
                      walk
``lim_walks``         k0 taken as 0 where it is Ncb - 1. Position   41 s
                      Ncb - 1 is a null there, so no value moves
                      and only the walk-order watch fails
``lim_walks_max``     a load of more than 100 walks skips its last  94 s
                      walk
``lim_short``         the first LLR is taken as zero when E is      15 s
                      below 10
``lim_geometry``      R leaves out the floor(r / 32) term, which    25 s
                      counts only when F mod W is 32 or more
``lim_harq_retry``    SB_IN bytes saturate to 30 instead of 31      8 s
``lim_iter_stop``     the limit rule is tried before the sign rule  13 s
``lim_esd_edges``     a candidate needs every other state below     11 s
                      -(T + 1)
``lim_enc_mix``       bit 0 of an encode job with E = 1 inverted    24 s
``lim_perm_switch``   the identity table read backwards             28 s
``lim_corners``       T = 255 taken as T = 0                        38 s
===================== ============================================= ========

.. rubric:: Planted faults in the decode, HARQ, encode and queue tests

The other decode, HARQ, encode, K = 40, CRC, counter and queue tests were
checked the same way. Each row is a deliberate test bug, planted in a scratch
copy of the model, the scoreboard or the test and never in the project, and
each test ran once on seed 1 with it (``random`` on all five seeds of its
list). A fault that leaves its test passing marks a check that cannot fail.
The run times are the simulator's CPU seconds with the plusargs of
``dv/tb/run_list.sh``, two runs at a time on a machine running layout jobs.

==================== ============================================== ======= ========
test                 fault planted in the copy                      verdict run time
==================== ============================================== ======= ========
``harq_saturate``    a combining job keeps the byte it takes in     pass    8 s
                     place of its sum with the old soft buffer
``harq_saturate``    the sums saturate once at the end of the job,  pass    7 s
                     not walk by walk
``harq_saturate``    sums taken after the walk wrapped past         fail    7 s
                     Ncb - 1 saturate at 30
``harq_repeat``      the sums saturate once at the end of the job   fail    5 s
``random_harq``      a combining job keeps the byte in place of     fail    6 s
                     the sum
``harq_err_sbwr``    the job queued behind expected on the failed   fail    5 s
                     job's whole output, not on what memory holds
``harq_err_sbrd``    the same                                       fail    5 s
``harq_reset``       no wait for the soft-buffer reads, so the      pass    3 s
                     reset falls before the combining load
``harq_reset``       the reset 300,000 cycles after the fourth      pass    24 s
                     soft-buffer read, when the load is over
``enc_reset``        the reset 300,000 cycles after the encode      pass    17 s
                     job's first read, when the job is over
``enc_reset``        no wait for the encode job's first read. On    pass    2 s
                     seed 1 the job still ran at the reset, so
                     this fault left the case in place
``enc_random``       the last tail bit of encoder 2 inverted in     fail    2 s
                     the model's encoder
``enc_k40``          filler bits encoded as ones                    fail    1 s
``enc_err``          only old bytes allowed after an encoder        fail    3 s
                     output write error
``enc_loop``         one bit of the transmitted block inverted in   fail    1 s
                     the check against it
``strong_channel``   the same                                       fail    16 s
``strong_channel``   the model without the limit of 88 on the sum   pass,   22 s
                     of systematic and a-priori values              fixed
``k40``              a uniform vector in place of the boundary      fail    1 s
                     vector between segments at K = 40
``k40``              the extrinsic scale taken as 16 at K = 40      fail    1 s
``k40``              the iteration limit one higher                 fail    1 s
``retransmit``       the same                                       fail    11 s
``queue_full``       the same                                       fail    3 s
``retransmit``       the model starts a job on the extrinsics the   fail    14 s
                     last job of its K left
``acc_edges``        a uniform boundary vector at K = 40            fail    3 s
``crc_both_buffers`` the decoded bits of a CRC stop on an even      fail    3 s
                     half-iteration taken from the half-iteration
                     before
``random``           every job expected on the standard column      pass    5 to 12 s
                     table, seeds 1 to 4
``random``           the same, seed 5                               fail    12 s
``acc_last_stage``   the model's last-stage flags set on every      pass    5 s
                     engine of a half-iteration with decisions
==================== ============================================== ======= ========

These checks could not fail, and each is changed in this version:

* ``harq_saturate`` sent every transmission of a chain noiseless, so each
  byte already sat at 31 or -31 with the sign of the value it met. Keeping
  the byte, summing and saturating at the end all gave what walk-by-walk
  saturation gives (decoder note, section "Rate recovery"). The last
  transmission of each chain now carries sign errors on 12% of its bytes,
  and a precondition requires bytes of the other sign to meet values at 31
  or -31 in its walk. Both faults then fail (7 and 8 s).
* ``harq_reset`` and ``enc_reset`` waited for the job to start and then
  reset after a random delay, without checking that the job was still in its
  combining load, or still running, when the reset came. Each now checks
  before the reset that the soft-buffer reads of the combining job have
  begun with fewer bursts than its buffer needs (``harq_reset``), or that
  the encode job has read its input and written fewer bursts than its bytes
  need (``enc_reset``). Both late resets and the early reset of
  ``harq_reset`` then fail (3 to 24 s).
* ``random`` changed PERM with a chance of 5% per job, and only seed 5 of
  its list changed it with jobs behind, so seeds 1 to 4 never used a custom
  table. It now changes PERM at its middle job when no change came before,
  and the standard-table fault fails on all five seeds (7 to 14 s).
* ``acc_last_stage`` drew its jobs on the model's last-stage flags alone. It
  now holds the flags against the decided states the trace ends with, and
  the same fault fails the test (4 s).

* ``strong_channel`` sent codewords only. Its noiseless blocks do reach the
  largest spread the limit allows (two compared candidates 354 to 357 apart
  in the test's own recursion, 502 without the limit), but at every bit
  Ls + La and the extrinsic agree, so no decoded bit depended on the limit.
  The six blocks with a flipped parity-2 pair are added for this, and the
  test requires a decoded bit against an Ls + La beyond the limit in each.
  With the limit taken out of the model, seeds 1 and 2 fail on the decoded
  bytes of all six blocks, and on their CRC results where they have a CRC
  (29 s each).

No input found in the search for ``strong_channel``, which was capped and
not exhaustive, put two compared candidates 512 apart even without the
limit, so the test does not show a wrapped comparison at the top level. DR12
rests on the derived bound of the design review and on the saturated-input
cases of ``make test-siso``.

The changed tests pass unplanted on seeds 1 and 2 (``random`` on its five
seeds), each run on a scratch build of the changed classes. In the verdict
column, "pass, fixed" marks a fault that passed before its test was changed
and fails it now.

The ``err_*`` tests take the error rules of the interface note (sections
"Completion", "Interrupt and halt", "Encode jobs" and "Where requests meet")
stream by stream. A round of
``err_llr``, ``err_sbrd``, ``err_sbwr`` or ``err_decwr`` submits, behind one
``RING_PI`` write, a decode job that runs to its iteration limit, an encode
job, the job with the error, the next transmission of its block on its soft
buffer when it halts, and a decode job behind. A round of ``err_encrd`` or
``err_encwr`` has decode jobs on both sides of the failed encode job. The six
rounds of a test put SLVERR and then DECERR on the first, middle and last
beat or response of the stream. Every test but ``err_decwr`` adds a seventh
round, described with the CYCLES check below. A DECERR read answers every
beat of its burst, every errored read beat carries inverted data and a DECERR
write burst is not stored, so a block that used the data of an errored beat
would write a wrong soft-buffer value.
Soft-buffer errors fall in walk order, and the first and last words of a
walk are different words because the jobs use rv 1 with Ncb in (48R, 56R],
which puts k0 at 16R. The last read of a job of several walks is in its last
walk, of SB_OUT.

A port monitor records the request, handshake and last beat or response of
every burst and every error response, and each failed job is judged on them:

* its status (0x10 plus the ID), SB_INVALID and HALT against the model, and
  the halt, hold and resume checks above, with ``STATUS`` reading busy and
  halted during the hold. The jobs around it are checked against the model as
  usual, in ring order,
* the stage of every other job of the round when the first error response
  came back: load from its first input request to its last load beat or
  response, output likewise on ID 3, decode in between, and an encode job
  from its first read to its last response. The test fails as a test
  precondition when no other job is in one of them. The load of the failed
  job is timed by the block to end with the decode ahead, so the rounds with
  the error at the last beat or response run on a memory without stalls
  beside a K = 6,144 encode job of E = 32,767,
* CYCLES at least from the first input handshake to the last beat or
  response of the job and at most to the completion read. Only the failed
  job interrupts, so when every job ahead of it was read before its last
  beat or response, CYCLES must equal the cycle before the ``o_irq`` rise
  less the first ARVALID of its first input burst (interface note, section
  "Completion"). Otherwise its completion may have waited for the jobs
  ahead, which is not counted, and the rise bounds CYCLES from above only.
  In the first six rounds the job ahead is always still running, so the
  seventh round puts the failed job first in the ring, and the test fails as
  a test precondition when no failed job was checked exactly,
* the company of the seventh round, which can only come from behind. In
  ``err_encrd`` the decode job behind loads beside the failed encode job,
  and in ``err_encwr`` a decode job behind, run to its iteration limit,
  decodes beside the failed write. Behind a failed decode job the interface
  note allows an encode job to start before the load has ended, because the
  encoder runs beside the decode pipeline, only loads and outputs run one at
  a time, and jobs dispatched before a halt run on (sections "Interrupt and
  halt", "Encode jobs" and "Where requests meet"). That round therefore asks
  for company like the others. In ``err_llr`` and ``err_sbrd`` its failed
  job has no SB_WRITE and cannot halt dispatch, and the encode job behind
  starts beside its load. The failed job of ``err_sbwr`` must have
  SB_WRITE, and the note also allows the block to start no job behind such
  a job before its load has ended, which is what it does. The seventh round
  of ``err_sbwr`` therefore asks for no company, and its failed job runs
  alone,
* after a load error (ID 0, 1 or 2) each byte of SB_OUT holds its old value
  or the value after one of the job's walks, from the model's rate recovery
  with the LLRs of the first walks, and no byte is written more often than
  the walks allow. The decoded buffer is untouched,
* after a decoded-bit write error each decoded byte holds its old value or
  the model's, and the soft buffer of a job with SB_WRITE is complete and
  written exactly WK Ncb times, because the load ended before the output,
* after an encoder error the output is untouched (ID 4) or each byte old or
  encoded (ID 5), as the scoreboard checks.

The interface note leaves free which status a job reports when two of its
streams answer with an error. ``err_double`` therefore accepts either
stream's status, and requires the halt and soft-buffer-invalid bits, which
all three load streams set. Both armed errors of each of its first three
cases must answer, or the test fails as a test precondition. The held-back
write response makes the read error come first, and the read error is
placed 384 bytes into its stream, so that it is read while that response is
still held. In the combining job both reads are armed on their first beat,
because a DECERR burst in the middle of one stream ends the load before the
other stream reaches a word in its middle. An encode job reads all
its input before it writes, and a decode job ends in its load before its
output, so in the last two cases of ``err_double`` the armed write must
never be reached and no burst of its stream may appear.

The note leaves free how many bursts the stage issues after an error
response, each inside the job's own buffers. The windows check that every
burst lies in a buffer of a job that is still queued, so a burst of the
failed job inside the buffer of another queued job would not be caught.

Each ``err_*`` test was also run once on a scratch copy of the testbench
with one deliberate test bug planted in the model, in an expected value or
in the testbench, and failed. The run times are the simulator's CPU seconds on
seed 1 (``dv/tb/run_list.sh`` plusargs, two runs in parallel on a machine
running layout jobs and other builds, wall times 14 to 140 seconds as the
load changed). The runs of the fault that reads CYCLES one higher were
made one at a time on the seventh round as it stands now.

==================== ============================================== ========
test                 fault planted in the copy                      run time
==================== ============================================== ========
``err_llr``          the soft-buffer values of the last walk left   14 s
                     out of the bytes allowed after a load error
``err_sbrd``         the same                                       16 s
``err_sbwr``         the model sets no halt after a soft-buffer     14 s
                     write error
``err_decwr``        the soft buffer expected one higher after an   11 s
                     output error
``err_decwr``        only old decoded bytes allowed after an        11 s
                     output error
``err_encrd``        an encoder read error expected as 0x15         11 s
``err_encwr``        only old bytes allowed after an encoder        11 s
                     write error
``err_double``       only the second stream's status allowed when   17 s
                     both answered
``err_double``       the held soft-buffer write error of the first  15 s
                     case never answers
``err_double``       the two reads of the combining job armed in    17 s
                     the middle of their streams
``err_llr``          CYCLES read by the host 250 higher, and the    13 s
                     same in ``err_sbrd``, ``err_sbwr`` and
                     ``err_encrd`` (9 to 14 s)
``err_llr``          CYCLES read by the host one higher, caught     11 s
                     by the exact check of the seventh round, and
                     the same in ``err_sbrd``, ``err_sbwr`` and
                     ``err_encrd`` (8 to 12 s)
``err_encwr``        CYCLES read by the host one higher, caught     13 s
                     by the exact check of the seventh round alone
``err_halt_queue``   the model sets no halt after a soft-buffer     13 s
                     write or LLR read error
==================== ============================================== ========

Planted faults in the control and reset tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The early-state-decision, reset, ring, halt, host-port and ``spec_*`` tests
were checked the same way. For the main claims of each test (its row above
and its own test preconditions), with the reachability of early state
decision, the first access after each reset, slot ownership and halt and
resume first, one fault was planted in a scratch copy of the model, the
scoreboard or the testbench, and the test ran on seed 1 in that copy. Not
every claim of a row has a fault. These are deliberate test bugs planted in
a scratch copy, never in the project. The faults were built into three such
copies, each fault behind its own plusarg, and every run enabled exactly one
of them. A fault that still passed marks a check that cannot fail, and so
does a test that passed without reaching its case. The fixes below were
built into the same copies behind one more plusarg, so each such fault was
run with the fix off and then on. The fixes in ``stn_tb_tests.svh`` and
``stn_tb_feature_tests.svh`` came later and were run in two more scratch
copies, one with the test code before the fix and one with it, each holding
the same faults behind their own plusargs. The run times are the simulator's
CPU seconds of the run that gave the result, and for a fixed fault the run
with the fix (``dv/tb/run_list.sh`` plusargs, one to four runs at a time on
a machine running other builds, wall times 2 to 245 seconds).

======================== ========================================== ========= ========
test                     fault planted in the copy                  result    run time
======================== ========================================== ========= ========
``reset_queue_full``     the reset task of the environment returns  passed,   6 s
                         one cycle later, so the first access after fixed
                         every reset comes in the second cycle
``reset_axil``           the same                                   passed,   4 s
                                                                    fixed
``reset_axi``            the same                                   passed,   5 s
                                                                    fixed
``reset_sb_write``       the same                                   passed,   6 s
                                                                    fixed
``esd_after_reset``      the same                                   passed,   5 s
                                                                    fixed
``spec_reset_halted``    the same                                   passed,   2 s
                                                                    fixed
``reset_host``           the same                                   passed,   5 s
                                                                    fixed
``reset_random``         the same                                   passed,   17 s
                                                                    fixed
``reset_phases``         the same, on seed 2, because seed 1 stops  passed,   25 s
                         at an assertion of the block (below)       fixed
``spec_same_cycle``      a read with no delay presented one cycle   passed,   5 s
                         after the write beside it                  fixed
``spec_irq_race``        the same                                   passed,   4 s
                                                                    fixed
``ring_rules``           the same                                   passed,   9 s
                                                                    fixed
``reset_host``           the W of the W-alone case never presented  passed,   6 s
                                                                    fixed
``reset_sb_write``       the third job loads in one walk            passed,   9 s
                                                                    fixed
``reset_phases``         the decode reset placed 20 cycles after    passed,   11 s
                         the RING_PI write, before any LLR read     fixed
``reset_axi``            the wait for two read bursts open stops    passed,   5 s
                         at one                                     not shown
``reset_axi``            the wait for two read bursts open ends     passed,   6 s
                         once the count has fallen back to one, so  fixed
                         one is open at the first reset
``reset_queue_full``     the reversed PERM table never written, so  passed,   7 s
                         the reset has nothing to clear             fixed
``reset_axil``           the reset assertion of the protocol        caught    5 s
                         checker requires AWREADY high in reset
``reset_axil``           the write and read meant for the first     passed,   5 s
                         reset cycle presented one cycle earlier    fixed
``reset_host``           the same for the write and read held       caught    237 s
                         through the reset, which then hang until
                         the cycle watchdog
``esd_conflict``         parity 2 from the same block, no bit       caught    2 s
                         flipped
``esd_k40``              every job at T = 200                       caught    1 s
``esd_high_snr``         the model accepts a candidate at local     caught    4 s
                         stage 1
``esd_crc_fail``         the descriptor checks the block's own      caught    1 s
                         CRC24A
``esd_crc_fail``         start iteration 2 instead of 1             caught    1 s
``esd_random``           no job with early state decision           passed,   3 s
                                                                    fixed
``esd_random``           ``DECIDED_RD`` expected one higher where   caught    4 s
                         it is not zero, and the same in
                         ``esd_back_to_back`` (4 s)
``esd_after_reset``      the reset placed after the first LLR       passed,   5 s
                         burst, in the load instead of the decode   fixed
``esd_after_reset``      the job on power-up memory at T = 200,     passed,   4 s
                         deciding nothing                           fixed
``spec_slot_owner``      the slot one past the one CQ_CI has just   caught    8 s
                         passed written as free
``spec_perm_busy``       the model keeps the old table after PERM   caught    4 s
                         is taken with completions posted
``spec_dropped_zero``    the DROPPED bound given at the iteration   caught    4 s
                         limit as well
``spec_shared_output``   memory expected with the first writer's    caught    4 s
                         bytes
``spec_cycles``          CYCLES read by the host 250 higher         caught    4 s
``spec_irq_race``        every completion taken as interrupting     caught    3 s
``host_regmap``          PERM reset values taken one entry along    caught    4 s
``host_axil_order``      the read of the last-half case one cycle   caught    1 s
                         late
``host_irq_clear``       the CQ_CI sweep stops two offsets short    caught    0.4 s
                         of the posting
``host_resume_race``     the halting arrival taken one cycle        caught    6 s
                         earlier
``host_ring``            RESULT expected with one more              caught    3 s
                         half-iteration
``halt_several``         HALT expected to name the latest halting   caught    4 s
                         job
``axi_err_llr``          RESUME written, and 300 cycles waited,     caught    6 s
                         before the check of held accesses
``axi_err_sbwr``         the model sets no halt after a             caught    230 s
                         soft-buffer write error
``param_errors``         CYCLES of a dispatch error expected as 1   caught    6 s
``reads_open8``          reads answered in 2 to 6 cycles, and the   passed,   3 s
                         same with ARREADY high in one cycle in     fixed
                         ten (5 s)
``reads_open8``          one first transmission in each round, a    caught    5 s
                         single read stream
``spec_cycles_ar_wait``  ARREADY back two cycles after RING_PI in   caught    13 s
                         the rounds behind a held combining load,
                         before the input read falls due
======================== ========================================== ========= ========

"Caught" means the test failed on the fault. "Fixed" means the fault passed
with the fix off and fails with it on. "Not shown" means the fault did not
take the test off its case, so no weakness was shown either way: the wait
for one read burst still had four open at the reset.

The ``reads_open8`` faults first passed because the fast memory and the
rare ARREADY still reached eight open reads, the first since the R channel
then limits the reads and the second since eight requests fit in the
latency. Eight open reads alone do not show that the block holds its next
read back at its own limit. The two rows marked fixed were run on the test
as it is now, and without the fix they are the runs above. The same test
was also run on two scratch copies of the RTL package with the limit of
outstanding reads set to 9 and to 7, which are design faults rather than
test bugs. It failed on both, on nine bursts open at the port and on never
reaching eight. The memory model and the protocol checker take that limit
from the package, so only the test's own count, typed from the interface
note, catches the first.

The fixes are these:

* Every test runs through ``stn_tb_host_tests``, which now watches the edge
  that first samples ``i_rst_n`` high after each reset and fails the test as
  a test precondition when none of AWVALID, WVALID and ARVALID is high there.
* ``same_cycle`` of ``stn_tb_spec_tests`` requires AW, W and AR at one edge.
* ``reset_host`` requires the W of its W-alone case taken before the reset.
* ``reset_sb_write`` requires the model to give its third job two walks or
  more.
* The decode reset of ``reset_phases`` requires the job's last LLR word read
  before the reset.
* ``reset_axi`` requires two read bursts or more open at its first reset, as
  the memory model records them, and one at a reset under ordinary traffic
  that waits for reads. Its log gives the counts (4 and 3 at the first reset
  on seeds 1 and 2).
* ``reset_queue_full`` reads IRQ_ENABLE and every PERM entry back before its
  reset.
* ``ring_rules`` requires AW, W and AR at one edge for each write and read it
  presents together, as ``same_cycle`` of ``stn_tb_spec_tests`` does.
* ``esd_random`` requires some job with decided stages in the model's trace,
  as a test precondition. Its log gives the count (7 and 2 of 16 jobs on
  seeds 1 and 2).
* ``reset_axil`` samples the host port at every edge of its four resets and
  checks them against the reset rules of the interface note: no READY and no
  B or R VALID while the reset is sampled, AW, W and AR of the fourth case
  low at the edge before the reset and high at its first edge, and each
  access of the first cycle after a reset valid at the first edge that
  samples the reset released and held until taken. It also requires AW taken
  without W before the second reset, and AR taken with R not taken before
  the third, for which it holds RREADY low.
* ``reads_open8`` counts read bursts at the port from the AR to the RLAST
  handshake against the interface note's eight, where it took the limit from
  the design package before. Both faults then fail on the precondition of 32
  edges in a row with eight open, ARREADY high and no R beat (0 and 3 edges,
  against 280 on the memory of the test).
* ``spec_cycles_ar_wait`` adds two encode jobs behind a combining load that
  is held on the read address channel when their input read falls due, and
  requires a burst of the load's other stream granted ahead of them (see
  its row above).
* ``esd_after_reset`` draws its job on power-up memory again, up to eight
  times, until the model decides stages in it, and fails as a test
  precondition when none does. Its reset waits for the last LLR word of the
  K = 6,144 job to be read, with no read open, and comes 2,000 to 12,000
  cycles later. The test then requires, from the memory model's records,
  that word read with no read burst open at the reset and no decoded-bit
  write of the job, and counts ``reset_during_esd_decode`` only then.

With these fixes the five tests passed unplanted on seeds 1 and 2, with the
job counts of the regression list (``reset_axi`` 6 s on both seeds,
``reset_queue_full`` 6 and 8 s, ``ring_rules`` 8 and 10 s, ``esd_random`` 4
and 5 s, ``esd_after_reset`` 5 and 3 s). ``ring_rules`` and
``esd_after_reset`` are in the regression list on seed 1 only.

Unplanted, with the job counts of the regression list, ``reset_axil`` and
``reads_open8`` pass on seed 1 (6 and 5 s), their only seed in the list, and
``strong_channel`` passes on seeds 1 and 2 (32 s each).
``spec_cycles_ar_wait`` meets all its preconditions on seeds 1 and 2, with
one soft-buffer burst granted ahead of each encode job behind the held load,
and fails on CYCLES alone, as listed in the known issues (12 s each). There
CYCLES exceeds E - R by 3 and 22 cycles in the new rounds, again the cycles
that the first ARVALID waited after the read fell due.

These weaknesses are still open:

* ``first_cycle_access`` counts ``reset_first_cycle_access`` without
  checking the cycle. The watch above checks it.

With the first access after every reset one cycle later, ``reset_phases``
on seed 1 stopped at the block's own assertion ``a_beat_held`` of
``stn_stop_packer`` at its one-cycle reset with a decoded-bit write burst
open. A first access in the second cycle is legal host behaviour, so this is
a case for the design, not a fault of the test. The same assertion stops the
unplanted ``reset_phases`` on seed 5 at the same phase (seeds 3, 4 and 6
pass), which is not in the regression list.

The interface note states an outcome wherever host requests meet. Each of
these rules has a test that reaches it:

============================================= ==================================
rule (interface note)                         tests
============================================= ==================================
write to an owned descriptor slot refused     ``spec_slot_owner``,
                                              ``spec_same_cycle``, ``ring_rules``
PERM refused while busy, table in force       ``spec_perm_busy``, ``ring_rules``,
                                              ``random``
write served before a read pending with it    ``spec_same_cycle``,
                                              ``spec_irq_race``, ``ring_rules``,
                                              ``host_axil_order``
completion word below CQ_PI final             ``spec_irq_race``, ``host_ring``
                                              and every completion check
RING_PI and CQ_CI limits, full ring           ``spec_slot_owner``, ``ring_rules``,
                                              ``queue_full``, ``host_ring``,
                                              ``host_irq_clear``
IRQ_STATUS and ``o_irq`` against the indices  ``spec_irq_race``,
                                              ``spec_same_cycle``, ``queue_full``,
                                              ``host_irq_clear``
RESUME while not halted, halt and reset       ``spec_same_cycle``,
                                              ``spec_reset_halted``, ``ring_rules``,
                                              ``host_regmap``
halting completion in the cycle of RESUME     ``host_resume_race``
soft-buffer walk order, SB_IN equal to SB_OUT ``harq_saturate``, ``random_harq``,
                                              ``harq_repeat``
two jobs writing one output buffer            ``spec_shared_output``
============================================= ==================================

The overlaps whose order the note leaves free (an output that overlaps a
later input, an encode job and a decode job on one buffer, overlapping soft
buffers that are not equal) have no outcome to check.

The ports show the cycle a completion is posted through ``o_irq``, which
follows IRQ_STATUS one cycle later, and the cycle a CQ_CI write takes effect
the same way, so ``host_irq_clear`` and ``host_resume_race`` can place a host
write in the posting cycle. On the fixed-latency memory the drop of ``o_irq``
shortens by exactly one cycle per step of the offset, so the placement is
exact for CQ_CI. ``host_resume_race`` judges each RESUME by the cycle rule
of the interface note (section "Interrupt and halt"), and its check with a
CQ_PI read after the RESUME response needs no cycle rule. A first version of
the test took the RESUME to act with the delay that a CQ_CI write shows on
``o_irq``, one cycle later than the note now states, and failed on it.
``host_irq_clear`` accepts either the old or the new CQ_PI and busy state
for a CQ_CI or PERM write in the posting cycle, where the note has the old
one, and requires that the answer agree with what is read back and never go
from taken to refused as the write moves later.

``host_regmap`` fails on bits outside the fields of a register that read
nonzero, which the note has read as zero. It takes bits outside the fields of a descriptor word to be ignored by
the job, as the note states.

``DROPPED`` is given exactly only where no half-iteration can follow H: zero
for a stop other than CRC and for a CRC stop at H equal to twice the
iteration limit. The scoreboard's bound is zero in both cases, so these are
exact checks, and ``spec_dropped_zero`` makes sure the second one is reached.
The sign-stability exception of the note never meets a CRC stop, because a
stable iteration repeats the decisions of the one before, whose CRC would have
stopped the job already. Otherwise only the bound is defined.

Where a test relies on a property of the model's decode (decisions in the
first half-iteration, a conflict, saturation, two walks), it checks the
property on the job and fails as a test precondition when it does not hold,
so the test cannot pass without reaching its case.

The decode of a job is not visible at the ports, so ``acc_edges`` and
``acc_last_stage`` judge its start from what is. A job's load has ended with its
last LLR beat and its last soft-buffer write response. The output of the job
ahead begins after that job's decode has ended, with its first decoded-bit
write address. A job whose load ended before that address could start its
decode as soon as the decode ahead ended, which is the case where the last
access strobes of one job and the first strobes of the next meet. Whether the
decode started in exactly the next cycle is not observed. Both tests print one
line per job with these cycles and the margin between them.

========================== =====================================================
run                        result
========================== =====================================================
``acc_edges``, seed 1      24 jobs, 18 with decided stages, 7 of 23 loads done
                           before the output ahead (margin -2,497 to 211 cycles)
``acc_edges``, seed 2      24 jobs, 20 with decided stages, 9 of 23 loads done
                           before the output ahead (margin -2,613 to 190 cycles)
``acc_last_stage``, seed 1 6 jobs drawn to end on a stage accepted in their
                           last half-iteration and 6 on one decided earlier,
                           every follower loaded 24 to 149 cycles before the
                           output
``acc_last_stage``, seed 2 the same counts, 35 to 149 cycles
========================== =====================================================

The four runs pass with every counter equal to the model, on the block as it
is and on the block before the engines registered their access strobes
(``dv/tb/run_list.sh``, as ``make test-top`` runs it). Most loads that end
after the output ahead follow a job that stopped early by CRC or sign
stability (20 of 30 on the two seeds), and the others follow a job that ran to
its limit.

The ``energy`` test takes ``+ES_N0``, ``+ESD``, ``+ESD_THRESH``,
``+ESD_START``, ``+STOP`` (``crc``, ``sign``, ``both`` or ``none``), ``+SIGN``
and ``+ITER_LIMIT``, by default the CRC stop, a sign count of 3 where the sign
rule is on, and a limit of 8. Its jobs are K = 6,144, (f1, f2) = (263, 480),
rv 0, Ncb = KW, E = 18,444, CRC24A and log-MAP, with payload and noise from
the seed alone, so one seed gives the same jobs with early state decision on
and off. Each job prints one ``ENERGY`` line with its half-iterations, stop
reason, status, CRC result, the bit errors of its decoded buffer against the
transmitted block and the eleven counters.

The block dispatches a job only when the job ahead can no longer halt, so in
``halt_several`` the second halting job of a group is dispatched after the
first ``RESUME`` and halts on its own, and each group needs two ``RESUME``
writes. The interface allows several jobs to halt before one ``RESUME``, and
the driver and scoreboard accept both orders, but that path of theirs is not
reached by this block.

The other findings are checked outside this testbench as well. DR3 and DR4
have the formal proofs, DR7 the assertions of the RAM wrappers, DR8 the
counter check of every job and DR9 ``make energy``.

Throughput with a slow memory
-----------------------------

The throughput target of the requirements (at most 26,000 cycles from the
first LLR fetch to completion for K = 6,144 at six full iterations with
stopping disabled, with the DMA traffic of adjacent jobs overlapped) names
no memory latency. ``make latency`` measures it on a memory with a read
latency of 8 cycles and a write latency of 4, and ``perf_latency`` and
``perf_latency_edge`` measure it from the ports on slower memories.

The latency that the read stream can hide follows from the interface note.
At most eight read bursts of at most 16 beats are outstanding, so 128 beats
can be in flight. At 8 bytes per cycle one beat arrives every cycle, and a
burst holds one of the eight places from its address to its last beat, that
is for the read latency L and then its own 16 beats. The eight places keep
one beat a cycle coming while 8 x 16 >= L + 16, so up to L = 112 cycles. We
therefore judge the target at every latency up to 112 cycles (8, 16, 32 and
64 in ``perf_latency``, 96, 104 and 112 in ``perf_latency_edge``), and 128
cycles is reported as a measured figure only. Note that nothing hides the
latency of the first read of a load or of the last write responses of the
load and of the output, so each job pays a few latencies in full. The
interface note does not say how much room each read stream has, so it does
not promise that one stream, or the two of a combining load, can use all
eight places.

The memory model takes every handshake at once, returns the first beat of a
read burst L cycles after its address handshake and answers a write burst L
cycles after its last beat (``stn_tb_mem_cfg::set_latency``). Every job has
its interrupt bit set and the consumer clears each completion before the next
one is posted, so each posting shows at the ports as a rise of ``o_irq`` one
cycle later. A job is measured from the first cycle with ARVALID on its LLR
buffer to the cycle before that rise, and CYCLES must equal this figure,
because the interface note defines it so for the oldest unposted job
(section "Completion"). A first version of the test took the completion as
the arrival three cycles before the rise (section "Interrupt and halt"), and
CYCLES came out two cycles above its figure on every job. The jobs have a
fixed 24-bit CRC, because the CRC sweeps change the figure. A first version
of the test drew the CRC length and found jobs with a CRC posted 19,918
cycles apart and jobs without one 19,145 cycles apart. The log prints, for
each job, the cycles at the ports, CYCLES, the load (to the later of its
last LLR beat and its last soft-buffer write response), the most read bursts
open during the load, the output span and the distance from the posting of
the job ahead.

Seed 1 gave these figures (``dv/tb/run_list.sh`` plusargs, six jobs a point,
cycles from the first LLR request to the posting):

=========== ================ ================ ================ ======
L (cycles)  first            retransmissions  loads, first and target
            transmissions                     retransmission
=========== ================ ================ ================ ======
8           23,445 to 23,603 25,241           3,016 to 3,105,  26,000
                                              4,667 to 4,733
16          23,459 to 23,618 25,249           3,030 to 3,121,  26,000
                                              4,683 to 4,687
32          23,491 to 23,634 25,265           3,061 to 3,153,  26,000
                                              4,715 to 4,742
64          23,555 to 23,666 25,292 to 25,297 3,125 to 3,217,  26,000
                                              4,779 to 4,817
96          23,619 to 23,691 25,329           3,190 to 3,281,  26,000
                                              4,887 to 4,929
104         23,635 to 23,706 25,463 to 25,630 3,206 to 3,297,  26,000
                                              5,093 to 5,130
112         23,697 to 23,729 25,774 to 25,933 3,265 to 3,351,  26,000
                                              5,366 to 5,405
128         23,897 to 23,975 26,257 to 26,535 3,449 to 3,576,  none
                                              5,865 to 6,008
random      23,880 to 24,213 26,155 to 26,422 3,324 to 3,888,  none
                                              5,832 to 5,869
=========== ================ ================ ================ ======

The last row is ``perf_backpressure``, seed 1, with random handshakes (seed
2 gave 23,899 to 26,421). The target holds at every latency up to 112
cycles, with 67 cycles to spare at 112, and every job at a fixed latency
had eight read bursts open during its load. The worst job of a point is a
retransmission. Up to 96 cycles the retransmissions of a point are within
5 cycles of each other, and at 104 and 112 cycles the ones behind another
retransmission are the slowest. The postings of a steady run are 19,934 to
19,956 cycles apart at every latency up to 112, and 19,941 on most jobs, so
the memory does not set the pace, and the slower loads only lengthen each
job. Only the first retransmission at 104 and 112 cycles is posted later,
20,067 and 20,077 cycles after the first transmission ahead of it.

The LLR stream of a first transmission keeps eight read bursts open by
itself, because its buffer holds eight bursts, and its load grows by about
110 cycles from 8 to 64 cycles, close to the latencies that nothing inside
one load hides (its first read and its last write response). A
retransmission grows by 85 to 135 cycles over the same range and by 670 to
730 at 112 cycles, where the LLR and soft-buffer streams together fall
below one beat a cycle. Both loads exceed their budgets of 3,200 and 4,800
cycles by 17 cycles at 64 cycles (rate recovery note).

The 24-bit CRC costs the back-to-back jobs about 780 cycles each. At 8
cycles the retransmissions take 25,241 cycles, against 24,457 to 24,462 in
``make latency``, whose seed draws no CRC for its HARQ chain.

``perf_latency`` and ``perf_latency_edge`` take ``+PERF_LATENCY`` with their
own list of latencies (``+PERF_LATENCY=16,64``). On seed 1 they took 41 and
25 CPU seconds and ``perf_backpressure`` 9 (wall times of 83, 48 and 35
seconds).

Cover points
------------

Each test prints ``COVER name count`` lines, and ``make test-top`` adds them
up in ``build/tb/cover.txt``. The required points and the test that hits each
of them on its fixed seed are listed in ``dv/tests/cases/cover_points.list``.
The coverage check reads that list and fails on a required point with no
hit, unless ``dv/tests/cases/known_issues.list`` names it in a line
``cover <name> <reason>``. The counts come from the testbench itself, because
``get_coverage()`` returns 0 in Verilator.

Most points are counted by the scoreboard from the model's result of each
checked completion, so a point counts only for a job that the block completed
and the testbench checked. The others are counted where the event happens: in
the memory model, the host driver, the protocol checker or the test.

========================================== ===========================================
cover point                                hit when
========================================== ===========================================
``k_40``, ``k_below_512``,                 a successful decode with K = 40, with K
``k_6144``                                 from 48 to 504, with K = 6,144
``mode_log_map``, ``mode_max_log``         a successful decode in either mode
``filler``, ``ncb_below_kw``,              F above zero, Ncb below KW, SB_WRITE set
``sb_write``
``rv_first_0`` to ``rv_first_3``           a first transmission of each rv
``rv_harq_0`` to ``rv_harq_3``             a combining (HARQ) job of each rv
``harq_chain_shared``,                     a HARQ chain in one soft buffer, or
``harq_chain_separate``                    alternating between two
``harq_saturate``                          a chain whose last soft buffer has more
                                           than a quarter of its bytes at +-31
``harq_saturate_high_wrapped``,            a combining sum above +31, or below -31, at
``harq_saturate_low_wrapped``              a position the walk reaches after it has
                                           wrapped past Ncb - 1
``repeat_walks``,                          a load of two walks or more, and one with
``repeat_e_above_ncb``                     E above Ncb
``repeat_read_error``                      a read error in the second walk
``stop_STOP_CRC``, ``_SIGN``,              each stop reason of a successful job, and
``_LIMIT``, ``stop_STOP_NONE``             stop reason 0 of a job ended by an error
``crc_CRC_PASS``, ``_FAIL``,               each CRC result
``_NOT_CHECKED``
``crc_stop_odd_half``,                     a CRC stop on an odd and on an even
``crc_stop_even_half``                     half-iteration (either hard-decision
                                           buffer)
``sign_stop_before_limit``                 a sign stop before the iteration limit,
                                           counted by ``sign_successor``
``sign_stop_behind_held_output``           the same while a K = 6,144 output holds
                                           the other buffer under back-pressure
``esd_on``, ``esd_decided``                a job with early state decision, and one
                                           with decided stages
``esd_decided_first_half``                 stages decided in half-iteration 1
``esd_first_half_then_crc_fail_at_limit``  the same job ends at its iteration limit
                                           with the CRC failed
``esd_window_edge``                        local stages 31 and 32 of one segment both
                                           decided
``esd_segment_edge``                       the last stage of a segment and stage 2 of
                                           the next both decided
``esd_k40_boundary``                       the same at K = 40
``esd_conflict``                           the two decoders decide some bit
                                           differently, so a flagged word carries a
                                           bit that contradicts the receiver's own
``esd_pair``                               a job reads the decisions its predecessor
                                           left
``esd_ends_on_accepted_stage``,            a job ends on a last segment stage accepted
``esd_ends_on_read_stage``                 in its last half-iteration, or decided
                                           earlier and read in it
``load_done_before_previous_output``       a load ends before the first decoded-bit
                                           write address of the job ahead
``qpp_random_pair``                        a valid (f1, f2) off the table
``transmitted_checked``                    decoded bytes checked against the sent
                                           block
``strong_limit_spread``                    a last half-iteration whose inputs without
                                           the limit of 88 would give two compared
                                           candidates more than 357 apart
``strong_limit_decides``                   a decoded bit against an Ls + La beyond
                                           the limit of 88
``rv_sequence``,                           one block as four first transmissions, and
``same_block_pair``                        two jobs of one block back to back
``ring_full``                              16 jobs behind ``RING_PI``, one more
                                           refused
``cq_full``                                16 completions posted and not consumed
``ring_refusals``,                         refused index, register and slot writes
``refused_access``
``irq_masked``, ``irq_unmasked``           an interrupting completion pending with
                                           ``IRQ_ENABLE`` clear and ``o_irq`` low,
                                           and with it set and ``o_irq`` high
``irq_enable_toggle``,                     ``IRQ_ENABLE`` set while a completion is
``irq_bit_clear``                          pending, and a completion without its IRQ
                                           bit
``perm_custom``                            a job on a column table other than the
                                           standard one
``resume``                                 a ``RESUME`` after a halt
``param_STATUS_PARAM``, ``_QPP``           parameter and (f1, f2) errors at dispatch
``encode``, ``encode_repeat``,             encode jobs, with E beyond N, with filler,
``encode_filler``,                         of each rv, and the encode-decode loop
``encode_rv_0`` to ``_3``,
``encode_loop``
``status_STATUS_AXI_<stream>``             an error response ending a job, for each of
                                           the six streams (LLR_RD, SB_RD, SB_WR,
                                           DEC_WR, ENC_RD, ENC_WR)
``fault_STREAM_<stream>_slverr``,          SLVERR and DECERR armed on each stream
``_decerr``
``axi_ar_id0``, ``_id1``, ``_id4``,        a burst of each stream
``axi_aw_id2``, ``_id3``, ``_id5``
``axi_aw_len16``, ``axi_w_partial``        a 16-beat write burst, a partial strobe
``axi_b_choice``, ``axi_r_choice``         responses of two IDs due in one cycle
``axi_reads_open8``                        eight read bursts open at once
``bp_axi_aw``, ``bp_axi_w``,               backpressure on each channel, below
``bp_axi_b``, ``bp_axi_ar``,
``bp_axi_r``, ``bp_axil_aw``,
``bp_axil_w``, ``bp_axil_b``,
``bp_axil_ar``, ``bp_axil_r``
``reset_alone``                            a reset with no job and no access open
``reset_first_cycle_access``               a write and a read presented in the first
                                           cycle out of reset
``reset_between_aw_and_w``                 a reset between AW and W of a write
``reset_axil_valid_held``,                 an AXI4-Lite VALID, or an AXI4 R or B
``reset_axi_response_held``                VALID, high in the first reset cycle
``reset_axi_open``,                        a reset with AXI4 transactions open, with
``reset_reads_open``,                      read bursts open, with write bursts open
``reset_writes_open``
``reset_ring_full``, ``reset_cq_full``     a reset with 16 jobs behind ``RING_PI``,
                                           and with 16 completions not consumed
``reset_during_decode``,                   a reset during a decode, a combining load,
``reset_during_harq_load``,                an encode job, a soft-buffer write-back
``reset_during_encode``,                   and an ESD decode
``reset_during_sb_writeback``,
``reset_during_esd_decode``
``reset_open_ar_id0``, ``_id1``, ``_id4``  a reset with a read burst of that stream
                                           open
``reset_open_aw_id2``, ``_id3``, ``_id5``  a reset with a write burst of that stream
                                           whose address or response is still to move
``reset_reads_open8``                      a reset with eight read bursts open
``reset_before_first_read``                a reset after a job's ``RING_PI`` write and
                                           before its first read
``reset_in_decode_bus_idle``               a reset in a decode with no burst open
``reset_before_posting``,                  a reset after a job's last decoded-bit
``reset_after_posting``                    write response, before and after its
                                           ``o_irq`` rose
``reset_axil_r_held``,                     a reset with an AXI4-Lite R or B response
``reset_axil_b_held``                      waiting for its READY
``reset_axil_w_alone``,                    a reset with the W, or the AW, of a write
``reset_axil_aw_alone``                    taken alone
``reset_axil_held_through``                an AXI4-Lite write and read held through a
                                           reset
``reset_back_to_back``                     two resets one cycle apart
``reset_first_cycle_descriptor``           a job's first descriptor word in the first
                                           cycle out of reset
``reset_ring_empty_checked``               every slot written after a reset
``reset_retry``                            a job cut by a reset sent again
``reset_random_jobs_open``,                a random reset with jobs not yet consumed,
``reset_random_bus_open``                  and with AXI4 bursts open
``spec_same_cycle_pair``                   a write and a read presented in one cycle
``spec_owned_slot_words``                  every word of the 16 owned slots refused
``spec_ring_full_wrapped``                 a full ring with the indices wrapped
``spec_hammer_ring``                       both host channels on owned slots while a
                                           full ring of jobs runs
``spec_perm_after_posting``                PERM taken with completions posted and not
                                           consumed
``spec_perm_invalid``                      jobs on a table that is not a permutation
``spec_irq_enable_set``,                   IRQ_ENABLE written beside a read of
``spec_irq_enable_clear``                  IRQ_STATUS while completions arrive
``spec_irq_pending_seen``                  an interrupting completion pending in a
                                           judged IRQ_STATUS read
``spec_irq_consume_raced``                 CQ_PI moved while the host consumed
``spec_reset_halted``                      a reset while dispatch is halted
``spec_dropped_zero_at_limit``             a CRC stop at the iteration limit
``spec_shared_output_decode``,             two decode, or two encode, jobs writing one
``spec_shared_output_encode``              output buffer
``host_map_swept``, ``host_map_refused``   every word address read out of reset, and
                                           refused writes to every hole, read-only
                                           register and completion word
``host_field_widths``,                     bits above the register fields, and bits
``host_spare_descriptor_bits``             outside the descriptor fields, on jobs
``host_aw_before_w``,                      the two halves of an AXI4-Lite write apart
``host_w_before_aw``,                      in either order, or together
``host_aw_w_together``
``host_read_inside_half_write``            a read answered while one half of a write
                                           to its register is held back
``host_read_with_last_half``               a read presented with the last half of a
                                           write to its register
``host_read_under_held_b``,                a read answered while BREADY is held low
``host_write_under_held_r``                after a write, or a write answered while
                                           RREADY is held low after a read
``host_write_pair``, ``host_read_pair``    a second write or read waiting behind a
                                           held response or answer
``host_irq_clear_meets_posting``,          a CQ_CI write, a CQ_CI write past the job,
``host_cq_ci_meets_posting``,              a PERM write and an IRQ_ENABLE write, each
``host_perm_meets_posting``,               placed in the posting cycle of a job
``host_irq_enable_meets_posting``
``host_resume_meets_halt``,                a RESUME in the posting cycle of a halting
``host_resume_before_halt``                job by the CQ_CI delay, and one answered
                                           before a CQ_PI read that does not show it
``host_doorbell_full_and_empty``           RING_PI rung again on an empty and on a
                                           full ring
``host_completion_hammer``                 completion words read below and at CQ_PI
                                           while jobs are posted
``lim_e_field_max``, ``lim_walks_100``     a decode with E = 32,767, a load of 100 walks
                                           or more
``lim_k0_last_position``                   a decode whose walk starts at Ncb - 1
``lim_e_one``, ``lim_e_below_systematic``  a decode with E = 1, and with E below K - F
``lim_e_one_walk_sb_write``,               E above the one-walk bound in one walk, E
``lim_e_n_exact``, ``lim_e_n_plus_one``    equal to N in one walk, E = N + 1
``lim_filler_whole_row``,                  ND + F of 32 or more, F of W or more, and
``lim_filler_past_segment``,               F = K - 1
``lim_filler_one_bit``
``lim_harq_retry``, ``lim_harq_restart``   a retry from an intact SB_IN after a halt, a
                                           restart of a shared buffer
``lim_harq_rv_wrap``                       a chain whose rv order wraps to rv 0
``lim_enc_held_by_halt``                   an encode job queued behind a job that halts
                                           dispatch
``lim_limit_1`` to ``lim_limit_8``         a decode of each iteration limit
``lim_scale_1``, ``lim_scale_16``          max-log at either end of the scale
``lim_sign_at_limit``,                     a sign stop at half-iteration 2L, and a sign
``lim_sign_unreachable``                   count the limit cannot reach
``lim_esd_threshold_0``,                   decisions at T = 0, none at T >= 122, none
``lim_esd_threshold_high``,                with the start beyond the limit, decisions
``lim_esd_start_beyond``,                  with the start at the limit, and K = 6,144
``lim_esd_start_at_limit``,                at T = 0
``lim_esd_k6144_threshold_0``
``lim_enc_e_one``, ``lim_enc_e_max_6144``, encode jobs with E = 1, with E = 32,767 at
``lim_enc_filler_one_bit``,                K = 6,144, with F = K - 1 and with
``lim_enc_k0_last_position``               k0 = Ncb - 1
``lim_enc_ring_alternating``               encode and decode jobs alternating in a full
                                           ring
``lim_enc_loop``, ``lim_enc_loop_repeat``  an encode job decoded back, with one walk and
                                           with several
``lim_perm_switch``,                       a job on a PERM table loaded between rounds,
``lim_perm_harq_across``                   a combining job on a soft buffer written
                                           under the table before
``lim_k0_last_non_null``                   a walk that starts at Ncb - 1 on a value, not
                                           a null
``lim_walk_order``                         a job whose soft-buffer writes were checked
                                           beat by beat against the walk order
``lim_all_limits``                         K = 6,144, E = 32,767, limit 8 and early state
                                           decision at T = 0 in one job
``err_<stream>_first``,                    an error armed on the first, middle or last
``_middle``, ``_last``                     beat or response of each stream
                                           (``STREAM_LLR_RD`` to ``STREAM_ENC_WR``)
``err_<stream>_beside_<stage>``            the first error response of a job on that
                                           stream came while another job was in its
                                           load, decode or output, or an encode job
                                           ran
``err_beside_decode``,                     the same over all streams
``err_beside_load``,
``err_beside_encode``
``err_status_STATUS_AXI_<stream>``         a job judged by the error tests ended with
                                           that status
``err_several_responses``                  a job took more than one error response (a
                                           whole DECERR burst)
``err_soft_buffer_partly_written``         a load error left SB_OUT with some bytes
                                           changed and some old
``err_decoded_partly_written``             a decoded-bit write error left some decoded
                                           bytes written
``err_cycles_by_irq``,                     CYCLES of a failed job judged against its
``err_cycles_waited``                      o_irq rise as the oldest job, or bounded by
                                           it behind unposted jobs
``err_read_then_write``,                   a read error followed by the error response
``err_two_streams_answered``               of an earlier soft-buffer write of the same
                                           job, and two streams of one job answering
                                           with an error
``err_<output>_never_after_read_error``    an error armed on the decoded-bit or encoder
                                           output of a job that a read error ended, and
                                           never reached
``err_halt_queue_resumed``                 a halt with ten jobs behind resumed
========================================== ===========================================

A backpressure point counts each stall, a run of cycles in which the
testbench side holds back a transfer of that channel:

* on the block's AXI4 AW, W and AR and the AXI4-Lite B and R, the testbench
  holds READY low while the block's VALID is high,
* on the AXI4 B, the memory holds BVALID low while a burst whose address and
  data are in waits for its response, and on the AXI4 R it holds RVALID low
  inside a burst,
* on the AXI4-Lite AW and W, the host holds one VALID low while the other
  half of the same write is presented or taken, and on AR the host holds
  ARVALID low for a read it has started.

The block has one clock and one reset (interface note, section "Reset"), so
every reset test uses ``i_rst_n``. It is asserted alone (``reset_axil``,
``reset_host``), in mid-traffic (``reset_axi``, ``reset_queue_full``,
``harq_reset``, ``enc_reset``, ``reset_sb_write``, ``queue_full``,
``esd_after_reset``, ``spec_reset_halted``, ``reset_phases``,
``reset_random``), and
each test presents an AXI4-Lite access or a descriptor word in the first cycle
after the reset ends. The protocol checker's reset assertion holds in every
test, so no port of the block takes a transfer while it is in reset.

The register check of ``reset_host``, ``reset_phases`` and ``reset_random``
reads every register of the register table after the reset: ``ID`` and
``VERSION`` whole, ``STATUS``, ``IRQ_ENABLE``, ``IRQ_STATUS``, the four
indices, ``HALT`` (bit 0 and the index in bits 12:8) and the 32 ``PERM``
entries against the standard table, a read of ``RESUME`` at zero, and
``o_irq`` low. Only the fields that the table names are compared, because the
interface note gives no value for the other bits. When the first access wrote
a descriptor word, every slot is then written and read back, since the empty
ring gives them all to the host, ``CQ_CI = 1`` and ``RING_PI = 17`` must be
refused, and a completion word must read with OKAY. The interface note gives
no reset value for descriptor and completion words, so their contents are not
checked. The memory model's state is taken half a cycle after ``i_rst_n``
falls, and the log prints one ``RESET`` line per reset with the bursts and the
AXI4-Lite access it cut. ``o_axi_rready`` in the first cycle out of reset is
counted (``reset_rready_first_cycle_high`` or ``_low``) but not judged, because
the protocol checker holds it from the second cycle on.

The phase that a reset cuts is judged from the ports. A decode is an idle bus
after the job's last LLR beat and before its first decoded-bit address, and a
completion is counted in cycles from the last decoded-bit write response.
Which half-iteration a reset cut, and whether the completion words were partly
written when it came, is not observed.

``axi_reads_open8`` is reached by ``reads_open8`` and by the HARQ tests, where
the LLR and soft-buffer reads of a combining load are open together.
``resume_several_halted`` (one ``RESUME`` for more than one halting job) is
counted but not required, because the block never has two halting jobs in
flight. ``harq_shared``, ``harq_separate``, ``qpp_pair_off_table`` and
``dropped_nonzero`` are counted for information only, and so are
``reset_axil_aw_alone`` (the case of ``reset_between_aw_and_w``, reached
again by some seeds of ``reset_random``), ``reset_w_ahead_of_aw`` (W beats
of the block taken before their address at a reset), ``reset_random_idle``
and the two ``reset_rready_first_cycle`` points.

The unit testbench of ``stn_esd`` (``make test-esd``) prints its own cover
points and fails a seed that misses one of them. Its cases and the formal
proof are in the early-state-decision note.

======================================== ============================================
``test-esd`` cover point                 hit when
======================================== ============================================
``accepted``                             a stage is accepted
``accepted_at_stage_2``                  stage 2 of a segment, the first that may be
                                         decided, is accepted
``accepted_with_possible_set``           a stage is accepted while decided
                                         neighbours restrict P_j
``candidate_rejected``                   a candidate lies outside P_j
``candidate_at_stage_0_or_1``            stage 0 or 1 passes the threshold test and
                                         must not be accepted
``decided_earlier``                      a stage decided in an earlier pass is seen
                                         again
``decided_bit``, ``decided_bit_read``    a decided bit is derived, and read from
                                         the stage record
``vector_masked``                        a written vector has states held at the
                                         floor
``words_written_in_later_pass``          a reading pass writes some words
``no_word_written_in_later_pass``        a reading pass writes no word
``unused_word_not_read``                 a reading pass skips a word that holds no
                                         decision
``threshold_0``, ``threshold_255``       a decision pass runs at either end of the
                                         threshold range
``memory_random_after_reset``            the first job runs on the memory as it
                                         came out of power-up
``memory_left_by_previous_job``          a job of the same W starts on the words
                                         of a job that decided stages
``reset_mid_pass``, ``flush_mid_pass``   a pass is cut by a reset or a flush, and
                                         the next start is in the first cycle after
``record_read``                          a stage-record read inside its window
======================================== ============================================

Running
-------

``make test-top`` builds the testbench once and runs
``dv/tests/cases/regression.list`` (test, seed, job count) in parallel. Each
line prints ``TEST <name> SEED <n>: PASS`` or ``FAIL``, and the target closes
with ``N passed, M failed``. A failing line listed with its reason in
``dv/tests/cases/known_issues.list`` still runs and reports, and does not fail
the target. ``make latency`` runs the latency and latency_harq tests and
writes ``build/tb/latency.txt``, ``make latency-enc`` runs latency_enc into
``build/tb/latency_enc.txt``, and ``make energy`` runs the energy test.
Besides its throughput figures in the README (section "Measured results"),
``make latency`` gave a steady-state spacing of 19,941 cycles between
back-to-back first transmissions. One test runs by hand as
``build/tb/obj/Vstn_tb_top +TEST=<name> +SEED=<n> +JOBS=<n>``, with
``+MAX_CYCLES`` for the watchdog (four million cycles by default) and
``+CASE_LIMIT`` for the number of case lines printed (40 by default). The
list of 74 runs took 9 minutes 43 seconds with ``TB_PARALLEL=2`` after the
build (``make test-top``, on a machine running three layout jobs). The four
``acc_*`` runs take about 70 seconds of simulation between them and the 16
``spec_*`` runs about 340 seconds. The build took about four minutes on a
loaded machine. Most of the time of the short tests is spent in the
constraint solver that ``randomize()`` calls, at about four jobs a second. The
seven runs of ``reset_host``, ``reset_phases`` and ``reset_random`` took 233
seconds between them, 8 to 42 seconds each (with the plusargs of
``dv/tb/run_list.sh``, two at a time, on the same machine).

With the reset tests and the ten ``host_*`` runs the list of 91 runs took 10
minutes 19 seconds with ``TB_PARALLEL=2`` after the build (``make test-top``, on
a machine running three layout jobs), with 89 passed and the two
``host_resume_race`` runs failing on the first version of that test. The ``host_*`` runs took these times each, run by hand on
the same binary, two at once:

====================== ============ ==============
test                   seed 1       seed 2
====================== ============ ==============
``host_regmap``        6 s          4 s
``host_axil_order``    3 s          2 s
``host_irq_clear``     19 s         19 s
``host_resume_race``   26 s         32 s
``host_ring``          17 s         19 s
====================== ============ ==============

A known issue is a line ``<test> <seed> <reason>`` of
``dv/tests/cases/known_issues.list``, or ``cover <point> <reason>`` for a
required cover point that no test hits.

CI run
------

``.ci/run`` runs ``make -j8 lint test elab coverage formal mutants``. Its
latest run was on a clean clone with an empty ``HOME``, on an idle
eight-core machine, at the commit that added the assertion
``a_barrier_after_writes`` to ``stn_sched_decode``, which holds the current
RTL, tests and budget table. Every target passed in 13 minutes: 125
top-level runs and the two listed known issues, 100% of lines and branches,
27 formal tasks and the 37 mutant rows (33 killed, 2 proved equivalent, 2
waived). The commits after it change the documents only.

