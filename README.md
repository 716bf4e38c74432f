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
Since then `stn_dma` holds two commands per stream and takes the next while
the bursts of the current one are in flight, and its 128-beat LLR and
soft-buffer read buffers let one stream alone keep eight reads open.
`stn_ratedm` offers the second soft-buffer command of a walk as soon as the
first is accepted. `stn_sched` counts CYCLES from the cycle the job's first
read burst is on ARVALID, as the interface note defines it, and resets its
result status, buffer flag and sequencing fields. `stn_csr` is split into
`stn_csr`, `stn_csr_desc` and `stn_csr_axil`, resets its read path and no
longer compares halting jobs, because at most one job halts dispatch before
`RESUME`. `stn_stop_reader` resets its position and job fields. `stn_sched` ends a
half-iteration on a QPP bank collision or a holding-register overflow one
cycle after the fault is flagged, holds the sign-rule answer of `stn_stop`
and the idle flag of `stn_llrmem` in registers, and allocates the next
half-iteration a cycle after the barrier, so a half-iteration takes W + 51
cycles. The port budgets of the layout units meet on every net between
units and on every path through a unit (`make budgets`), and all nine units
pass a layout under them (measured results). The block
misses both energy targets (mean iterations and the saving of early state
decision), and its other open points are the known issues below.

## Features

- 16-slot descriptor ring with ownership, in-order completions, one level
  interrupt and a dispatch halt after a job that damaged its soft buffer.
- Load, decode and output stages on two LLR buffer sets, so the next job
  loads while the current one decodes, and an encode stage beside them.
- Rate recovery for any redundancy version, with filler and null positions, a
  firmware-loaded column permutation, saturating 6-bit HARQ combining
  (separate or equal input and output addresses) and repeated circular-buffer
  walks for any E up to 32,767.
- Four radix-2 SISO engines with 32-stage sliding windows, next-iteration
  boundary initialization, 10-bit modulo-normalized metrics and a per-job
  choice of log-MAP or scaled max-log.
- Early state decision in every engine, with a per-job threshold and start
  iteration, a decided-state memory, forward-metric accesses skipped on
  decided stages and decided bits exchanged through the interleaver.
- QPP interleaver by recursive additions with conflict-free bank mapping and
  (f1, f2) checked at dispatch.
- CRC stop (polynomial of up to 24 bits), sign-stability stop, up to eight
  iterations.
- Uplink encoder with both RSC encoders, trellis termination, its own
  one-lane QPP generator, sub-block interleaving and rate matching with
  repetition.
- Per-job SRAM access counters from the RAM enables in every completion, and
  a test-mode input that opens every clock gate.
- AXI4 manager with one ID per stream, two commands per stream, eight reads
  outstanding and clean error endings with status.

The specification is in `doc/`. The interface note gives the ports,
registers, memory formats, access counters and firmware settings, and the
decoder note the bit-exact arithmetic, early state decision, rate recovery
and encoder. The microarchitecture note and one note per unit describe the
design. The C register header is `sw/stn_regs.h`.

## Running the checks

```
make -j8 lint test elab coverage formal mutants
```

- `lint`: Verilator `-Wall` and slang on every file list, and a failure on
  any RTL file that `verible-verilog-format --verify` would change or cannot
  parse.
- `test`: unit testbenches, the model self-test and the top-level regression
  against the bit-exact model.
- `elab`: Yosys on the whole design, failing on any latch, combinational loop,
  undriven or multiply driven net, and `make budgets`, failing on any net
  between units, or path through a unit, that does not fit the port budgets
  the units are laid out with, and on unit clocks or a clock-gate delay that
  leave the table's rules (implementation note, section "Constraints").
- `coverage`: 90% of lines and branches per unit and the required cover points
  (coverage note).
- `formal`: `formal-qpp`, `formal-dma`, `formal-esd`, `formal-order`,
  `formal-own` and `formal-bugs` with four deliberate test bugs (formal
  proofs note).
- `mutants`: every row of the mutant table on a copy, against its unit test
  (mutant note).

CI runs the same command through `.ci/run`. It installs make, g++, ccache and
python3 with NumPy when they are missing, and fails when Verilator, slang,
Yosys, OpenSTA, SymbiYosys, eqy, Verible or one of the solvers yices, bitwuzla and
boolector is missing. It needs no file in HOME. The checks need a full clone,
because the mutant runner follows moved lines through the history, and
`PDK_ROOT` must name the folder that holds `ihp-sg13g2`, because `make test`
reads the SG13G2 SRAM models for the RAM wrapper test and `make elab` times
the SG13G2 clock-gate cell. Verilator's C++ objects
are cached by ccache in `build/ccache`, and `make OBJCACHE=` builds without
it. The last CI run is given in the test plan, section "CI run".

