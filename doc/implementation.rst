Implementation
==============

The block is built for IHP SG13G2 with the open tools only: Yosys with its
``read_slang`` front end for synthesis, OpenSTA for timing before layout and
OpenROAD-flow-scripts (ORFS) with its ``ihp-sg13g2`` platform for layout. The
scripts are in ``syn/`` and the make targets in ``syn/syn.mk``. None of them
runs in CI. Every output goes to ``build/syn``, ``build/pnr`` or ``build/gls``
and is never committed.

The tools are found through the environment:

* ``PDK_ROOT`` is the folder that holds ``ihp-sg13g2`` (cells and SRAM macros),
* ``FLOW_HOME`` is the ``flow`` folder of ORFS, for the layout targets only,
* ``yosys`` and ``sta`` are on ``PATH`` (``YOSYS`` and ``STA`` override them).

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - Target
     - Runs
     - Main outputs
   * - ``make synth``
     - ``syn/synth.tcl`` on ``stn_top``, full size
     - ``build/syn/stn_top.v``, ``area_stn_top.txt``, ``stat_stn_top.txt``
   * - ``make timing``
     - ``syn/timing.tcl`` in OpenSTA on the ``stn_top`` netlist
     - ``build/syn/timing_stn_top.txt``
   * - ``make timing-siso``
     - synthesis of ``stn_siso`` alone, then the same timing script
     - ``build/syn/timing_stn_siso.txt``, ``area_stn_siso.txt``
   * - ``make pnr UNIT=<unit>``
     - ORFS on one unit with its macros, then ``syn/pnr_report.py``
     - ``build/pnr/<unit>``, ``pnr_row.txt`` in it
   * - ``make gls``
     - ``make gls-reset`` and ``make gls-test`` on the ``stn_top`` netlist
     - ``build/gls/gls_reset.log``, ``gls_test.log``, ``times.txt``

Outside ``syn/``, the netlist tests are in ``dv/gls/`` and the top-level test
they run is ``gls`` of the class-based testbench.

Synthesis
---------

``syn/synth.tcl`` reads the SG13G2 cell library and every SRAM macro from
their Liberty files as black boxes, then the RTL with ``read_slang -D
SYNTHESIS``. The RAM wrappers therefore elaborate against the real macro
ports, and the clock gate against ``sg13g2_lgcp_1``. Assertions are ignored.
Mapping uses the slow corner library (1.08 V, 125 C) with ABC at a delay
target of 15.625 ns and the same ``dont_use`` cells as the platform.

The unit tops (``stn_csr``, ``stn_dma``, ``stn_ratedm``, ``stn_enc``,
``stn_llrmem``, both ``stn_qpp``, the four ``stn_siso`` with their four
``stn_esd``, ``stn_stop`` and ``stn_sched``) stay separate modules. Each is
flattened and mapped in its own Yosys process, in parallel (at most
``SYN_JOBS`` at once, all of them by default), while the parent maps the top
level and then reads the mapped units back. A unit inside
another (the one-lane ``stn_qpp`` of the encoder, the ``stn_esd`` of each
engine) is a black box in the run of its parent, so every unit is mapped
once. The netlist is hierarchical at unit level only. Flip-flops are named
after their registers with the suffix ``_reg``, so timing reports can be read
against the RTL.

Every inferred memory is listed with its size in
``build/syn/memories_*.txt``. A memory of more than 4,096 bits stops the run,
because the layout flow refuses it (``SYNTH_MEMORY_MAX_BITS``) and the RAM
wrappers must have turned it into macros.

``area_<top>.txt`` gives, for each module, the standard cells, the flip-flops,
the SRAM macros and the two areas, with the macro areas taken from their
Liberty files. A module's row leaves out the units inside it, which have rows
of their own, so the rows add up to the total.

Constraints
-----------

``syn/orfs/constraint.sdc`` is the one constraint file of OpenSTA and of
every layout unit. It has no timing exception.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Constraint
     - Value
     - Note
   * - clock ``i_clk``
     - 15.625 ns
     - 64 MHz
   * - input delay, maximum
     - 4.688 ns
     - 30% of the period
   * - input delay, minimum
     - 0.781 ns
     - 5%, a fast clock-to-output
   * - output delay, maximum
     - 4.688 ns
     - 30%
   * - output delay, minimum
     - -0.313 ns
     - 2% hold margin at the receiver
   * - input driver
     - ``sg13g2_buf_4``
     -
   * - output load
     - 10 fF
     -

