# Satun-TDEC

Satun-TDEC is an LTE turbo encoder and iterative decoder block in
SystemVerilog for a low-power Cat-1bis and LTE-M modem, built for IHP SG13G2
at 64 MHz. It decodes code blocks of K = 40 to 6,144 from a 16-job descriptor
ring, with circular-buffer rate recovery and HARQ combining, four
segment-parallel SISO engines with early state decision, CRC and
sign-stability stopping, an AXI4-Lite host interface and a 64-bit AXI4
manager. Encode jobs share the ring and run beside the decoder.

```
            AXI4-Lite                                         AXI4 64-bit
                |                                                  |
            stn_csr  --desc-->  stn_sched                      stn_dma
          ring, completions <--   |  |  |  |                  |  |  |  |
          access counters         |  |  |  +-- output -- stn_stop  |  |
                                  |  |  +-- decode -- stn_qpp      |  |
                                  |  |  |        stn_llrmem <------+--+-- stn_ratedm
                                  |  |  +------- stn_siso x4          |
                                  |  |           (stn_esd in each)    |
                                  |  +-- load ----------------------- stn_ratedm
                                  +----- encode -- stn_enc (own stn_qpp) --+
```

## Release

Release 1.0 is the last marked release, and the `VERSION` register reads
0x00010000. Every feature is built, and no data corruption or hang is known.
Since release 1.0 these units have changed:

- `stn_dma` holds two commands per stream and takes the next one while the
  bursts of the current one are in flight, and its LLR and soft-buffer read
  streams have 128-beat buffers, so one stream alone keeps eight reads open.
  `stn_ratedm` offers the second soft-buffer read and write command of a
  walk as soon as the first is accepted.
- `stn_sched` counts CYCLES from the cycle the job's first read burst is on
  ARVALID, as the interface note defines it, and resets its result status,
  buffer flag and sequencing fields.
- `stn_csr` is split into `stn_csr`, `stn_csr_desc` and `stn_csr_axil`,
  resets its read path, and no longer compares halting jobs, because at most
  one job halts dispatch before `RESUME`.
- `stn_stop_reader` resets its position and job fields.

