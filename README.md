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
- Early state decision in every engine: per-job threshold and start
  iteration, decided-state memory of 4-bit words per decoder read only where
  the job has decisions, a reachability check outside the forward
  add-compare-select loop, forward-metric writes and reads skipped on decided
  stages, and decided bits exchanged through the interleaver.
- QPP interleaver by recursive additions with conflict-free bank mapping,
  (f1, f2) checked at dispatch.
- CRC stopping with a programmable polynomial of up to 24 bits, sign-stability
  stopping, and an iteration limit of up to eight.
- Uplink encoder: both RSC encoders with trellis termination, the second fed
  by its own one-lane QPP generator, sub-block interleaving and rate matching
  with repetition.
- Per-job SRAM access counters in every completion, counted from the RAM
  enables, and a test-mode input that opens every clock gate.
- AXI4 manager with one ID per stream, eight reads outstanding and clean
  error endings with status.

The specification is in `doc/`: `interface.rst` (ports, registers, memory
formats, access counters), `decoder.rst` (bit-exact arithmetic, early state
decision, rate recovery, encoder), `microarchitecture.rst` and one note per
unit. The C register header is `sw/stn_regs.h`.

## Running the checks

```
make -j8 lint test elab
```

`lint` runs Verilator `-Wall` and slang on every file list, `test` runs the
unit testbenches, the reference-model self-test, the top-level regression
against the bit-exact model and the mutant runs, and `elab` reads the whole
design into Yosys and fails on any latch, combinational loop, undriven or
multiply driven net. CI runs the same through `.ci/run`. Verilator, slang
and Yosys come with the machine image; `.ci/run` installs the Debian packages
it needs. `make test` also reads the SG13G2 SRAM models for the RAM wrapper
test, so `PDK_ROOT` must name the folder that holds `ihp-sg13g2`.

Targets outside CI: `make latency`, `make latency-enc`, `make accuracy`,
`make esd-study`, `make iter-study`, `make energy`, `make fer-model`,
`make formal-qpp`, `make formal-esd`, `make synth`, `make timing`,
`make timing-siso`, `make pnr-siso`, `make pnr`.

## Measured results

| figure | result | target | measured by |
| --- | --- | --- | --- |
| K = 6,144, six iterations, stopping off, first LLR fetch to completion, back-to-back jobs | 22,633 to 23,566 cycles | at most 26,000 | `make latency` |
| the same for back-to-back HARQ retransmissions (E = 18,444) | 22,608 to 24,416 cycles | at most 26,000 | `make latency` |
| steady-state spacing of first transmissions | 19,905 cycles | | `make latency` |
| half-iteration at K = 6,144, start to start | 1,584 cycles (W + 48) | at most W + 64 | `make test-sched` |
| SISO first input to done at K = 6,144, early state decision on and off | 1,579 cycles (W + 43) | | `make test-siso` |
| first-transmission load at K = 6,144 (E = 18,444) | 3,146 cycles | at most 3,200 | `make test-ratedm` |
| HARQ retransmission load at K = 6,144 (E = 18,444, Ncb = 18,528) | 4,684 to 4,708 cycles | at most 4,800 | `make test-ratedm` |
| encode job at K = 6,144, E = 18,444, first fetch to completion | 8,057 to 8,063 cycles | at most 26,000 | `make latency-enc` |
| fixed-point log-MAP against floating-point log-MAP at 10% FER, K = 6,144, rate 1/3, six iterations | 0.172 dB | at most 0.2 dB | `make accuracy` |
| the same with early state decision at its default (T = 50, S = 4) | 0.173 dB | at most 0.2 dB | `make accuracy` |
| mean full iterations at the 1% FER point, CRC stopping, limit 8 | 5.86 (5.74 on the block) | at most 3 | `make accuracy`, `make energy` |
| forward-metric accesses saved by early state decision at the 1% FER point | 2.9% | at least 15% | `make energy` |
| decided-state memory accesses per bit at that point | 0.17 (0.66 forward-metric accesses saved) | | `make energy` |
| forward ACS loop slack at the slow corner, before layout | 8.96 ns | at least 0 | `make timing` |
| worst setup slack of the block at the slow corner, before layout | 4.20 ns | at least 0 | `make timing` |
| one SISO engine routed, before early state decision: DRC violations, setup and hold slack slow/fast | 0, 5.53/0.005 ns, 9.39/0.049 ns | 0, at least 0 | `make pnr-siso` |
| synthesized block: cells, flip-flops, SRAM macros, area | 372,041, 69,973, 96, 10.5 mm² | | `make synth` |

Implementation details are in `doc/implementation.rst`, the accuracy method in
`doc/accuracy.rst`, and the mutant table in `doc/mutants.rst`.

## Known issues

- Early state decision saves 2.9% of the forward-metric accesses at the 1%
  frame-error-rate point (`make energy`) against a target of at least 15%.
  The model study and two redesigns of the gating (`doc/accuracy.rst`) found
  no setting above 2.6% that keeps every frame. With CRC stopping, stages
  become decidable only in the half-iteration where the block converges, and
  lower thresholds lock in wrong decisions.
- The mean number of full iterations at the 1% frame-error-rate point is
  5.86 against a target of at most 3 (`make accuracy`). A floating-point
  decoder with an ideal stop still needs 4.59 there (`make iter-study`), so
  stopping alone cannot meet the target.
- With early state decision on, six iterations and no stopping, the model
  fails 14 of 1,500 frames at -4.0 dB where it fails 3 without it. Points
  above -4.0 dB were not run, so the size of this floor is not known.
- The coverage and formal CI targets are not built, although every unit now
  runs at the top level. The QPP and early-state-decision proofs run outside
  CI (`make formal-qpp`, `make formal-esd`).
- `make formal-esd` is not a pass on the final `stn_esd`: the forward-vector
  task passes at depth 44, but the decision and stage-record tasks found no
  counterexample through step 42 and did not finish at depth 44
  (`doc/esd.rst`). They passed at depths 44 and 32 on the version before the
  decided-state used flags.
- Engine 0 starts from the known state 0 with a floor of -128 on the other
  states, and that start state is not a decided neighbour, so very strong
  inputs could let stage 2 be decided in a state that state 0 cannot reach in
  two steps. No test has shown it.
- Two mutants are waived with reasons (`dv/mutants/waivers.tsv`). The
  neighbour-beta held flag of `stn_siso` was removed as redundant, because
  the engines run in lockstep; this rests on simulation and an assertion, not
  on a proof.
- The layout figures are from one SISO engine before early state decision
  and the move of the state metrics to 64-word macros. The engine had only
  0.005 ns of hold slack at the slow corner. `make pnr` on `stn_top` has not
  been run, and the plain 64-word two-port macros have not been placed.
- Before layout, 393 nets violate the maximum slew (`make timing`). The
  layout flow buffers them, but this was not checked on the whole block.
- The HARQ load budget of 4,800 cycles has about 2% slack, measured with a
  one-cycle memory model.
- The DROPPED access counter depends on when the CRC verdict arrives, so the
  scoreboard checks it against a bound only.