Timing before layout
--------------------

``syn/timing.tcl`` reads the slow corner libraries of the cells and of every
SRAM macro and the synthesized netlist, and applies the constraint file. A
cell of the netlist without a Liberty model stops the run, because OpenSTA
would keep it as a black box and time none of its pins. The clock
is ideal and there are no wire parasitics, so the numbers are an estimate of
cell delays only. Hold is not reported because it means nothing without a
clock tree. The report gives the worst setup slack, the total negative slack,
the number of failing endpoints, the slack of the forward and backward
add-compare-select loops, the slew and capacitance violations, the worst path
of the 20 worst endpoints, the five worst paths in full and the worst path of
each loop. The loops are the registers ``u_fwd.metric_r`` and ``u_bwd.beta_r``
of every engine. They cannot be pipelined, so their slack is the one that
decides whether 64 MHz holds.

The report ends with every pin over the maximum slew, followed by one line
for each net behind them with its violating pins, its loads, its driver and
the driver's cell. A violator line that cannot be read back stops the run.
The pins are macro inputs that ABC left with a weak driver and a large load
(see the results). The layout flow buffers and resizes them before it places
the cells.

Layout
------

The block has about 371,000 cells, far past the 40,000 cells at which the
specification lets the flow run unit by unit, so ``make pnr`` lays out one unit
at a time. ``UNIT`` names the unit and ``NUM_CORES`` the threads of the flow.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``UNIT``
     - Laid out
   * - ``stn_siso``
     - one engine with its ``stn_esd``, both add-compare-select loops
   * - ``stn_llrmem``
     - the LLR and extrinsic banks, 56 macros
   * - ``stn_dma``
     - the AXI4 manager, whole
   * - ``stn_stop``
     - CRC, sign stability and the hard-decision buffers, whole
   * - ``stn_csr``
     - registers, ring and completion store
   * - ``stn_ratedm``
     - rate recovery and the column buffers
   * - ``stn_sched``
     - the half-iteration sequencer and the interleaver check
   * - ``stn_qpp``
     - the four-lane generator of the decoder
   * - ``stn_enc``
     - the encoder with its own one-lane ``stn_qpp``

``stn_dma`` and ``stn_stop`` are above 40,000 cells. Both are laid out whole,
with the same settings as the other units.

One ``syn/orfs/config.mk`` and one ``syn/orfs/constraint.sdc`` serve every
unit, with a few settings for named units below. Every unit reads the whole
file list of ``stn_top``, and slang elaborates only the hierarchy below
``STN_TOP``, which the make target sets to ``UNIT``. The ports of a unit get
the constraints of the block ports, 30% of the period on each side. The
settings that matter are:

* ``SYNTH_HDL_FRONTEND = slang`` and ``SYNTH_ARGS = -noabc``,
* ``CORNERS = slow fast``, so setup is repaired and reported at 1.08 V, 125 C
  and hold at 1.32 V, -40 C (the macros at -55 C),
* ``HOLD_SLACK_MARGIN = 0.2``,
* every SRAM macro with a bit mask and the plain 64-word two-port macros
  offered through ``ADDITIONAL_LEFS``, ``ADDITIONAL_GDS`` and the three
  ``ADDITIONAL_*_LIBS``, of which only the instantiated ones are placed,
* 35% core utilization, a square core and a macro halo of 20 um,
* filler cells without decap cells, because the decap cells break rule M1.b
  of the KLayout deck,
* ``SKIP_INCREMENTAL_REPAIR = 1`` for ``stn_siso`` alone. Its first run
  stopped in the repair after global routing with GRT-0183 (heap underflow in
  the 3D maze router of OpenROAD), so this unit keeps the repair after clock
  tree synthesis and is signed off after routing like the others. That repair
  aims 0.3 ns past zero (``SETUP_SLACK_MARGIN``) for this unit, to cover what
  routing adds.