Release 1.0 had all nine layout units (`stn_esd` is laid out inside
`stn_siso`) pass `make pnr UNIT=<unit>` with every net routed, no router
violation, no negative setup or hold slack at the slow and fast corners, and
no slew or capacitance violation (implementation note, section "Layout
results"). Of the changed units, `stn_csr` and `stn_sched` pass `make pnr`
on the current RTL. The layouts of `stn_dma`, `stn_stop` and `stn_ratedm` in
the table below are of the release 1.0 RTL, and the implementation note
(section "Layouts after release 1.0") gives the state of their runs on the
current RTL. The renamed read-port
registers of `stn_llrmem` and `stn_qpp` were proved equivalent to their laid
out RTL. The block misses the two energy targets and the iteration target,
and the other open points are in the known issues.

## Features

- 16-slot descriptor ring with ownership, in-order completion queue, one
  level interrupt, dispatch halt after a job that damaged its soft buffer.
- Three-stage decode pipeline (load, decode, output) with two LLR buffer sets,
  so the next job loads while the current one decodes, and an encode stage
  beside it.
- Rate recovery for any redundancy version, with filler and null positions,
  a firmware-loaded column permutation, HARQ combining with the stored soft
  buffer (saturating 6-bit sums, separate or equal input and output
  addresses) and repeated circular-buffer walks for any E up to 32,767.
- Four radix-2 SISO engines with 32-stage sliding windows, next-iteration
  boundary initialization, 10-bit modulo-normalized metrics, and a per-job
  choice of log-MAP or scaled max-log.
- Early state decision in every engine, with a per-job threshold and start
  iteration, a decided-state memory per decoder of 4-bit stage entries packed
  four to a 16-bit word and read only where the job has decisions, a
  reachability check outside the forward add-compare-select loop that also
  counts the known start state of the block, forward-metric writes and reads
  skipped on decided stages, and decided bits exchanged through the
  interleaver. Firmware settings by stop mode are in the interface note,
  section "Early state decision settings".
- QPP interleaver by recursive additions with conflict-free bank mapping,
  (f1, f2) checked at dispatch.
- CRC stopping with a programmable polynomial of up to 24 bits, sign-stability
  stopping, and an iteration limit of up to eight.
- Uplink encoder: both RSC encoders with trellis termination, the second fed
  by its own one-lane QPP generator, sub-block interleaving and rate matching
  with repetition.
- Per-job SRAM access counters in every completion, counted from the RAM
  enables, and a test-mode input that opens every clock gate.
- AXI4 manager with one ID per stream, two commands held per stream, eight
  reads outstanding (one stream alone can keep all eight open) and clean
  error endings with status.

The specification is in `doc/`. The interface note gives the ports,
registers, memory formats and access counters, and the decoder note the
bit-exact arithmetic, early state decision, rate recovery and encoder. The
microarchitecture note and one note per unit describe the design. The C
register header is `sw/stn_regs.h`.

## Running the checks

```
make -j8 lint test elab coverage formal mutants
```

- `lint` runs Verilator `-Wall` and slang on every file list, and fails on
  any RTL file that `verible-verilog-format --verify` would change or cannot
  parse.
- `test` runs the unit testbenches, the reference-model self-test and the
  top-level regression against the bit-exact model.
- `elab` reads the whole design into Yosys and fails on any latch,
  combinational loop, undriven or multiply driven net.
- `coverage` merges the line coverage of the regression with that of the
  unit tests rebuilt with coverage, reports lines and branches per unit, and
  fails below 90% of either or on a required cover point without a hit
  (coverage note).
- `formal` runs every SymbiYosys target (`formal-qpp`, `formal-dma`,
  `formal-esd`, `formal-order`, `formal-own`) and fails unless each of their
  tasks reports PASS. It also runs `formal-bugs`, which fails unless each of
  the four deliberate test bugs of `dv/formal/bugs.tsv` ends in a failed
  proof with a trace (formal proofs note).
- `mutants` applies every row of the mutant table to a copy of the
  repository and runs the row's unit test against it. It fails unless every
  row is killed, proved equivalent with eqy, or one of at most two waived
  rows (mutant note).

CI runs the same command through `.ci/run`. It installs make, g++, ccache and
python3 with NumPy when they are missing, and fails when Verilator, slang,
Yosys, SymbiYosys, eqy, Verible or one of the solvers yices, bitwuzla and
boolector is missing. It needs no file in HOME. The checks need a full clone,
because the mutant runner follows moved lines through the history.
`PDK_ROOT` must name the folder that holds `ihp-sg13g2`, because `make test`
reads the SG13G2 SRAM models for the RAM wrapper test. Verilator's C++
objects are cached by ccache in `build/ccache`, and `make OBJCACHE=` builds
without it. On an eight-core machine with three layouts beside it, `.ci/run`
on a clean clone with an empty HOME ran lint, test (125 top-level runs, of
which the two listed known issues failed as listed), elab, the 23 formal
tasks with the four deliberate formal bugs and all 37 mutant rows, which
passed, and failed in `coverage` on one exclusion pattern that no longer
matched the edited `stn_sched`. With the corrected exclusion file, the
coverage report of that run's merged data gives 100% of lines and branches
and 273 of the 274 required cover points, the one missed point listed.
`.ci/run` was not run again after that correction.

Targets outside CI: `make latency`, `make latency-enc`, `make accuracy`,
`make esd-study`, `make esd-loss`, `make iter-study`, `make energy`,
`make fer-model`, `make formal-dma-streams`, `make synth`, `make timing`,
`make timing-siso`, `make pnr-ports UNIT=<unit>`, `make pnr UNIT=<unit>` (one
unit a run, implementation note, section "Layout") and
`make gls` (the netlist tests, 35 to 70 minutes after `make synth`, which
takes 7 to 15 minutes, depending on the load of the machine).

## Measured results

| figure | result | target | measured by |
| --- | --- | --- | --- |
| K = 6,144, six iterations, stopping off, first LLR fetch to completion, back-to-back jobs | 22,645 to 23,580 cycles | at most 26,000 | `make latency` |
| the same for back-to-back HARQ retransmissions (E = 18,444) | 22,620 to 24,432 cycles | at most 26,000 | `make latency` |
| steady-state spacing of first transmissions | 19,919 cycles | | `make latency` |
| K = 6,144, six iterations, stopping off, 24-bit CRC, first LLR request to posting at the ports, back-to-back first transmissions and retransmissions (E = 18,444, Ncb = 18,528), read and write latency of 8, 16, 32 and 64 cycles | 23,422 to 25,213, 23,436 to 25,221, 23,468 to 25,237 and 23,532 to 25,269 cycles | at most 26,000 | `make test-top` (`perf_latency`) |
| the same at 96, 104 and 112 cycles, up to the 112 cycles that eight outstanding 16-beat reads hide | 23,596 to 25,301, 23,612 to 25,602 and 23,674 to 25,903 cycles | at most 26,000 | `make test-top` (`perf_latency_edge`) |
| the same at 128 cycles, beyond what the eight reads hide | 23,874 to 26,505 cycles | | `make test-top` (`perf_latency`) |
| the same with random ready, valid and latency on every channel | 23,852 to 26,393 cycles (seed 1), 23,899 to 26,386 (seed 2) | | `make test-top` (`perf_backpressure`) |
| first-transmission and retransmission loads at the ports at a latency of 64 cycles | 3,125 to 3,217 and 4,779 to 4,821 cycles (missed by 17 and 21) | budgets of at most 3,200 and 4,800 | `make test-top` (`perf_latency`) |
| half-iteration at K = 6,144, start to start | 1,585 cycles (W + 49) | budget of at most W + 64 | `make test-sched` |
| SISO first input to done at K = 6,144, early state decision on and off | 1,580 cycles (W + 44) | | `make test-siso` |
| first-transmission load at K = 6,144 (E = 18,444) | 3,146 cycles | budget of at most 3,200 | `make test-ratedm` |
| HARQ retransmission load at K = 6,144 (E = 18,444, Ncb = 18,528) | 4,684 to 4,709 cycles | budget of at most 4,800 | `make test-ratedm` |
| encode job at K = 6,144, E = 18,444, first fetch to completion | 8,057 to 8,063 cycles | at most 26,000 (interface note) | `make latency-enc` |
| fixed-point log-MAP against floating-point log-MAP at 10% FER, K = 6,144, rate 1/3, six iterations | 0.172 dB | at most 0.2 dB | `make accuracy` |
| the same with early state decision at T = 80, S = 4 | 0.172 dB | at most 0.2 dB | `make accuracy` |
| frames lost to early state decision at T = 80, without a stop and with the CRC stop | 0 of 20,000 in each from -4.3 to -3.6 dB (5,000 per point from -3.8 to -3.6 dB, 1,000 per point below) | | `make esd-study` |
| the same at T = 50 | 10 and 8 of 4,000 | | `make esd-study` |
| mean full iterations at the 1% FER point on the block: CRC stop, CRC stop and sign count, sign count of 3 alone, no stop | 5.74, 5.74, 7.99, 6.00 | at most 3 | `make energy` |
| the same in the model | 5.86, 5.86, 8.00, 6 | at most 3 | `make esd-study` |
| state-metric accesses saved by early state decision at the 1% FER point on the block, T = 80, in the same order | 0.08%, 0.08%, 9.30% (8.56% on 480 further frames), 3.83% | at least 15% | `make energy` |
| the same in the model | 0.07%, 0.07%, 8.07%, 3.26% | at least 15% | `make esd-study` |
| the same on the block at T = 50, which loses frames in the model | 2.81%, 2.81%, 23.80%, 18.11% | at least 15% | `make energy` |
| the same in the model at T = 50 | 2.68%, 2.68%, 22.09%, 16.79% | at least 15% | `make esd-study` |
| decided-state memory accesses per bit at that point, T = 80, in the same order | block 0.005, 0.005, 0.628, 0.213 | | `make energy` |
| line and branch coverage of the RTL | 100.0% and 100.0% | at least 90% | `make coverage` |
| mutant rows | 37: 33 killed, 2 proved equivalent, 2 waived | 30, at most 2 waived | `make mutants` |
| forward and backward ACS loop slack at the slow corner, before layout | 8.96 and 8.29 ns | at least 0 | `make timing` |
| worst setup slack of the block at the slow corner, before layout | 4.24 ns | at least 0 | `make timing` |
| synthesized block: cells, flip-flops, SRAM macros, area | 372,474, 71,292, 96, 10.6 mm² | | `make synth` |
| `stn_enc` layout on the final RTL: setup slack slow and fast, hold slack slow and fast, unrouted nets, router violations, slew and capacitance violations | 3.056 and 5.275 ns, 0.109 and 0.046 ns, 0, 0, 0 and 0 | slack at least 0, none | `make pnr UNIT=stn_enc` |
| `stn_sched` layout on the current RTL, the same figures | 2.580 and 4.825 ns, 0.397 and 0.189 ns, 0, 0, 0 and 0 | slack at least 0, none | `make pnr UNIT=stn_sched` |
| `stn_llrmem` layout on the final RTL, the same figures | 1.300 and 4.197 ns, 0.275 and 0.133 ns, 0, 0, 0 and 0 | slack at least 0, none | `make pnr UNIT=stn_llrmem` |
| `stn_stop` layout on the release 1.0 RTL, the same figures | 1.967 and 4.518 ns, 0.455 and 0.188 ns, 0, 0, 0 and 0 | slack at least 0, none | `make pnr UNIT=stn_stop` |
| `stn_qpp` layout on the final RTL, the same figures | 2.533 and 7.729 ns, 0.423 and 0.164 ns, 0, 0, 0 and 0 | slack at least 0, none | `make pnr UNIT=stn_qpp` |
| `stn_dma` layout on the release 1.0 RTL, the same figures | 1.388 and 4.268 ns, 0.455 and 0.188 ns, 0, 0, 0 and 0 | slack at least 0, none | `make pnr UNIT=stn_dma` |
| `stn_ratedm` layout on the release 1.0 RTL, the same figures | 2.337 and 5.034 ns, 0.455 and 0.187 ns, 0, 0, 0 and 0 | slack at least 0, none | `make pnr UNIT=stn_ratedm` |
| `stn_csr` layout on the current RTL, the same figures | 3.779 and 5.252 ns, 0.465 and 0.194 ns, 0, 0, 0 and 0 | slack at least 0, none | `make pnr UNIT=stn_csr` |
| `stn_siso` layout on the final RTL: setup slack slow and fast, hold slack slow and fast, unrouted nets, router violations, slew and capacitance violations | 4.412 and 8.552 ns, 0.312 and 0.145 ns, 0, 0, 0 and 0 | slack at least 0, none | `make pnr UNIT=stn_siso` |
| `stn_siso` add-compare-select loops after routing, forward and backward | 6.924 and 6.089 ns | at least 0 | `make pnr UNIT=stn_siso` |
| port paths of every unit after the flow's synthesis, worst slack of any path between a port and a register | 5.42 ns (`stn_qpp`, input to register) | at least 1.5 ns | `make pnr-ports UNIT=<unit>` |
| netlist of the release RTL from X through reset, every control output known | pass | pass | `make gls` |
| netlist replay of test `gls` from X (K = 40, a HARQ pair at K = 512, an encode job, a K = 512 job with the CRC stop and early state decision, a SLVERR in a soft-buffer write-back and a DECERR part-way through a soft-buffer read, each with the dependent job held until RESUME, a reset in a decode with the ring full and one with eight read bursts outstanding and a write burst open, each followed by an access in the first cycle and one more job, the last with three circular-buffer walks) against the model | pass, 17,960 cycles, 9,294 bytes, 192 completion words and 21 register reads | pass | `make gls` |

The savings count forward-metric and boundary-metric accesses together
(accuracy note, section "Saving under each stop rule"). The block rows come
from `make energy` on 96 frames per setting, at T = 80 on the release RTL
and at T = 50 on the RTL before the engines registered their access strobes,
and the model rows from `make
esd-study` on 1,000 frames. Both run at -4.26 dB with a stop rule and at
-4.06 dB without one, where the model's frames fail about 2% rather than 1%.
No stop configuration meets either energy target at a threshold that loses no
frames, and the CRC stop with T = 80 comes furthest from them.
Implementation details are in the implementation note, the accuracy method in
the accuracy note, and the mutant table in the mutant note.

## Known issues

- Early state decision at the setting that loses no frame (T = 80, S = 4)
  saves 0.08% of state-metric accesses at the 1% FER point on the block with
  the CRC stop, with or without the sign count, 9.30% (8.56% on 480 further
  frames) with the sign count of 3 alone and 3.83% with six iterations and no
  stop (`make energy`), against a target of at least 15%. T = 50 passes 15%
  in the last two on the block but loses frames in the model, because a
  decision rests on forward metrics alone and one wrong a-priori value can
  pass a lower threshold (accuracy note, sections "Energy run" and
  "Frames lost to early state decision").
- `make energy` judges the saving alone and runs 96 frames per setting by
  default, too few to show frame losses at the 1% point. Losses are measured
  in the model (`make esd-study`).
- The mean number of full iterations at the 1% FER point is 5.74 on the
  block with the CRC stop, with or without the sign count, 7.99 with the sign
  count alone and 6.00 without a stop (`make energy`, 5.86, 5.86, 8.00 and 6
  in the model by `make esd-study`), against at most 3. A floating-point
  decoder with an ideal stop still needs 4.59 there (`make iter-study`), so
  stopping alone cannot meet the target.
- The frame-loss study at T = 80 ran 5,000 frames per point from -3.8 to
  -3.6 dB but 1,000 per point from -4.3 to -3.9 dB, which bounds a loss rate
  there only below 3e-3 per point (accuracy note, section "Frames lost
  to early state decision").
- `make accuracy` decodes the same frames with and without early state
  decision but compares only their error counts, so the claim that T = 80
  fails exactly the frames that the decoder without it fails rests on `make
  esd-study`.
- Boundary-memory accesses at decided window boundaries are not skipped,
  because the boundary vectors hold backward metrics that decisions do not
  change, and skipping them would change decoded values (early-state-decision note,
  section "Boundary memory").
- The early-state-decision proof (`make formal-esd`) covers one engine at
  W = 10 and 20 by k-induction. Other W rest on simulation, and its
  induction lemmas are formal-only.
- `make formal-dma` proves the bound of eight outstanding reads by
  k-induction, but checks the stream properties of the two-command streams
  (nothing lost, duplicated or reordered within a command, errors ending only
  their own command) only to a depth of 10 steps for the reads and 11 for
  the writes, and the reads at 16-beat buffers. Their unbounded proofs (`make
  formal-dma-streams`) do not decide and run outside CI (DMA note, section
  "Formal checks"). Beyond those depths and at the product sizes the stream
  properties are checked in simulation only. The watched read beat is proved
  on one of the 64 data bits, on the argument that the DMA moves every bit
  with the same enables.
- `make formal-qpp` is a bounded proof at K = 40 to 64 only. The backward
  window jumps used above K = 128, the first decoder, the wrap after the last
  stage and the one-lane encoder form rest on `make test-qpp` and the
  assertions in `stn_qpp`.
- The job-order proof replaces the decode stage by a free model and uses four
  ring slots, and the ownership proof replaces the readers, CRC unit and
  packer of `stn_stop` by free models, so these parts rest on simulation.
  Both proofs take reset at any cycle, but registers without a reset start
  from any value, so a reset in mid-operation adds little over the first one.
  The rules checked after a reset and on every buffer release have
  concurrent twins in `stn_csr`, `stn_stop`, `stn_sched` and its stages, and
  so have the invariants that the harnesses add for their induction steps,
  where the product has the state they need. Where each job sits and which
  stage goes with each buffer state of `stn_stop` are checked by the checker
  `stn_tb_invariants` in the top-level tests only, not in the unit tests.
  The bounds of the free units, the stays of the oldest job, the free
  readers of `stn_stop` and the slot and halt state of `stn_csr` against the
  harness shadow stay formal-only (formal proofs note, section "Invariants
  in simulation").
- `make formal-order` and `make formal-own` check their first 42 and 32
  cycles from reset (steps 0 to 41 and 0 to 31, the reset cycle being step 0)
  with a bounded `base` task, which reaches the first decode job posted
  (step 38) and the first buffer released at the end of a read-out
  (step 28). A fault that needs more cycles from reset shows only as an
  undecided induction step of the prove tasks, with no trace. The target
  still fails on it.
- In simulation the progress of jobs is checked only by the assertion
  `stn_csr.a_head_progress`, with a bound of 2^24 - 1 cycles, and by the
  testbench's cycle watchdog. The bounds of 58 and 232 cycles are formal
  results for the harness timing only.
- `make coverage` does not measure the 30 if and case arms that leave an RTL
  function by `return`, because Verilator 5.052 never counts them. They are
  excluded with that reason in `dv/coverage/exclusions.txt`.
- `make coverage` excludes two arms that the rules of the neighbouring units
  rule out: the report hold of `stn_sched` behind a completion port that
  `stn_csr` keeps ready out of reset, and a half-iteration ending in
  `stn_stop` with both verdict-queue entries full, which would need a third
  buffer (coverage note).
- In `err_sbwr` the round whose failed job is first in the ring, which
  checks its CYCLES exactly against the `o_irq` rise, runs with no other job
  in another stage. Its failed job must have SB_WRITE, and the block starts
  no job behind such a job before its load has ended, which the interface
  note allows. `err_llr`, `err_sbrd`, `err_encrd` and `err_encwr` run that
  round beside another job.
- The second entry of the CRC sweep queue of `stn_stop` is never valid
  inside `stn_top`. A half-iteration starts no earlier than the end of the
  one before it and spends W + min(W, 32) + 12 cycles in the engines, while
  the sweep of the one before gives its verdict within 14 cycles at K = 40
  and 774 at K = 6,144 (`make test-stop`), and the next job enters the
  decode stage only after the last verdict of the job ahead. The rules of
  the invariant checker on that entry therefore check nothing at the top
  level. `stop_queue_full` (seeds 1 and 2) requires the cover point
  `stop_queue_full` and fails only on that precondition, with every job
  passing. The full queue, its drop and its shift are reached by `make
  test-stop` (cover statements `c_queue_full`, `c_queue_full_drop` and
  `c_queue_full_shift`, which `make coverage` does not count) and by the
  cover task of `make formal-own`.
- The saturation of the SRAM access counters is tested only with job totals
  preloaded by `make test-sched`, because no job makes 2^32 accesses of one
  class.
- No test exercises the run-time bank-collision and hold-overflow ending of a
  decode job. Coverage excludes that arm because assertions rule it out.
- `stn_csr` stopped once in the antenna repair after global routing on the
  same GRT-0183 fault, so it repairs antennas after detailed routing only
  (two rounds, 351 diodes, in its passing layout).
- Before layout, 288 pins violate the maximum slew (`make timing`), all of
  them bit masks of the word-1 macros of `stn_llrmem`, each mask net driven
  by one small cell for its bank. No unit has any after routing, and
  `stn_siso` had 32 and 2 in its first two layouts of the final RTL.
  `stn_llrmem` and `stn_siso` repair with a margin of 30% on slew and 40% on
  capacitance, `stn_csr` with 40% on capacitance, and `pnr_report.py`
  fails a unit with any violation left.
- The netlist test runs early state decision at T = 60 from the first
  iteration, not at the firmware setting T = 80, S = 4, which decided no
  stage in the first 50 K = 512 channels of the test's draw, 47 of which the
  CRC stop ended before the fourth iteration. Its CRC job reads
  back only 3 decided-state words.
- The netlist replay (`make gls`) checks only what its jobs reach. Of the
  AXI errors it runs a SLVERR in a soft-buffer write-back and a DECERR in a
  soft-buffer read, and no error on the LLR read, decoded-bit write or
  encoder streams. K = 6,144 is never run on the netlist, because one job of
  that size with one iteration takes about 6,700 cycles, which would add
  about 12 minutes to the 32-minute replay. Its blocks are at most K = 512.
- The netlist test replays the inputs that the class-based testbench gave the
  RTL instead of running that testbench on the netlist, because a Verilator
  build of the netlist did not finish its front end in 43 minutes.
- Two mutants are waived with reasons (`dv/mutants/waivers.tsv`). The
  neighbour-beta held flag of `stn_siso` was removed as redundant, because
  the engines run in lockstep. This rests on simulation and an assertion, not
  on a proof.
- The HARQ load budget of 4,800 cycles has about 2% slack, measured with a
  one-cycle memory model.
- At a read and write latency of 64 cycles the first-transmission and
  retransmission loads at the ports take up to 3,217 and 4,821 cycles
  against their budgets of 3,200 and 4,800 (`perf_latency`). Each load still
  waits for its first read and its last write response, which nothing inside
  one load can hide. The K = 6,144 target of 26,000 cycles holds up to a
  latency of 112 cycles (25,903 in `perf_latency_edge`), and at 128 cycles,
  beyond what eight 16-beat reads can hide, it takes up to 26,505.
- The retransmission figure of `make latency` (up to 24,432 cycles) is for
  jobs without a CRC, which its seed draws for the HARQ chain. With a 24-bit
  CRC, back-to-back retransmissions of the same shape take 25,213 cycles on a
  memory with a read and write latency of 8 cycles (`perf_latency`).
- The DROPPED access counter depends on when the CRC verdict arrives, so the
  scoreboard checks it against a bound only.
- A few registers of `stn_esd` and `stn_siso` that steer a job are loaded
  when the job or its word is taken and have no reset: the gained flag and
  capture flag of the decided-state words in `stn_esd`, and the
  implied-vector and bit-valid shifts and the start select of `stn_siso`.
  Each is written before it is used, and the netlist check from X (`make
  gls`) finds every control output known after reset, but the house rule
  asks for a reset on control state. Descriptor copies and job data in
  `stn_sched` and `stn_csr` stay without reset, because a reset state marks
  them valid.
- Some literals remain where a named width belongs: two lines of `stn_esd`
  and `stn_enc` that rows M33 and M36 of the mutant table mutate, and the
  AXI field widths of the `stn_top` port list, which the package does not
  name. The segment stores of `stn_siso` have no `_r` name.
- The cycle count of `stn_sched` adds the three cycles that `stn_csr` takes
  from a report to the rise of `o_irq` as a constant, and no assertion ties
  the two, so a change of that delay in `stn_csr` shows only in
  `spec_cycles` and `spec_cycles_ar_wait`.
- `strong_channel` shows that the systematic limit of 88 decides bits
  (decisions against an Ls + La beyond 88 that only the limit allows), but
  no input found in its search, which was capped and not exhaustive, put two
  compared candidates 512 apart even without the limit. DR12 therefore
  rests on the derived bound and `make test-siso` rather than on a
  wrapped comparison shown at the top level.
- A two-deep command queue does not hide a read latency longer than one
  command's bursts, so back-to-back commands shorter than the read latency
  (the 16-beat encoder read) still leave the stream waiting.