Targets outside CI: `make latency`, `make latency-enc`, `make accuracy`,
`make esd-study`, `make esd-loss`, `make iter-study`, `make energy`,
`make fer-model`, `make formal-dma-streams`, `make synth`, `make timing`,
`make timing-siso`, `make budget-table`, `make pnr-ports UNIT=<unit>`,
`make pnr UNIT=<unit>` and `make pnr-signoff UNIT=<unit>` (one unit a run,
implementation note, sections "Constraints" and "Layout") and
`make gls` (the netlist tests, 14 to 70 minutes after `make synth`, which
takes 2 to 15 minutes, depending on the load of the machine).

## Measured results

| figure | result | target | measured by |
| --- | --- | --- | --- |
| K = 6,144, six iterations, stopping off, first LLR fetch to completion, back-to-back first transmissions and HARQ retransmissions (E = 18,444, CRC of 0 to 24 bits on the first transmissions, none on the retransmissions) | 22,668 to 23,606 and 22,643 to 24,462 cycles; 15 Mbit/s at K = 6,144; shorter blocks decode at a lower rate, because a half-iteration takes W + 51 cycles at any K; the target is met at rate 1/3 (E = 18,444); a larger E lengthens the load | at most 26,000 | `make latency` |
| the same with a 24-bit CRC, from the ports, read and write latency of 8 to 112 cycles | 23,445 to 25,933 cycles | at most 26,000 | `make test-top` (`perf_latency`, `perf_latency_edge`) |
| fixed-point log-MAP against floating-point log-MAP at 10% FER, K = 6,144, rate 1/3, six iterations, early state decision off and at T = 80, S = 4 | 0.172 and 0.172 dB | at most 0.2 dB | `make accuracy` |
| mean full iterations at the 1% FER point: CRC stop, CRC stop and sign count, sign count of 3 alone, no stop | block 5.74, 5.74, 7.99, 6.00; model 5.86, 5.86, 8.00, 6 | at most 3 | `make energy`, `make esd-study` |
| state-metric accesses saved by early state decision at the 1% FER point, T = 80, in the same order | block 0.08%, 0.08%, 9.30%, 3.83%; model 0.07%, 0.07%, 8.07%, 3.26% | at least 15% | `make energy`, `make esd-study` |
| the same at T = 50, which loses frames in the model | block 2.81%, 2.81%, 23.80%, 18.11%; model 2.68%, 2.68%, 22.09%, 16.79% | at least 15% | `make energy`, `make esd-study` |
| half-iteration at K = 6,144, start to start | 1,587 cycles (W + 51) | budget of at most W + 64 | `make test-sched` |
| first-transmission and HARQ retransmission loads at K = 6,144 (E = 18,444, Ncb = 18,528), one-cycle memory | 3,146 and 4,684 to 4,709 cycles | budgets of at most 3,200 and 4,800 | `make test-ratedm` |
| the same loads at the ports, read and write latency of 64 cycles | 3,125 to 3,217 and 4,779 to 4,817 cycles (each missed by 17) | budgets of at most 3,200 and 4,800 | `make test-top` (`perf_latency`) |
| encode job at K = 6,144, E = 18,444, first fetch to completion | 8,057 to 8,063 cycles | at most 26,000 (interface note) | `make latency-enc` |
| line and branch coverage of the RTL | 100.0% and 100.0% | at least 90% | `make coverage` |
| mutant rows | 37: 33 killed, 2 proved equivalent, 2 waived | 30, at most 2 waived | `make mutants` |
| worst setup slack of the block at the slow corner before layout, and of the forward and backward ACS loops | 3.91 ns, 8.86 and 8.48 ns | at least 0 | `make timing` |
| port budgets: nets between units and block ports, and paths through units | 4,680 net bits and 451 paths, none over budget; a gated clock pin -0.030 to 0.034 ns from the ungated ones | every net and path within its budget, gated pins within 0.078 ns | `make budgets` |
| worst slack of a port path, every unit after the flow's synthesis, with the port budgets | 2.154 ns (`stn_sched`, `i_stop_out_done` to `read_pending_r` of its output stage) | at least 1.5 ns | `make pnr-ports UNIT=<unit>` |
| netlist from X: every control output known after reset, and the replay of test `gls` against the model | pass, and pass with 17,888 cycles, 9,294 bytes, 192 completion words and 21 register reads | pass | `make gls` |

Layouts by `make pnr UNIT=<unit>` (`stn_esd` inside `stn_siso`), slack in
ns at the slow and fast corners after routing, at the commit named and
signed off against the current port budgets (implementation note, section
"Layouts under the port budgets"). The paths between units are checked by
`make budgets` on the budget table that every unit is signed off with, and
no run times the assembled block after layout.