Without padding, the detailed router started with thousands of Metal2 shorts
and spacing faults at the pins of abutting cells (about one a net in
``stn_qpp``, 20,520 in ``stn_siso`` and 14,364 in ``stn_csr`` after the
first iteration), although the global routes had no overflow. ``stn_siso``,
``stn_qpp``, ``stn_csr``, ``stn_stop``, ``stn_dma`` and ``stn_ratedm``
therefore pad every cell by two sites on each side in global placement and by
one in detailed placement (``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT`` and
``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``). ``stn_sched`` and ``stn_enc`` ran
without it. The first global route of ``stn_llrmem`` ended with 78 overflowed
edges, all in the channels at the pin edges of its 56 macros, so that unit
has a macro halo of 40 um.

``syn/orfs/pdn.tcl`` is the platform grid (Metal1 rails, TopMetal1 and
TopMetal2 stripes and ring) with a grid for the SRAM macros added. The macros
bring ``VDD!``, ``VDDARRAY!`` and ``VSS!`` up as vertical Metal4 straps and
block Metal1 to Metal4, so horizontal Metal5 stripes across each macro pick up
the straps and connect to the TopMetal1 stripes. ``VDDARRAY!`` is tied to
``VDD``.

After the flow, ``syn/orfs/corners.tcl`` reads the routed design back with its
extracted parasitics and writes ``corners.txt`` in the reports folder: the
worst setup and hold slack at each corner, the slack of the two
add-compare-select loops where the unit has them, the signal nets without
wires, the violations left by the detailed router and the maximum slew and
capacitance violations. ``syn/pnr_report.py`` reads that file, the router's
``5_route_drc.rpt`` and the final metrics ``6_report.json`` and prints one
row of the table below. It fails when a report or one of its lines is
missing or a line cannot be parsed, and it fails ``make pnr`` when a slack is
negative, a net is unrouted or a router violation is left. The row stays in
``pnr_row.txt`` and the start and end times in ``pnr_time.txt`` of the unit's
work folder.

Results
-------

The synthesis and timing rows come from one ``make synth`` and one ``make
timing`` run on the final RTL, with the registered access strobes of the
engines, the reset job counters of ``stn_stop``, ``stn_enc`` and
``stn_sched`` and the reset job fields of ``stn_enc``. Synthesis ran with
``SYN_JOBS=2`` on an 8-core machine that other jobs and layouts kept loaded.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Result
     - Value
     - Measured by
   * - ``stn_top`` standard cells
     - 372,861
     - ``make synth``
   * - ``stn_top`` flip-flops
     - 69,978
     - ``make synth``
   * - ``stn_top`` SRAM macros
     - 96
     - ``make synth``
   * - ``stn_top`` area, cells and macros
     - 6.40 and 4.14 mm\ :sup:`2`
     - ``make synth``
   * - ``make synth`` wall time, ``SYN_JOBS=2``
     - 7.4 min
     - ``make synth``
   * - ``stn_top`` worst setup slack at the slow corner, before layout
     - 4.281 ns, no failing endpoint
     - ``make timing``
   * - ``stn_top`` forward and backward ACS loops
     - 8.910 and 8.664 ns
     - ``make timing``
   * - ``make timing`` wall time
     - 1.0 min
     - ``make timing``
   * - ``stn_top`` maximum slew and capacitance violations, before layout
     - 374 and 0
     - ``make timing``

The worst path of the block before layout ends in ``u_walk.active_r`` of
the rate-matching walk of ``stn_enc``. Next come the paths from ``i_rst_n``
through the valid gating of ``stn_dma`` to ``o_axi_awvalid``,
``o_axi_wvalid`` and ``o_axi_arvalid`` (from 4.30 ns), which get only the 40%
of the period left by the two port delays, then ``u_walk.issued_r`` of the
same walk (from 4.63 ns) and the address walk of ``stn_ratedm``
(``u_walk.group_r`` from 4.79 ns, ``u_walk.geom_r`` from 5.01 ns).

All 374 slew violations are at SRAM macro inputs, each driven by one small
cell before the layout flow buffers it.

.. list-table::
   :header-rows: 1
   :widths: 30 12 33 25

   * - Macro pins
     - Pins
     - Driver
     - Slew (limit 0.60 ns)
   * - ``A_BM[5:0]`` of the 24 word-1 macros of ``stn_llrmem``
     - 144
     - one ``sg13g2_nor2_1`` per bank (systematic mask, 37 loads)
     - 1.67 ns
   * - ``A_BM[11:6]`` of the same macros
     - 144
     - one ``sg13g2_inv_1`` per bank (parity-1 mask, 36 loads)
     - 0.99 ns
   * - ``A_ADDR[0]``, ``[3]``, ``[5]`` and ``[6]`` of the five
       boundary-metric macros (``u_boundary_ram``) of each engine
     - 80
     - one AND-OR-invert cell per bit and engine (``boundary_addr_sel``, 5 loads)
     - 0.69 to 1.65 ns
   * - ``B_ADDR[5]`` of the three state-metric macros (``u_alpha_ram``) of
       engines 1 and 2
     - 6
     - the flop ``u_bwd.window_r[0]`` (11 loads)
     - 0.67 ns

The bit-mask net of a bank serves the word-1 macros of both LLR sets. The
layout rows below give the violations left after routing.

Layout results
--------------

Each row below with figures is the output of ``syn/pnr_report.py`` at the end
of ``make pnr UNIT=<unit>``, on the final RTL. Slack is in ns, at 15.625 ns
with the port delays of the constraint file, after routing with the
extracted parasitics. Setup is the worst setup slack and hold the worst hold
slack at each corner. The slew and capacitance columns count the pins over
the library limits after routing. A unit without figures has not reached the
corner report.

.. list-table::
   :header-rows: 1
   :widths: 14 13 13 10 10 12 10 18

   * - ``UNIT``
     - Setup slow, fast
     - Hold slow, fast
     - Unrouted, DRC
     - Slew, cap
     - Cells, macros
     - Utilization
     - Result
   * - ``stn_siso``
     -
     -
     -
     -
     -
     -
     - not signed off (see below)
   * - ``stn_llrmem``
     - 1.119, 4.148
     - 0.236, 0.116
     - 0, 0
     - 44, 19
     - 10,340, 56
     - 36%
     - pass, second run (40 um halo); slew and capacitance violations left
   * - ``stn_dma``
     -
     -
     -
     -
     -
     -
     - not signed off, stopped in placement
   * - ``stn_stop``
     -
     -
     -
     -
     -
     -
     - not signed off, stopped in placement
   * - ``stn_csr``
     -
     -
     -
     -
     -
     -
     - not signed off, third run in detailed routing
   * - ``stn_ratedm``
     -
     -
     -
     -
     -
     -
     - not signed off, second run in detailed routing
   * - ``stn_sched``
     - 3.904, 5.327
     - 0.459, 0.190
     - 0, 0
     - 0, 0
     - 27,330, 0
     - 39%
     - pass, run of the final RTL (the earlier run was stopped)
   * - ``stn_qpp``
     -
     -
     -
     -
     -
     -
     - not signed off, third run in detailed routing
   * - ``stn_enc``
     - 2.714, 5.708
     - 0.091, 0.054
     - 0, 0
     - 0, 0
     - 15,381, 3
     - 37%
     - pass, first run

``stn_enc`` passed on its first run, with no slew or capacitance violation
left. It took 3 h 23 min with two threads on the loaded machine.

``stn_sched`` passed as well, after eight detailed-router iterations (16,360,
7,591, 7,054, 894, 49, 1, 1, 0), in 4 h 38 min with two threads. ``stn_llrmem``
passed on its second run, with the 40 um macro halo, in 2 h 44 min with two
threads. Its first global route had overflowed. It leaves 44 maximum-slew and
19 maximum-capacitance violations after routing, which ``pnr_report.py`` counts
but does not fail on.

No other unit has sign-off figures. What the runs of the units without
figures reached:

* ``stn_siso``. The first run stopped in the repair after global routing on
  GRT-0183. The second, without that repair, left 20,520, 8,863 and 7,710
  detailed-router violations after its first three iterations, most of them
  Metal2 shorts and spacing faults at cell pins, and was stopped because each
  iteration took 15 to 55 minutes. The third, with cell padding, reached -0.01
  ns of setup slack after clock-tree synthesis on the path from
  ``u_esd.stage_r`` through the early-state-decision logic to the output
  ``o_acc_metric_wr``, with parasitics estimated from placement. The repair
  could not close it, even when aiming 0.3 ns past zero, because the path has
  about 25 cells and gets only the 70% of the period left by the output delay.
  The path ends in the forward-metric write enable that the access counters
  count, so the fix is in the RTL: a register on the access-count outputs of
  ``stn_siso``. That run was stopped in global routing to free the machine for
  the units closer to the end. Inside the block the same path ends at the
  access counter of ``stn_sched_stats``, and ``make timing`` gives the whole
  block 4.25 ns of setup slack before layout.