| unit | commit | setup slack | hold slack | unrouted, router, slew, cap | result |
| --- | --- | --- | --- | --- | --- |
| `stn_siso` | ebd2ea5 | 1.157, 3.223 | 0.323, 0.145 | 0, 0, 0, 0 | passes |
| `stn_llrmem` | dcf3a9f | 0.306, 2.238 | 0.213, 0.034 | 0, 0, 0, 0 | passes |
| `stn_dma` | dcf3a9f | 0.969, 2.663 | 0.132, 0.028 | 0, 0, 0, 0 | passes |
| `stn_stop` | ebd2ea5 | 0.781, 2.131 | 0.459, 0.189 | 0, 0, 0, 0 | passes |
| `stn_csr` | dcf3a9f | 2.081, 4.693 | 0.262, 0.145 | 0, 0, 0, 0 | passes |
| `stn_ratedm` | ebd2ea5 | 0.804, 2.051 | 0.457, 0.083 | 0, 0, 0, 0 | passes |
| `stn_sched` | d546c16 | 0.351, 1.754 | 0.462, 0.170 | 0, 0, 0, 0 | passes |
| `stn_qpp` | ebd2ea5 | 0.642, 2.610 | 0.463, 0.029 | 0, 0, 0, 0 | passes |
| `stn_enc` | 1de3302 | 0.801, 2.053 | 0.090, 0.059 | 0, 0, 0, 0 | passes |

The energy rows count forward-metric and boundary-metric accesses together
(accuracy note, sections "Saving under each stop rule" and "Energy run").

## Known issues