* ``stn_qpp``. Its second run, with cell padding, cleared the detailed router
  in eight iterations (20,033, 10,922, 9,888, 657, 14, 11, 11, 0) in 2 h with
  two threads, and its flow was stopped in the second antenna repair. The third
  run resumed from its global route. It was in its second detailed-router
  iteration at the end of the work.
* ``stn_csr``. The first run left 14,364 violations after the first
  detailed-router iteration and was stopped for the padded second run, which
  stopped in the antenna repair after global routing on the same GRT-0183 fault
  as ``stn_siso``. The third run repairs antennas after detailed routing only.
  It was in its first detailed-router iteration at the end of the work.
* ``stn_ratedm``. The first run was stopped in global routing for the padded
  second run. The second was in its first detailed-router iteration at the end
  of the work.
* ``stn_dma`` and ``stn_stop``. The first runs reached clock-tree synthesis
  with 1.54 and 1.63 ns of estimated setup slack and were stopped in global
  routing for padded runs, which were stopped in placement to free the machine
  for the units closer to the end.

Before layout, all 393 slew violations of ``make timing`` are SRAM macro inputs
of ``stn_llrmem`` and of the boundary-metric macros of ``stn_siso``.
``stn_enc`` and ``stn_sched`` have none after routing. ``stn_llrmem``, whose
macros take the 288 bit-mask inputs, still has 44 slew and 19 capacitance
violations after routing. For ``stn_siso`` the figure after routing is not
known.

The units were laid out on an 8-core machine with 24 GB, up to nine at a time
with two or four threads each, beside the other checks, so the wall times are
long. A layout process also shares the processor fairly with every other
login session, whatever its nice value, so the layouts ran under a lower
session nice value than the simulations.

Netlist tests
-------------

``make gls`` runs two tests on ``build/syn/stn_top.v`` from ``make synth``,
both in Icarus Verilog with the PDK's cell models
(``sg13g2_stdcell/verilog``, compiled with ``-gno-specify``), its own
sequential primitives (``sg13g2_udp.v``) and its SRAM models
(``sg13g2_sram/verilog`` with ``FUNCTIONAL``). No initial value is set
anywhere, so every flop, latch and memory word starts at X in both tests.
Neither runs in CI.

``make gls-reset`` (``dv/gls/stn_gls_reset_tb.sv``) holds the reset for 16
cycles with every other input idle, then checks for 200 cycles that none of
these outputs is X or Z:

* the AXI4-Lite ``AWREADY``, ``WREADY``, ``BVALID``, ``ARREADY`` and
  ``RVALID``,
* the AXI4 ``AWVALID``, ``WVALID``, ``BREADY``, ``ARVALID`` and ``RREADY``,
* ``o_irq``,
* the ``GATE`` input of every ``sg13g2_lgcp_1`` (six of them), whose paths
  ``dv/gls/gate_enables.py`` takes from the netlist.

It also checks that the ten valid and ready outputs and ``o_irq`` are 0 at
the end of the reset. A copy of the test that never asserts the reset,
run once outside the make target, failed on all eleven outputs and six
enables, so the netlist does start from X.

``make gls-test`` checks the netlist against the reference model. The
class-based testbench runs test ``gls`` on the RTL, with its scoreboard
against the model as in every top-level test. The test has these jobs:

* a decode job at K = 40,
* a HARQ pair at K = 512 on two soft buffers, the second with redundancy
  version 2,
* an encode job at K = 256,
* a decode job at K = 512 with a 24-bit CRC, the CRC stop and early state
  decision.

The last job takes the netlist through the CRC and sweep readers of
``stn_stop`` and through the decisions of ``stn_esd``, its decided-state
memory and the forward-metric accesses that decided stages skip. Its channel
is drawn again until the model ends the job by the CRC in three to six
half-iterations after reading a decided state back. With seed 1 the job
stops after five half-iterations, with 76 decided-state words written, 3 read,
and 158 forward-metric reads and 158 writes skipped. The firmware setting
T = 80, S = 4 (interface note, section "Early state decision settings")
decided no stage in the first 50 channels of the same draw. The CRC stop
ended 47 of them before the fourth iteration, and the other three decided
nothing, so the job uses T = 60 from the first iteration.