| issue | reason | detail |
| --- | --- | --- |
| The radix-4 SISO of the requirements' later work is not built, so the block decodes with four radix-2 engines. | Only its arithmetic exists, in the decoder note and the model's radix-4 mode, which meets the accuracy target at 0.174 dB (`make accuracy ACCURACY_RADIX=4`). | decoder note, "Radix-4 decoding"; accuracy note, "Radix-4 mode" |
| Early state decision at the firmware setting T = 80, S = 4 saves 0.08% to 9.30% of state-metric accesses on the block, against at least 15%. | A decision rests on forward metrics alone, so T = 50, which passes 15% in two stop modes, loses frames. | accuracy note, "Energy run" and "First wrong decisions" |
| The mean number of full iterations at the 1% point is 5.74 or more, against at most 3. | A floating-point decoder with an ideal stop still needs 4.59 there. | accuracy note, "Iterations at the 1% point" |
| `make energy` judges the saving alone on 96 frames a setting. | Too few frames to show losses, which are measured in the model. | accuracy note, "Energy run" |
| The T = 80 frame-loss study bounds a loss rate from -4.3 to -3.9 dB only below 3e-3 per point. | It ran 1,000 frames per point there. | accuracy note, "Loss at the firmware setting" |
| `make accuracy` compares error counts, not which frames failed. | The same failed frames with and without early state decision rest on `make esd-study`. | accuracy note, "Results" |
| Boundary-memory accesses at decided window boundaries are not skipped. | Skipping them would change decoded values. | early-state-decision note, "Boundary memory" |
| `make formal-esd` proves one engine at W = 10 and 20 only, and its induction lemmas are formal-only. | Other W rest on simulation, and the lemmas refer to internal signals and the harness schedule. | early-state-decision note, "Formal proof" |
| `make formal-dma` proves the stream properties by one-step induction, each stream on its own, with 16-beat read buffers, and the proofs at the product read buffers and the bounded runs from reset (11 and 12 steps) run outside CI in `make formal-dma-streams`. | Those runs take about 10 minutes more, and a broken lemma shows in CI as an undecided step without a trace. | DMA note, "Formal checks" |
| `make formal-qpp` is a bounded proof at K = 40 to 64. | Larger K, the first decoder, the wrap and the one-lane form rest on `make test-qpp` and assertions. | QPP interleaver note, "Formal proof" |
| The job-order and ownership proofs use free models for the decode stage and the readers of `stn_stop`, and some invariants stay formal-only or top-level only. | Four ring slots and free models keep the proofs small, so those parts rest on simulation. | formal proofs note, "Limits" |
| The `base` tasks of `make formal-order` and `make formal-own` stop at 42 and 32 cycles from reset. | A later fault fails the target only as an undecided induction step, without a trace. | formal proofs note, "Base case from reset" |
| In simulation job progress is checked only by `stn_csr.a_head_progress` (2^24 - 1 cycles) and the watchdog. | The bounds of 58 and 232 cycles hold for the harness timing only. | formal proofs note, "Invariants in simulation" |
| `make coverage` does not measure the 30 arms that leave a function by `return`. | Verilator 5.052 never counts them. | coverage note, "Exclusions" |
| `make coverage` excludes the report hold of `stn_sched` and a half-iteration end with a full verdict queue in `stn_stop`. | The rules of the neighbouring units rule them out. | coverage note, "Results" |
| The `err_sbwr` round that checks CYCLES exactly runs its failed job alone. | The block starts no job behind a job with SB_WRITE before its load has ended. | test plan, "Tests" |
| `stop_queue_full` (seeds 1 and 2) fails on its precondition, the cover point of that name, with every job passing. | The second sweep-queue entry of `stn_stop` is never valid inside `stn_top`. | stop note, "Sweep and verdicts" |
| Access-counter saturation is tested only with totals preloaded by `make test-sched`. | No job makes 2^32 accesses of one class. | coverage note, "What is not measured" |
| No test reaches the bank-collision and hold-overflow ending of a decode job, and coverage excludes it. | Assertions rule it out. | coverage note, "What is not measured" |
| `stn_csr` repairs antennas after detailed routing only. | Its repair after global routing stopped on the router fault GRT-0183. | implementation note, "Layout" |
| `make timing` finds 288 pins over the maximum slew before layout, none after routing. | The bit masks of the word-1 macros of `stn_llrmem` have one small driver per bank. | implementation note, "Results" and "Layout" |
| The netlist test runs early state decision at T = 60, and its CRC job reads back 3 decided-state words. | T = 80, S = 4 decided no stage in the first 50 K = 512 channels of its draw. | implementation note, "Netlist tests" |
| The netlist replay runs no AXI error on the LLR read, decoded-bit write or encoder streams and no block above K = 512. | It checks what its jobs reach, and a K = 6,144 job would add about 5 minutes. | implementation note, "Netlist tests" |
| The netlist test replays the inputs of the class-based testbench instead of running it. | A Verilator build of the netlist did not finish its front end in 43 minutes. | implementation note, "Netlist tests" |
| The hold repairs are asked for 0.6 ns (0.9 ns in five units) more hold on every path from a register to an output than the budget table asks, and `stn_dma`, `stn_qpp` and `stn_llrmem` keep only 0.028 to 0.034 ns of hold slack at the fast corner. | The flow's estimated parasitics put the clock of a unit's registers 0.55 to 0.73 ns later than routing at the fast corner, and no project parasitics file corrects them. | implementation note, "Layout" and "Layouts under the port budgets" |
| `stn_csr` and `stn_llrmem` keep one antenna violation each after routing. | The flow allows five antenna repair rounds after detailed routing, and the pass rule does not count antennas. | implementation note, "Layouts under the port budgets" |
| The port budgets assume a top-level clock tree that balances every unit clock pin and top-level flop to within 0.02 of the period, with clock buffers on the ungated branches in place of the engines' clock gates, and 0.03 of the period for the wiring of every net. | No top-level layout exists, and the units are laid out alone. | implementation note, "Constraints" |
| `stn_siso` is laid out, and its port rows measured, as a middle engine, so the tail input of engine 3 has a row that no measured path backs. | One engine is laid out for all four. | implementation note, "Constraints" |
| Two mutants are waived, and the removal of the neighbour-beta held flag of `stn_siso` is not proved. | The reasons are in `dv/mutants/waivers.tsv`, and the removal rests on simulation and an assertion. | mutant note, "Rows that left the table" |
| At a read and write latency of 64 cycles the loads miss their budgets by 17 cycles each. | Nothing inside a load hides its first read and last write response. | test plan, "Throughput with a slow memory" |
| The DROPPED access counter is checked against a bound only. | It depends on when the CRC verdict arrives. | interface note, "Dropped half-iterations" |
| A few control registers of `stn_esd` and `stn_siso` have no reset, against the house rule. | Each is written before it is used. | early-state-decision note, "Decided-state memory", SISO note, "Control, abort and reset" |
| Some literals remain where a named width belongs, and the segment stores of `stn_siso` have no `_r` name. | Two mutant rows need their old text, and the package does not name the AXI widths. | implementation note, "RTL changes after the layouts", scheduler note, "Top level" |
| No assertion ties the three cycles that `stn_sched` adds to CYCLES to the delay in `stn_csr`. | A change there shows only in `spec_cycles` and `spec_cycles_ar_wait`. | scheduler note, "Stages" |
| `strong_channel` shows no wrapped comparison at the top level. | Its capped search found no input that puts two compared candidates 512 apart without the limit of 88, so DR12 rests on the derived bound and `make test-siso`. | test plan, "Tests" |