With ``+GLS_STIMULUS`` and ``+GLS_EXPECT`` the test also writes every input
of the block on every cycle, and the model's values of every decoded byte,
soft-buffer byte, encoded byte and completion word.
``dv/gls/stn_gls_replay_tb.sv`` feeds the recorded inputs to the netlist
cycle by cycle, from X and through the same 10 cycles of reset as the
testbench. It keeps the bytes of every AXI4 write burst in a memory image,
and at the end compares each of the model's bytes with the image. It compares every AXI4-Lite read of a completion word with
the model, exactly, except the cycle count (above zero) and the
dropped-access counter (within the model's bound), as the scoreboard does.
It also fails on X or Z on the eleven control outputs after the reset. The
inputs are the testbench's, not a reply to the netlist, so any cycle where
the netlist differs from the RTL breaks the handshakes and shows up as
missing or wrong bytes.

Note that the 4-state cell models can hold a register without reset at X
even where every start value gives a known result. This happens when the
logic that synthesis builds for its D input reads the register's own value
on two paths that cancel. ``k0_sum_r`` of ``stn_ratedm`` is reset for this
reason, although it is loaded before it is used. It steers the ``ST_K0``
state, and without its reset the replay failed in the first decode job at
cycle 410, where bit 14 stayed X and the X reached the state register of
``stn_ratedm`` and the AXI4 valids. ``job_r`` of ``stn_enc`` is reset for a
similar reason. In the cycle of the first encode start after reset, the
packer reads the code length ``job_r.e`` while it is being loaded. No chunk
is valid then, so the value is masked in the RTL but not in the gates that
synthesis built, and without the reset the output FIFO count of
``stn_enc_pack`` became X in that cycle. The X reached ``o_axi_awvalid`` at
cycle 3,039.

The replay stands in for a run of the class-based testbench on the netlist.
A Verilator build of the netlist, with the cells written from their
Liberty functions by Yosys, was stopped after 43 minutes (3.9 GB) in
Verilator's front end, before any C++ was written. Verilating the 15,837
cells of ``stn_qpp`` alone gave 8.8 MB of C++, so the whole block would
give about 200 MB. This does not fit the time of a release check on this
machine, so the model's values are carried to Icarus through files.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Result
     - Value
     - Measured by
   * - control outputs and clock-gate enables after reset from X
     - 11 outputs and 6 enables known for 200 cycles, PASS
     - ``make gls-reset``
   * - netlist from X against the model, test ``gls``
     - 5,288 cycles, 3,742 bytes and 80 completion words, none wrong, PASS
     - ``make gls-test``
   * - Icarus build and run of the reset test
     - 1.1 min (4.0 GB) and 1.2 min (1.5 GB)
     - ``make gls-reset``
   * - Icarus build and run of the netlist test
     - 1.0 min (4.0 GB) and 13.0 min (1.5 GB)
     - ``make gls-test``
   * - ``make gls``, both Icarus builds, both tests, the testbench rebuild
       and the RTL run of test ``gls``
     - 19.0 min
     - ``make gls``

The times were taken with ``make gls`` at ``nice -n 5`` on a machine that
layouts and other checks kept at a load of about 9 on its 8 cores. ``make
gls`` starts from the netlist of ``make synth`` and the built top-level
testbench, and rebuilds them first when they are out of date. The testbench
rebuild in the run above took 2.4 min from the compiler cache. A
build with an empty cache took 15.2 min with two jobs beside a synthesis run.

Area by unit
------------

``make synth`` prints ``build/syn/area_stn_top.txt`` when it ends. The table
below comes from that file, from the same run as the results above. A unit
inside another has its own row, and the row of its parent leaves it out. The
macro areas are those of the Liberty files.

.. list-table::
   :header-rows: 1
   :widths: 34 13 13 10 15 15

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Cell area (mm\ :sup:`2`)
     - Macro area (mm\ :sup:`2`)
   * - ``stn_csr``
     - 35,962
     - 8,076
     - 1
     - 0.661
     - 0.049
   * - ``stn_dma``
     - 75,573
     - 15,945
     - 0
     - 1.312
     - 0.000
   * - ``stn_ratedm``
     - 39,476
     - 7,640
     - 0
     - 0.689
     - 0.000
   * - ``stn_enc``, without its ``stn_qpp``
     - 9,591
     - 1,373
     - 3
     - 0.145
     - 0.222
   * - ``stn_qpp`` of the encoder, one lane
     - 4,297
     - 408
     - 0
     - 0.059
     - 0.000
   * - ``stn_qpp`` of the decoder, four lanes
     - 15,783
     - 1,177
     - 0
     - 0.204
     - 0.000
   * - ``stn_llrmem``
     - 3,107
     - 366
     - 56
     - 0.049
     - 2.352
   * - ``stn_siso``, each of four, without its ``stn_esd``
     - 18,193 to 19,184
     - 3,127 to 3,296
     - 8
     - 0.308 to 0.327
     - 0.298
   * - ``stn_esd``, each of four
     - 7,204
     - 1,308
     - 1
     - 0.125
     - 0.080
   * - ``stn_stop``
     - 66,541
     - 13,437
     - 0
     - 1.184
     - 0.000
   * - ``stn_sched``
     - 18,929
     - 3,323
     - 0
     - 0.321
     - 0.000
   * - ``stn_top`` glue
     - 51
     - 4
     - 0
     - 0.001
     - 0.000
   * - Total
     - 372,861
     - 69,978
     - 96
     - 6.404
     - 4.137

The four flip-flops of the glue hold the clock enable of each engine for a
cycle, so the access counters of ``stn_sched`` see it beside the registered
strobes of the engine.

Each engine holds its state metrics in three ``RM_IHPSG13_2P_64x32_c2``
macros (0.158 mm\ :sup:`2`) instead of five ``RM_IHPSG13_2P_256x16_c2_bm_bist``
macros (0.288 mm\ :sup:`2`), because the array always writes whole words
(see the primitives note). This takes 0.519 mm\ :sup:`2` of macro area out of
the four engines.

Arrays in flops
---------------

The RAM wrappers build every array of 4,096 bits or less from flops. The
arrays below are those of more than 2 kbit, counted by unit where one unit
holds several wrappers of the same kind. The sizes come from
``build/syn/memories_*.txt``, which lists every inferred memory.

.. list-table::
   :header-rows: 1
   :widths: 22 22 10 46

   * - Array
     - Wrappers and size
     - Bits
     - Why flops
   * - ``stn_dma`` read buffers, streams 0 and 1
     - 2P, 64 x 64 each
     - 8,192
     - Whole-word writes, one push and one pop per cycle, so a pair of
       ``RM_IHPSG13_2P_64x32_c2`` per buffer would fit (0.105
       mm\ :sup:`2` a buffer). Kept in flops by the 4,096-bit rule. Every
       beat of every transfer passes through a buffer, and the datasheet
       gives 29.6 pJ per macro access at the typical corner, so the pair would
       spend about 59 pJ on each push and each pop of a 64-bit beat.
   * - ``stn_dma`` read buffer, stream 2
     - 2P, 16 x 64
     - 1,024
     - Listed with its stream. A 64-word macro would be three quarters empty
   * - ``stn_dma`` write buffers
     - 2P, 32 x 72 and two of 16 x 72
     - 4,608
     - The 64-word macros would be half or three quarters empty, and a
       72-bit word needs four 22-bit or three 32-bit macros
   * - ``stn_stop`` hard-decision buffers
     - 1P with bit mask, 48 x 32, two buffers of four banks
     - 12,288
     - The smallest single-port macro, 64 x 64, would use 1,536 of its 4,096
       bits per bank, eight macros of 0.050 mm\ :sup:`2`
   * - ``stn_csr`` completion store
     - 2P, 14 lanes of 16 x 32 (one of 16 x 21)
     - 6,992
     - All lanes are written together, and a register read enables only the
       lane it returns. A lane of 16 words would fill a quarter of a 64-word
       macro, and one 16 x 437 array in macros would enable all of them on
       every read
   * - ``stn_ratedm`` column buffers
     - 2P, eight of 96 x 6
     - 4,608
     - 96 words need two 64-word macros per buffer, sixteen macros for 4,608
       bits
   * - ``stn_siso`` small arrays, each engine
     - 2P, 64 x 16 stages and 64 x 10 normalization terms, and the exchange
       stores
     - 1,896 to 2,056
     - No single array reaches 2 kbit. Listed because the four engines
       together hold about 8 kbit

The interleaver check of ``stn_sched`` has a constant table of 3,072 bits
(the odd prime factors of every K). It is a ROM, built as logic, and holds no
state.
