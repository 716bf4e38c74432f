Implementation
==============

The block is built for IHP SG13G2 with the open tools only: Yosys with its
``read_slang`` front end for synthesis, OpenSTA for timing before layout and
OpenROAD-flow-scripts (ORFS) with its ``ihp-sg13g2`` platform for layout. The
scripts are in ``syn/`` and the make targets in ``syn/syn.mk``. Of them only
``make budgets`` runs in CI, inside ``make elab``. Every output goes to
``build/syn``, ``build/budgets``, ``build/pnr`` or ``build/gls`` and is never
committed, except the unit port rows that ``make budget-table`` writes into
``syn/orfs/budgets.tsv``.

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
   * - ``make budgets``
     - ``syn/budgets.tcl`` in Yosys, ``syn/budgets.py``, ``syn/budgets_gate.tcl`` in OpenSTA
     - ``build/budgets``, a line per failing pair of ports
   * - ``make budget-table``
     - the ORFS synthesis of every unit, ``syn/orfs/port_delays.tcl``, ``syn/budget_table.py``
     - the unit port rows of ``syn/orfs/budgets.tsv``
   * - ``make pnr-ports UNIT=<unit>``
     - the ORFS synthesis of one unit, then ``syn/orfs/ports.tcl``
     - ``ports.txt`` in the reports folder of ``build/pnr/<unit>``
   * - ``make pnr UNIT=<unit>``
     - ORFS on one unit with its macros, then ``syn/pnr_report.py``
     - ``build/pnr/<unit>``, ``pnr_row.txt`` in it
   * - ``make pnr-signoff UNIT=<unit>``
     - the corner report and ``syn/pnr_report.py`` on the routed unit
     - ``pnr_row.txt`` in ``build/pnr/<unit>``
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
every layout unit. It sets the 15.625 ns clock on ``i_clk``, drives every
input with ``sg13g2_buf_4`` and loads every output with 10 fF. Sign-off has
no timing exception, and the layout flow has one, the output hold margin
below. ``syn/orfs/port_budgets.tcl`` sets the port delays from the budget
table ``syn/orfs/budgets.tsv``, in fractions of the period after the clock
edge at the unit clock pins:

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Ports
     - Budget
     - Port delays
   * - block inputs of ``stn_top``
     - settle by 0.30 (``i_rst_n`` by 0.10), change from 0.05
     - 4.688 ns (1.563 ns) and 0.781 ns
   * - block outputs of ``stn_top``
     - settle by 0.70, held for 0.02
     - 4.688 ns and -0.313 ns
   * - unit inputs wired to block inputs
     - settle by 0.33 (``i_rst_n`` by 0.13), change from 0.03
     - 5.156 ns (2.031 ns) and 0.469 ns
   * - unit outputs wired to block outputs
     - settle by 0.67, held for 0.075
     - 5.156 ns and -1.172 ns
   * - other unit outputs
     - settle by the row of the port, held for 0.075
     - ``1 - row`` of the period and -1.172 ns
   * - other unit inputs
     - settle by the row of the port, change from 0.055
     - ``row`` of the period and 0.859 ns
   * - the engine strobes of ``i_acc`` of ``stn_sched``
     - change from -0.02
     - -0.313 ns (bits 6 to 29, which pass a top-level flop and AND gate)

The top-level clock tree must balance every unit clock pin, gated or not,
and every top-level flop to within 0.02 of the period (``skew``), which every
hold budget leaves free, and every net leaves 0.03 (``hop``) of its setup to
the top-level wiring and that skew.

An input of a unit between units may change 0.055 of the period (0.859 ns)
after the edge, which is about what the unit's own clock tree and the flow's
0.2 ns hold margin need at the fast corner (0.5 to 0.9 ns of insertion
delay), so the hold repair seldom pads an input cone. A driver holds its
outputs for 0.075 of the period instead, and meets that with delay cells on
its output paths, one chain for each port. A delay cell inside an input cone
is shared by the short paths of many input bits and lands on the long ones
too, which is how the layouts with inputs that assumed a change at 0.03 failed
setup. The hold repair also leaves 0.4 ns of setup slack on every path it
pads (``SETUP_SLACK_MARGIN``). The reset must settle by 0.10 of
the period at the block port (interface note, section "Ports"), because every
unit gates its valid and ready outputs with it, and those gated outputs start
several chains through units.

``stn_siso``, ``stn_ratedm`` and ``stn_enc`` sit behind
``sg13g2_lgcp_1`` clock gates in ``stn_top``. The top-level tree balances the
gate's insertion delay: a gated branch ends in the gate and one
``sg13g2_buf_16``, and an ungated branch carries as many ``sg13g2_buf_16`` as
match it at the slow corner. The two branches then differ by how their delays
track between the corners, which the table bounds by -0.005 and 0.005 of the
period (``gate_min``, ``gate_max``). The port delays of a gated unit are moved
to its own clock pin. An input's maximum delay drops by ``gate_min`` and its
minimum by ``gate_max``, and an output's maximum delay grows by ``gate_max``
and its minimum by ``gate_min``, so a path through a gated unit loses the
0.01 between the two.

``make budgets`` checks the table against the design:

* Yosys reads ``stn_top`` with the nine layout units as black boxes and maps
  the rest to generic gates (``syn/budgets.tcl``). ``syn/budgets.py`` follows
  every bit from a unit output, a block input or a top-level flop through the
  top-level gates to each unit input, block output, flop or clock-gate enable
  it reaches. It fails when a value arrives later than its receiver's row
  less ``hop``, counting 0.05 of the period for each top-level gate and for
  the clock-to-output of a top-level flop (``glue_max``), or when a driver
  holds its value for less than its receiver assumes plus ``skew``. A
  top-level flop or clock-gate enable has no row and takes its value by 0.95
  of the period (``glue_setup``).
* It flattens each unit and finds every input bit that reaches an output bit
  without a register, through an asynchronous RAM read among others, and
  fails when the unit's two rows leave such a path less than 2.0 ns
  (``through_min_ns``, after the gate spread of a gated unit). Each unit signs
  off its own paths between its rows, so the rows of a chain of such paths
  add up to one period across all the units it crosses.
* It fails when a unit, clock gate or top-level flop is clocked by anything
  but the block clock or, for a unit, a clock gate, and when the gated units
  are not the ones the table names.
* ``syn/budgets_gate.tcl`` times in OpenSTA the gated branch and chains of
  one to twelve ``sg13g2_buf_16``, each with 0.1 pF on its output and a
  0.5 ns clock slew at its input, picks the chain that matches the gated
  branch at the slow corner, and fails when the gated branch less that chain
  leaves the table's bounds at either corner. Three buffers match (0.505 ns
  against 0.514 ns), and the gated pin lies -0.030 to 0.034 ns from the
  ungated ones at the slow corner and -0.017 to 0.005 ns at the fast one,
  against 0.078 ns.

The check runs in ``make elab`` and before every ``make pnr``,
``make pnr-signoff`` and ``make pnr-ports``. The longest chains through units
run from the reset through the ready outputs of ``stn_dma`` and ``stn_sched``
to the decoded-bit stream of ``stn_stop``, and from the hard-decision write
strobe of ``stn_sched`` through the sign-stability look-ahead of
``stn_stop`` to the register in ``stn_sched`` that holds its answer for the
next allocation. That chain used to go on through ``stn_sched`` to the
buffer allocation of ``stn_stop``, which left the outputs at its head about
0.2 of the period to settle, too little for the delay cells of their hold
(scheduler note, section "Half-iteration sequence").

The rows of the unit ports between units are written by ``make
budget-table``, which ends with ``make budgets``. It runs the flow's synthesis
of every unit whose RTL is newer than its delays in ``build/budgets``, and
``syn/orfs/port_delays.tcl``, which records the delay of every path from a
register to an output, from an input to each output it reaches and from an
input to its slowest register and to its slowest SRAM macro input, with the
setup time of the register or macro, at the slow corner with an ideal clock. Then
``syn/budget_table.py`` finds for each port the earliest time its drivers and
the paths inside its unit allow and the latest time its receivers allow, with
1.7 ns of setup slack on every port path (``port_margin_ns``, less up to
16 ps where the rows are rounded to 0.001 of the period), 3.0 ns more on
every input path into an SRAM macro for the delay cells that meet the
macro's hold time (``macro_hold_ns``), 0.8 ns more on every path through a
unit (``through_hold_ns``), 0.5 ns more on every path from a register to an
output (``output_hold_ns``) and ``hop`` on every net, and gives the port the
middle of that window. A register, the clock tree and an output buffer hold
an output for about 1.0 ns at the fast corner, so most outputs take a delay
cell for the 0.075 of the period they must hold. A path through a unit needs delay cells of its own,
because its output must hold 0.02 of the period longer than its input is
assumed to, with the flow's 0.2 ns hold margin on top, which is one or two
``sg13g2_dlygate4sd3_1`` of about 0.65 ns each at the slow corner, less the
path's own delay. A bus whose bits come from several
units (``i_acc`` of ``stn_sched``) gets a row per source. The rows of
``stn_siso`` come from the middle engine that is laid out, so the tail input
of engine 3 (``i_tail``, registered in ``stn_siso_tail``) has a row that no
measured path backs. The table must be
written again after an RTL change that moves a port path, which ``make
pnr-ports`` shows, because it asks for 1.5 ns on every port path. A table
newer than a unit's ``1_synth.sdc`` sends the flow back to that step, since
the flow reads the table there only. The corner report after routing applies
the table as it is at that time, and ``make pnr-signoff UNIT=<unit>`` runs
that report again on a routed unit, so a layout is always judged by the
current table.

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

The block has 332,039 cells, far past the 40,000 cells above which the block
may be laid out unit by unit, so ``make pnr`` lays out one unit at a time.
``UNIT`` names the unit and ``NUM_CORES`` the threads of the flow.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``UNIT``
     - Laid out
   * - ``stn_siso``
     - one middle engine (``FIRST`` and ``LAST`` zero) with its ``stn_esd``, both add-compare-select loops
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

``stn_stop`` and ``stn_ratedm`` are above 40,000 cells. Both are laid out
whole, with the same settings as the other units.

One ``syn/orfs/config.mk`` and one ``syn/orfs/constraint.sdc`` serve every
unit, with a few settings for named units below. Every unit reads the whole
file list of ``stn_top``, and slang elaborates only the hierarchy below
``STN_TOP``, which the make target sets to ``UNIT``. The ports of a unit get
the delays of the budget table (section "Constraints"). The settings that
matter are:

* ``SYNTH_HDL_FRONTEND = slang`` and ``SYNTH_ARGS = -noabc``,
* ``CORNERS = slow fast``, so setup is repaired and reported at 1.08 V, 125 C
  and hold at 1.32 V, -40 C (the macros at -55 C),
* ``HOLD_SLACK_MARGIN = 0.2``, and ``SETUP_SLACK_MARGIN = 0.4``, below which
  the hold repair puts no delay cell on a path, because the repair with no
  setup margin filled input paths of ``stn_dma``, ``stn_stop`` and
  ``stn_ratedm`` to zero setup slack on the estimated wires and routing took
  them 0.2 to 1.0 ns below,
* every SRAM macro with a bit mask and the plain 64-word two-port macros
  offered through ``ADDITIONAL_LEFS``, ``ADDITIONAL_GDS`` and the three
  ``ADDITIONAL_*_LIBS``, of which only the instantiated ones are placed,
* 35% core utilization, a square core and a macro halo of 20 um, except
  ``stn_siso``, whose core is twice as wide as high (``CORE_ASPECT_RATIO =
  0.5``) so that all nine macros fit on its top and bottom edges, and
  ``stn_sched`` at 30%, which ended at 52% after its hold repairs and once
  stopped in the global route on congestion,
* filler cells without decap cells, because the decap cells break rule M1.b
  of the KLayout deck,
* ``SKIP_INCREMENTAL_REPAIR = 1`` for ``stn_siso`` and ``stn_llrmem``. Their
  runs stopped in the repair after global routing with GRT-0183 (heap
  underflow in the 3D maze router of OpenROAD), so these units keep the
  repair after clock-tree synthesis and are signed off after routing like
  the others,
* ``STN_OUTPUT_HOLD_MARGIN = 0.6``, which asks the hold repairs for 0.6 ns
  more hold on every path from a register to an output (a
  ``set_min_delay`` from every register to every output in
  ``syn/orfs/port_budgets.tcl``), and 0.9 ns for ``stn_stop``,
  ``stn_llrmem``, ``stn_dma``, ``stn_csr`` and ``stn_sched``, because with
  0.6 ns the first three still routed 0.06 to 0.12 ns short of hold on such
  paths. Paths from inputs to outputs keep the
  table's hold, because they have no clock. ``syn/orfs/corners.tcl`` removes
  the exception before sign-off and fails if any path delay exception is
  left. The estimated
  parasitics of both repairs put the clock of a unit's registers later than
  the routed parasitics do, at the fast corner 1.09 ns against 0.54 ns at an
  output register of ``stn_siso`` after clock-tree synthesis, so outputs left
  with 0.2 ns of hold slack routed with -0.38 ns, and outputs of ``stn_dma``
  and ``stn_sched`` with 0.12 and 0.06 ns after global routing routed with
  -0.41 and -0.24 ns,
* a hold uncertainty at the clock pins of every SRAM macro of ``stn_siso``
  (0.5 ns) and ``stn_csr`` (0.4 ns), set by ``STN_MACRO_HOLD_UNCERTAINTY``
  in ``syn/orfs/constraint.sdc``. The hold repairs then aim that much further
  past zero at the macro inputs alone. ``syn/orfs/corners.tcl`` removes it
  again, so sign-off on the routed parasitics asks for zero slack like every
  other endpoint (see "Hold at the macro inputs" below),
* ``CORE_MARGIN = 25`` for ``stn_dma``, ``stn_ratedm`` and ``stn_stop``,
  whose many pins left Metal3 spacing faults against the power ring at the
  default margin,
* no antenna repair after global routing for ``stn_csr``
  (``MAX_REPAIR_ANTENNAS_ITER_GRT`` empty), because that repair stopped in the
  router with GRT-0183 on its first run, so the unit repairs antennas after
  detailed routing only,
* ``POST_GLOBAL_PLACE_TCL`` set to ``syn/orfs/ties.tcl`` for every unit,
  which places each tie cell beside its load again after global placement.
  The flow places the tie cells before the macros, and global placement then
  moves them anywhere. In the routed ``stn_llrmem`` of the first run with the
  margins below, tie cells sat up to 2.5 mm from the macro pins they hold, and
  all 31 slew violations were on those wires. Run on that unit's global
  placement, the script leaves no tie cell more than 14 um from its load after
  legalization,
* ``MACRO_PLACEMENT_TCL`` set to ``syn/orfs/macro_edges.tcl`` for
  ``stn_siso``. Every signal pin of the SRAM macros is on one long edge, and
  the macro placer had stacked the three state-metric macros of this unit
  with their pin edges facing the 40 um channels between them, which the
  halos keep free of cells. The script puts every macro of the unit on the
  top or the bottom edge of the core, or in one row across its middle where
  the edges are full, each turned (``R0`` or ``MX``) so that its pin edge
  faces the open core. The macro placer then finds no macro left to place.
  On the square core of the earlier runs, the three state-metric macros and
  three boundary-metric macros sat on the edges, and two boundary-metric
  macros and the decided-state macro in the middle row. The wider core of
  the current setting leaves the middle row empty,
* ``SLEW_MARGIN = 30`` and ``CAP_MARGIN = 20`` for ``stn_llrmem``,
  ``stn_siso`` and ``stn_dma``, the units whose SRAM macro pins failed the slew
  or capacitance limit. A macro input allows 0.595 ns of slew at the slow corner and 0.38 ns
  at the fast one, against 2.5 ns for a cell input. ``repair_design`` meets
  these limits on estimated wires, and the routed wires of the earlier
  ``stn_llrmem`` layout still had 44 slew and 19 capacitance violations, so
  the repair aims 30% under the slew limit and 20% under the capacitance
  limit. The first routed run with these margins left one capacitance
  violation in ``stn_llrmem`` (0.07 pF on ``A_DOUT[6]`` of an extrinsic
  macro, against 0.064 pF), and the second layout of ``stn_siso`` the same
  on ``A_DOUT[7]`` of its decided-state macro, so both units aim 40% under
  the capacitance limit, and so does ``stn_dma``, whose routed read buffers
  had eight read-data outputs over the limit. ``stn_csr`` takes the same capacitance margin,
  without the slew margin, because its third layout had 0.08 pF on two
  read-data outputs of its ring macro. ``stn_siso`` and ``stn_llrmem``,
  without a repair after global routing, run ``repair_design`` again after
  the hold repair of clock-tree synthesis (``POST_CTS_TCL`` set to
  ``syn/orfs/post_cts.tcl``), because the hold repair does not check slew,
  and ``stn_siso`` routed two address inputs of a state-metric macro at
  0.66 ns, each driven by one of its delay cells. ``stn_llrmem`` still routed five enable and address
  inputs of word-1 and word-2 macros at up to 0.71 ns with these settings,
  so its repairs aim 50% under the slew limit.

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

Port paths are checked before a unit is laid out, with ``make pnr-ports
UNIT=<unit>``. It runs the flow's own synthesis of the unit in the unit's work
folder, then ``syn/orfs/ports.tcl`` times that netlist at the slow corner with
the constraint file and an ideal clock. The report (``ports.txt`` in the
reports folder, with the full paths in ``ports_paths.txt``) gives the worst
path from an input to a register, from a register to an output and from an
input to an output, and every endpoint whose worst path of these kinds has
less than 1.5 ns of setup slack (``PNR_PORT_MARGIN``). Macro pins count as
register pins. After layout, the clock tree delay adds to every path from a
register to an output, and the pins sit at the edge of the core, far from
much of the logic. The target therefore fails on any such path, and also when
the report cannot be made or is incomplete. A unit with a short port path
gets an RTL fix before its layout. ``make pnr`` in the same folder continues from this synthesis.

After the flow, ``syn/orfs/corners.tcl`` reads the routed design back with its
extracted parasitics and writes ``corners.txt`` in the reports folder: the
worst setup and hold slack at each corner, the slack of the two
add-compare-select loops where the unit has them, the signal nets without
wires, the violations left by the detailed router and the maximum slew and
capacitance violations. ``syn/pnr_report.py`` reads that file, the router's
``5_route_drc.rpt`` and the final metrics ``6_report.json`` and prints one
row of the table below. It fails when a report or one of its lines is
missing or a line cannot be parsed, and it fails ``make pnr`` when a slack is
negative, a net is unrouted, a router violation is left, or a pin is over its
maximum slew or a net over its maximum capacitance. The row stays in
``pnr_row.txt`` and the start and end times in ``pnr_time.txt`` of the unit's
work folder.

Results
-------

The synthesis and timing rows come from one ``make synth`` and one ``make
timing`` run on the current RTL and constraints. Synthesis ran with every unit at
once on an 8-core machine beside three layouts.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Result
     - Value
     - Measured by
   * - ``stn_top`` standard cells
     - 332,039
     - ``make synth``
   * - ``stn_top`` flip-flops
     - 63,203
     - ``make synth``
   * - ``stn_top`` SRAM macros
     - 100
     - ``make synth``
   * - ``stn_top`` area, cells and macros
     - 5.85 and 4.52 mm\ :sup:`2`
     - ``make synth``
   * - ``make synth`` wall time
     - 3.4 min
     - ``make synth``
   * - ``stn_top`` worst setup slack at the slow corner, before layout
     - 3.913 ns, no failing endpoint
     - ``make timing``
   * - ``stn_top`` forward and backward ACS loops
     - 8.861 and 8.479 ns
     - ``make timing``
   * - ``make timing`` wall time
     - 0.4 min
     - ``make timing``
   * - ``stn_top`` maximum slew and capacitance violations, before layout
     - 288 and 0
     - ``make timing``

The worst path of the block before layout ends at ``u_walk.active_r`` of
the rate-matching walk of ``stn_enc`` (3.91 ns). Next come
``u_walk.issued_r`` of the same walk of ``stn_enc`` (from 4.25 ns) and the address walk of ``stn_ratedm``
(``u_walk.col_count_r`` from 4.67 ns, ``u_walk.group_r`` from 4.90 ns and
``u_walk.geom_next_r`` from 4.92 ns).

All 288 slew violations are bit-mask inputs of the ``stn_llrmem`` macros,
each driven by one small cell before the layout flow buffers it. The engines
have none, because every input of their macros comes from a register of its
own memory.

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

The bit-mask net of a bank serves the word-1 macros of both LLR sets. The
layout rows below give the violations left after routing.

Layout results
--------------

The first table gives the worst setup slack in ns of each kind of port path,
from ``make pnr-ports UNIT=<unit>`` on the current RTL with the current budget
table, at the slow corner with an ideal clock. No unit has a port path under
1.5 ns.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - ``UNIT``
     - Input to register
     - Register to output
     - Input to output
     - Paths under 1.5 ns
   * - ``stn_siso``
     - 4.349
     - 4.540
     - none
     - 0
   * - ``stn_llrmem``
     - 4.575
     - 4.853
     - 2.588
     - 0
   * - ``stn_dma``
     - 3.501
     - 4.191
     - 2.979
     - 0
   * - ``stn_stop``
     - 4.191
     - 5.111
     - 2.499
     - 0
   * - ``stn_csr``
     - 5.142
     - 6.640
     - 5.558
     - 0
   * - ``stn_ratedm``
     - 3.688
     - 2.904
     - 2.500
     - 0
   * - ``stn_sched``
     - 2.154
     - 4.116
     - 2.492
     - 0
   * - ``stn_qpp``
     - 3.762
     - 3.791
     - none
     - 0
   * - ``stn_enc``
     - 5.041
     - 4.031
     - 2.497
     - 0

Layouts under the port budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row below is the output of ``syn/pnr_report.py`` at the end of ``make
pnr UNIT=<unit>``, at the commit given, signed off again by ``make
pnr-signoff`` against the budget table of the current tree where the run
was made under an older one. The commits between a row's commit and the
current tree change the settings of other units, the RTL of ``stn_sched``
and the rows of the table, never the RTL, settings or rows of ``stn_enc``,
whose run is the one of commit 1de3302. Slack is in ns, at 15.625 ns, after
routing with the extracted parasitics. Setup is the worst setup slack and
hold the worst hold slack at each corner. The slew and capacitance columns
count the pins over the library limits after routing.

.. list-table::
   :header-rows: 1
   :widths: 13 9 12 12 9 8 11 8 18

   * - ``UNIT``
     - Commit
     - Setup slow, fast
     - Hold slow, fast
     - Unrouted, DRC
     - Slew, cap
     - Cells, macros
     - Utilization
     - Result
   * - ``stn_siso``
     - ebd2ea5
     - 1.157, 3.223
     - 0.323, 0.145
     - 0, 0
     - 0, 0
     - 36,127, 9
     - 36%
     - pass, 1 h 1 min with two threads
   * - ``stn_llrmem``
     - dcf3a9f
     - 0.306, 2.238
     - 0.213, 0.034
     - 0, 0
     - 0, 0
     - 12,291, 56
     - 37%
     - pass, 1 h 0 min with two threads
   * - ``stn_dma``
     - dcf3a9f
     - 0.969, 2.663
     - 0.132, 0.028
     - 0, 0
     - 0, 0
     - 43,547, 4
     - 38%
     - pass, 1 h 11 min with three threads
   * - ``stn_stop``
     - ebd2ea5
     - 0.781, 2.131
     - 0.459, 0.189
     - 0, 0
     - 0, 0
     - 81,728, 0
     - 29%
     - pass, 1 h 59 min with three threads
   * - ``stn_csr``
     - dcf3a9f
     - 2.081, 4.693
     - 0.262, 0.145
     - 0, 0
     - 0, 0
     - 36,815, 1
     - 40%
     - pass, 1 h 12 min with three threads
   * - ``stn_ratedm``
     - ebd2ea5
     - 0.804, 2.051
     - 0.457, 0.083
     - 0, 0
     - 0, 0
     - 44,722, 0
     - 30%
     - pass, 1 h 14 min with two threads
   * - ``stn_sched``
     - d546c16
     - 0.351, 1.754
     - 0.462, 0.170
     - 0, 0
     - 0, 0
     - 34,659, 0
     - 45%
     - pass, 59 min with four threads
   * - ``stn_qpp``
     - ebd2ea5
     - 0.642, 2.610
     - 0.463, 0.029
     - 0, 0
     - 0, 0
     - 23,192, 0
     - 36%
     - pass, 1 h 8 min with three threads
   * - ``stn_enc``
     - 1de3302
     - 0.801, 2.053
     - 0.090, 0.059
     - 0, 0
     - 0, 0
     - 16,753, 3
     - 39%
     - pass, 38 min with two threads

Every unit passes. The thinnest margins are hold at the fast corner:

* ``stn_dma`` keeps 0.028 ns on the path from ``i_rst_n`` to
  ``o_wr_ready[1]``, a path from an input to an output that the output hold
  margin does not cover, so its repair aimed at the flow's 0.2 ns alone.
* ``stn_qpp`` keeps 0.029 ns on ``o_fwd_row[9]`` and ``stn_llrmem``
  0.034 ns on ``o_acc_extr_wr[4]``, both paths from a register to an
  output. In ``stn_llrmem`` the launching clock sat
  1.29 ns after the edge in the estimate of the hold repair after clock-tree
  synthesis and 0.56 ns after routing, and the path itself took 1.00 ns
  against 0.65 ns, a gap of 1.08 ns that the 0.9 ns output margin and the
  flow's 0.2 ns hold margin just cover. The setup slack of that port (0.54 ns
  in the estimate) leaves no room for a larger margin.

A project parasitics file whose clock wires match the routed ones would
take the place of the output hold margin. We have not built one.

The pass rule does not count antenna violations. The final antenna check
after detailed routing finds one net in ``stn_csr`` and one in
``stn_llrmem`` (``drt_antennas.log``), left after the last of the five repair
rounds that the flow allows, and none in ``stn_dma``, ``stn_stop``,
``stn_siso``, ``stn_ratedm``, ``stn_sched`` and ``stn_qpp``. The report of
the ``stn_enc`` run was not read again.

Runs under the budgets that did not pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs are the record of how the budgets and settings above were
reached. None of them counts as sign-off.

* Table of commit 80b6b56 (inputs assumed to change 0.02 of the period
  after the edge, outputs held 0.02): ``stn_dma`` failed setup by 0.437 ns
  on a path from ``i_rd_cmd_bytes[17]``, and ``stn_llrmem`` by 0.687 ns on a
  path from ``i_ld1_valid[3]`` to a word-1 macro, both filled with delay cells
  of the hold repair.
* Table of commit 1be4ef1 (0.03 and 0.05, a gated clock pin 0.00 to 0.06 of
  the period late): ``stn_dma`` -0.202 ns setup and -0.033 ns hold,
  ``stn_stop`` -0.529 ns setup and ``stn_ratedm`` -0.968 ns setup and
  -0.532 ns hold. The worst setup paths started at input ports and carried
  12, 9 and 12 delay cells, placed inside input cones that short and long
  paths share. The hold failure of ``stn_ratedm`` was its path from
  ``i_llr_done`` to ``o_llr_abort``, charged with the whole 0.06 of the gate
  range.
* The first runs with inputs at 0.055 and outputs held 0.075 (commits
  a858d5c to d3ed029): ``stn_llrmem`` missed setup by 0.61 ns after clock-tree
  synthesis on ``o_hold_overflow``, whose row of 0.143 was shorter than the
  unit's 2.02 ns clock tree, because that flag started the path through
  ``stn_sched``, ``stn_stop`` and back. The fault register of ``stn_sched``
  and the room for hold delay cells on paths through units and from
  registers to outputs came from these runs. ``stn_siso`` routed with
  -0.375 ns of hold on 172 outputs and two slew faults at macro address
  pins, ``stn_sched`` with -0.241 ns of hold on ``o_stop_hi_h``, and
  ``stn_dma`` (commit 3f87889) with -0.411 ns on ``o_rd_data``. Those
  outputs had passed the estimate of the last hold repair, which put the
  clock 0.55 to 0.6 ns later than routing did. ``stn_llrmem`` stopped in
  its repair after global routing with GRT-0183.
* With the output hold margin on every output (commit db61e0f),
  ``stn_ratedm`` routed with -0.222 ns of hold on ``o_llr_abort`` and
  ``stn_dma`` with -0.116 ns on ``o_wr_ready[2]`` and one capacitance
  violation (0.07 pF on a read-data output of a read-buffer macro, against
  0.064 pF). Both outputs also have paths from inputs, which the margin had
  asked for 0.6 ns of delay they could not take, so the repair left the
  register paths of those outputs short as well. The margin is now a
  minimum delay from the registers alone.
* With the output hold margin of 0.6 ns as a minimum delay from the
  registers (commit 1de3302), ``stn_stop`` routed with -0.058 ns of hold on
  ``o_acc_hard_wr[3]``, ``stn_llrmem`` with -0.061 ns on
  ``o_acc_extr_wr[4]`` and five slew faults of up to 0.71 ns at enable and
  address inputs of word-1 and word-2 macros, and ``stn_sched`` with
  -0.387 ns on ``o_stop_hi_h[0]`` and the other outputs at the head of the
  chain through ``stn_stop`` and back, whose rows asked them to settle by
  about 0.2 of the period. The margin of 0.9 ns, the slew margin of
  ``stn_llrmem`` and the register for the answer of ``stn_stop`` in
  ``stn_sched`` came from these runs.
* ``stn_sched`` at commit ebd2ea5, with that register, routed with
  -0.122 ns of hold on ``o_stop_hi_done``, its one failing endpoint. The
  output also had a path from ``i_llr_wr_idle``, which left the repair no
  setup room for the delay cells of its register path, and the launching
  clock sat 0.35 ns after the edge after routing, against 0.60 ns in the
  estimate of the repair after global routing. The register for the idle
  flag came from this run.
* ``stn_sched`` at commit ebab3b6, at 35% core utilization, stopped in the
  global route after the repair of setup and hold with GRT-0232
  (congestion).

Earlier layouts
~~~~~~~~~~~~~~~

The rows below were signed off with 30% of the period on each side of every
unit port, which did not meet on the nets between units, so they no longer
count as sign-off. They are kept as the record of those runs. The row of
``stn_stop`` is on the RTL of release 1.0, the rows of ``stn_llrmem`` and
``stn_qpp`` are on RTL whose read-port registers were renamed since, the row
of ``stn_sched`` is on RTL before its fault register, and the other rows are
on the current RTL (section "Layouts after release 1.0").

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
     - 4.412, 8.552
     - 0.312, 0.145
     - 0, 0
     - 0, 0
     - 35,506, 9
     - 36%
     - pass, third run of the final RTL (see below)
   * - ``stn_llrmem``
     - 1.300, 4.197
     - 0.275, 0.133
     - 0, 0
     - 0, 0
     - 11,297, 56
     - 36%
     - pass, second run (see below)
   * - ``stn_dma``
     - 2.592, 4.777
     - 0.220, 0.079
     - 0, 0
     - 1, 8
     - 41,917, 4
     - 37%
     - fail, current RTL (section "Layouts after release 1.0")
   * - ``stn_stop``
     - 1.967, 4.518
     - 0.455, 0.188
     - 0, 0
     - 0, 0
     - 80,966, 0
     - 29%
     - pass (see below)
   * - ``stn_csr``
     - 3.779, 5.252
     - 0.465, 0.194
     - 0, 0
     - 0, 0
     - 34,606, 1
     - 38%
     - pass, fifth run, current RTL (see below)
   * - ``stn_ratedm``
     - 2.339, 5.017
     - 0.449, 0.187
     - 0, 0
     - 0, 0
     - 43,294, 0
     - 30%
     - pass, current RTL (section "Layouts after release 1.0")
   * - ``stn_sched``
     - 2.580, 4.825
     - 0.397, 0.189
     - 0, 0
     - 0, 0
     - 27,364, 0
     - 39%
     - pass, current RTL (see below)
   * - ``stn_qpp``
     - 2.533, 7.729
     - 0.423, 0.164
     - 0, 0
     - 0, 0
     - 23,289, 0
     - 35%
     - pass
   * - ``stn_enc``
     - 3.056, 5.275
     - 0.109, 0.046
     - 0, 0
     - 0, 0
     - 15,319, 3
     - 37%
     - pass

``stn_sched`` passes, with no slew or capacitance violation left, in 2 h 50
min with three threads. It has no cell padding. The global route had no
overflow, and its antenna repair inserted 90 jumpers and 14 diodes (78
violations, then 8, 6 and none). The detailed router reached zero violations
in seven iterations (17,519, 8,299, 7,414, 1,042, 114, 2, 0). One round of
antenna repair then put 7 diodes on 6 violations, and the router cleared the
repaired routes in four more iterations (149, 21, 19, 0). The run started
before the tie-cell script was added.

``stn_enc`` passes, with no slew or capacitance violation left, in 2 h 6 min
with two threads after the synthesis of ``make pnr-ports``. It has no cell
padding. The detailed router reached zero violations in 24 iterations
(7,810, 3,064, 2,532, 220, then 25 for sixteen iterations, 4, 4, 3, 0). The
antenna repair then fixed 10 nets, and the router cleared the 86 violations
of the repaired routes in 23 more iterations.

``stn_siso`` passes, with no slew or capacitance violation left, in its
third layout of the final RTL, 1 h 31 min with three threads from its own
synthesis. All nine macros sit on the top and bottom edges of the wider core,
and the hold repair aims past zero at the macro inputs alone (the macro hold
uncertainty of the settings above). The add-compare-select loops have 6.924
ns (forward) and 6.089 ns (backward) of setup slack at the slow corner. The
hold repair after clock-tree synthesis inserted 2,047 delay cells for 1,501
endpoints and ended at 0.200 ns. The global route had no overflow, and its
antenna repair inserted 224 jumpers and 62 diodes (244 violations, then 43,
5, 2 and none). The detailed router reached zero violations in seven
iterations (16,484, 4,343, 3,440, 79, 1, 1, 0). Two rounds of antenna repair
followed, with 55 diodes on 42 violations and 3 diodes on 2, and the router
cleared the repaired routes each time (536, 51, 50, 0, then 17, 0).

Hold at the macro inputs
~~~~~~~~~~~~~~~~~~~~~~~~

The second layout of the final RTL lost 0.46 ns of hold slack at a macro
input between the estimate of its last hold repair and the routed design.
Its build folder did not survive, so that path could not be read again.
We read the same kind of path in the third run instead, with
``syn/orfs/macro_hold.tcl`` on the design after clock-tree synthesis
(placement parasitics) and after routing (extracted parasitics), both
without the macro hold uncertainty. The worst macro input of the routed
design is ``A_DIN[2]`` of a state-metric macro on the bottom edge, driven by
``alpha_wdata_r[34]`` through two delay cells and a buffer.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Slow corner, ns
     - After clock tree
     - Routed
     - Change
   * - Launch clock at the register
     - 1.87
     - 1.18
     - -0.69
   * - Data path, register to macro pin
     - 1.92
     - 1.73
     - -0.19
   * - Capture clock at the macro
     - 1.60
     - 1.10
     - -0.50
   * - Macro hold time
     - 0.60
     - 0.77
     - +0.17
   * - Hold slack
     - 1.59
     - 1.04
     - -0.55

The fast corner of the same pin went from 0.815 to 0.485 ns. The loss has
three parts of about equal size. The placement estimate overstates the wire
load (0.06 pF on the last delay cell, 0.03 pF routed) and so the delay of
the data path, which the repair counts towards hold. It overstates the clock
wires of the register side more than those of the macro side, so the launch
clock lost 0.19 ns more than the capture clock. The routed slews are
sharper (0.30 against 0.50 ns at the data pin, 0.12 against 0.20 ns at the
clock pin), and the macro's hold time grows with them by 0.17 ns. The
address pins of the same macro lost 0.27 ns (``B_ADDR[1]``) and 0.46 ns
(``A_ADDR[0]``) at the slow corner. A repair that meets 0.2 ns on estimated
wires therefore leaves macro inputs short after routing, while ordinary
flop inputs, with hold times near zero and little slew dependence, keep
their margin. The hold uncertainty of 0.5 ns at the macro clock pins covers
that loss on the macro inputs without delay cells elsewhere.

The second layout, with the macros on the core edges of the square core, routed clean but failed on one hold path, two slew
violations and one capacitance violation. The
add-compare-select loops have 5.405 ns (forward) and 5.575 ns (backward) of
setup slack at the slow corner. The run took 3 h 30 min with three threads
after the synthesis of ``make pnr-ports``, with the tie-cell script, while
other checks kept the machine loaded. The global route had no overflow, and
its antenna repair inserted 313 jumpers and 60 diodes (284 violations, then
36, 19, 9, 11, 4, 1, 1 and none). The detailed router reached zero
violations in five iterations (20,382, 6,408, 4,991, 317, 0). Three rounds
of antenna repair followed, with 80 diodes on 55 violations, 4 diodes on 4
nets and one diode on one net, and the router cleared the repaired routes
each time (795, 137, 130, 0, then 49, 6, 3, 0, then 11, 3, 0).

* The hold violation is ``B_ADDR[1]`` of the state-metric macro on the top
  edge at the left, -0.064 ns at the slow corner, the only failing hold
  endpoint. The path runs from ``alpha_raddr_r[1]`` through one
  ``sg13g2_buf_4`` of the repair after placement, against a macro hold time
  of 0.72 ns. The hold repair after clock-tree synthesis put no delay cell
  on it, and no repair runs on the routed wires of this unit.
* Both slew violations are inputs of the decided-state macro in the middle
  row, ``A_ADDR[8]`` (0.69 ns against 0.60 ns, driven by a delay cell of the
  hold repair 313 um away) and ``A_DIN[6]`` (0.61 ns, a ``sg13g2_buf_2`` of
  the repair after placement 430 um away).
* The capacitance violation is ``A_DOUT[7]`` of the same macro, 0.07 pF
  against 0.064 pF, on a wire to one load 304 um away.

The state-metric macros, whose pins had 30 of the 32 slew violations of the
stacked placement, have none. Their median driver sits 20 um from the pin.
The address and enable nets shared by the three macros still run up to
780 um, because one register drives all three at three corners of the core.

The earlier layout of the final RTL, with the macros placed by the macro
placer, routed clean and met setup
and hold at both corners (3.017 and 8.964 ns of setup slack, 0.456 and 0.212
ns of hold slack, 39,189 cells), with the add-compare-select loops at 5.673 ns
(forward) and 5.599 ns (backward) of setup slack at the slow corner. It failed
on 32 slew violations and 2 capacitance violations. The run took 2 h 16 min
with three threads after the synthesis of ``make pnr-ports``, before the
tie-cell script was added. The global route had no overflow, and its antenna
repair inserted 192 jumpers and 54 diodes (184 violations, then 25, 5, 2, 1
and none). The detailed router reached zero violations in five iterations
(17,202, 4,867, 3,734, 118, 0). Two rounds of antenna repair followed, with
77 diodes on 50 violations and 6 diodes on 4 nets, and the router cleared
the repaired routes each time (727, 47, 39, 0 and 54, 6, 3, 0).

* 30 slew violations are at address, enable and data inputs of two of the
  three state-metric macros (``u_alpha_ram``), worst 2.14 ns against the
  0.595 ns limit of the slow corner on ``B_ADDR[1]``, and two at address
  inputs of one boundary-metric macro.
* The capacitance violations are ``B_DOUT[17]`` of a state-metric macro
  (0.10 pF, three loads up to 300 um away) and ``A_DOUT[4]`` of a
  boundary-metric macro (0.07 pF, one load), against 0.064 pF.

The three state-metric macros are stacked at the edge of the core with 40 um
between them, and the pins of two of them face those channels, which the
macro halos keep free of cells. The cells that drive the violating pins
therefore sit 50 to 540 um away. 15 of the 32 pins are driven by delay cells
(``sg13g2_dlygate4sd3_1``) of the hold repair after clock-tree synthesis,
which inserted 5,570 of them with the margin of 0.4 ns, and the other 17 by
buffers of the repair after placement. All are sized on estimated wires, and
the unit skips the repair after global routing, so nothing is repaired on
the routed wires. The registers at the macro pins cannot sit beside pins
inside the channels either. The edge placement above was run for this.

The layout of the RTL before the registered memory ports, with a hold
margin of 0.2 ns, gave 4.536 and 8.825 ns of setup slack, -0.089 and -0.035
ns of hold slack, no unrouted net or router violation, 17 slew and 29
capacitance violations, 34,228 cells and 36% utilization. It failed on three
counts:

* hold at data inputs of the state-metric macros (``u_alpha_ram``, among
  them ``A_DIN[15]`` and ``A_DIN[7]``), worst -0.089 ns at the slow corner and
  -0.035 ns at the fast one, on paths of two cells from ``u_fwd.o_end_alpha``,
* 17 slew violations at address, enable and data inputs of the state-metric
  and boundary-metric macros, worst 1.03 ns against the 0.595 ns limit on
  ``A_ADDR[0]`` of the three state-metric macros,
* 29 capacitance violations at the read-data outputs (``B_DOUT``) of two
  state-metric macros, up to 0.167 pF against the 0.064 pF limit of the macro
  output, each a long wire to a single cell.

Every violating net is driven by a buffer of the repair after placement, sized
on estimated wires. ``stn_siso`` skips the repair after global routing
(``SKIP_INCREMENTAL_REPAIR``), so neither slew, capacitance nor hold is
repaired again on routed wires, and the slew and capacitance margins of the
placement repair were not enough. A second run from the same clock tree, with
the repair after global routing turned back on, stopped inside that repair
with GRT-0183 (heap underflow in the 3D maze router), the fault for which it
was turned off. The fix is therefore in the RTL, with a register at each
state-metric macro group on its read data and on the address, enable and
data inputs of both RAMs, so that every macro pin is driven over a short wire.

That run took 2 h 53 min with three threads after the synthesis of
``make pnr-ports``. The detailed router needed eight iterations (18,240,
6,029, 4,625, 269, 3, 1, 1, 0), then three rounds of antenna repair (44, 4 and
1 nets) that each left no violation.

``stn_stop`` passes, with no slew or capacitance violation left. Its third
run (``make pnr UNIT=stn_stop``, three threads) went from its own synthesis
to the global route in 1 h 21 min. The global route had no overflow, and its
antenna repair inserted 402 jumpers and 47 diodes (302 violations, then 19,
13 and none). The run was resumed from that global route with three threads
and ended 4 h 33 min later. The detailed router reached zero violations in
six iterations (37,809, 10,443, 8,395, 419, 2, 0), and four rounds of
antenna repair put 178 diodes on 80 violations, 13 on 9, 2 on 2 and 1 on 1,
each cleared by the router. The unit is laid out whole, at 80,966 cells. The
two earlier runs on the current RTL did not finish.

``stn_llrmem`` passes, with no slew or capacitance violation left, in 1 h 17
min with three threads. This is its second run on the current RTL, the first
with ``syn/orfs/ties.tcl`` and the capacitance margin of 40%. After global
placement every tie cell sat within 30 um of its load (7 um in the median).
The global route had no overflow with the 40 um halo, and its antenna repair
inserted 349 jumpers and 40 diodes (340 violations, then 30, 6 and none). The
detailed router reached zero violations in eight iterations (6,036, 1,448,
1,014, 28, 3, 2, 2, 0). Five rounds of antenna repair followed, the last
allowed by the flow, with 86 diodes on 58 violations, 5 diodes on 5 nets and
then one diode on the same single net three times. The router cleared the
repaired routes each time (752, 65, 32, 0, then 65, 7, 5, 0, then 1, 0 three
times), and the final antenna check found no violation.

The first run routed clean and met setup and hold at both corners, with
1.193 and 4.159 ns of setup slack and 0.256 and 0.122 ns of hold slack, but
failed on 31 slew violations and one capacitance violation (10,886 cells).
It took 1 h 37 min with two threads, with the slew and capacitance margins
and before the tie-cell script. The global route had no overflow. The antenna repair after
global routing inserted 407 jumpers and 82 diodes (429 violations, then 64,
6 and none). The detailed router reached zero violations in five iterations
(7,932, 1,908, 1,292, 71, 0). Two rounds of antenna repair followed, with 122
diodes on 78 violations and 6 diodes on 6 nets, and the router cleared the
repaired routes each time (1,498, 155, 99, 0 and 88, 11, 8, 0).

* Every slew violation is on a net from a tie cell (``sg13g2_tielo``) to a
  constant input of a word-1 macro of bank 0 of set 0 (three macros) or of
  bank 1 of set 1 (one macro). The pins are BIST inputs, the constant data bits
  ``A_DIN[13]`` and ``A_DIN[14]`` and the bit mask ``A_BM[12]``, worst 0.76 ns
  against the 0.38 ns limit of the fast corner. The flow places a tie cell
  beside its load before the macros are placed. Global placement then keeps
  every cell out of the macro halos, which are soft blockages of zero
  density, and the macro array is packed at halo spacing, so the tie cells
  of pins on facing macro edges landed far from them. Those of the violating
  pins sat 1.1 to 2.5 mm away. The repair after placement buffered the
  signal nets of the same macros, but a tie cell drives its wire alone.
* The capacitance violation is ``A_DOUT[6]`` of an extrinsic macro, 0.070 pF
  against the 0.064 pF limit of a macro output, on a long wire to one load.

``syn/orfs/ties.tcl`` and the capacitance margin of 40% (see the settings
above) were added for these two, and the second run passes with them.
``stn_qpp`` passes, with no slew or capacitance violation left. Its
synthesis, placement, clock tree and global route took 25 min with two
threads in an earlier run, and ``make pnr UNIT=stn_qpp`` went on from that
global route with three threads for 2 h 37 min to the end, with the tie-cell
script. The global route had no overflow, and its antenna repair inserted
114 jumpers and 4 diodes (103 violations, then 3 and none). The detailed
router reached zero violations in eight iterations (20,009, 11,017, 10,139,
898, 30, 2, 2, 0), about one violation for every two of its 23,229 nets after
the first. One round of antenna repair then put 19 diodes on 14 violations,
the router cleared the repaired routes in four iterations (361, 56, 28, 0),
and the final antenna check found no violation.

``stn_csr`` passes, with no slew or capacitance violation left, in its
fourth run, the first with the capacitance margin of 40%. The run took 1 h
26 min with four threads from its own synthesis, on a netlist in which
``VERSION`` reads 0x00010000 instead of the 0x00000009 of this revision, the
only difference in its RTL, as in the third run. The hold repair after
clock-tree synthesis, with the hold uncertainty of 0.4 ns at the macro clock
pins, inserted 733 delay cells for 5,979 endpoints, and the one after global
routing 29 for 52. The global route had no overflow, and by the unit's
setting no antenna repair ran on it.

* Every read-data output of the ring macro drives one or two buffers that
  the repair after placement inserted. The routed ``A_DOUT`` nets carry
  0.007 to 0.038 pF (worst ``A_DOUT[3]``), and ``A_DOUT[16]`` and
  ``A_DOUT[15]``, the two violations of the third run, 0.016 and 0.024 pF,
  against the 0.064 pF limit of a macro output.
* The report of ``syn/orfs/macro_hold.tcl`` on the routed design, without
  the uncertainty, gives the write-data inputs (``A_DIN``) at least 0.49 ns
  of hold slack at the slow corner and 0.27 ns at the fast one. The worst
  macro input is ``A_ADDR[6]``, with 0.46 and 0.21 ns.

The detailed router reached zero violations in 26 iterations (13,993, 2,811,
2,351, 69, 13, 13, then 12 for sixteen iterations, 1, 1, 1, 0). Two rounds of
antenna repair followed, with 337 diodes on 269 violations and 14 diodes on 8
nets, and the router cleared the repaired routes each time (1,912, 223, 158,
then 7 for seven iterations and 8 for nine, 1, 1, 1, 0, then 75, 8, 3, 0).
The 7 and 8 were Metal3 shorts and spacing faults between east-edge pins
(``i_cmpl``) and the VDD ring, the pattern that held ``stn_dma`` (below).
The final antenna check found no violation.

The third run routed clean and met setup and hold at both corners (4.393
and 5.499 ns of setup slack, 0.380 and 0.182 ns of hold slack, 34,570 cells,
38% utilization), but failed on two capacitance violations at read-data
outputs of the ring macro, ``A_DOUT[16]`` (0.08 pF) and ``A_DOUT[15]`` (0.07
pF), each with one load about 340 um away. It had no capacitance margin. The
run took 1 h 44 min with three threads, on the same RTL as the fourth. The
hold repair after clock-tree synthesis inserted 742 delay cells for 6,009
endpoints (678 in the first layout), and the one after global routing 22.
The worst macro input had 0.86 ns of hold slack at the slow corner and 0.60
ns at the fast one after clock-tree synthesis (placement parasitics, without
the uncertainty), and 0.38 and 0.18 ns after routing, so routing took about
0.45 ns from these paths, as in ``stn_siso``. The detailed router reached
zero violations in 24 iterations (13,564, 2,829, 2,043, 63, then 12 for
sixteen iterations, 1, 1, 1, 0). The 12 were the Metal3 spacing faults
between east-edge pins and the VDD ring, here at 0.415 um from the ring's via
stacks. Four rounds of antenna repair followed, with 357 diodes on 286
violations, 11 on 11, 2 on 2 and 1 on 1, and the router cleared the repaired
routes each time.

The first layout routes clean with no slew or capacitance violation but fails on
hold at the slow corner. It took 2 h 35 min with two
threads from its own synthesis, with the hold margin of 0.2 ns. The global
route had no overflow, and by the unit's setting no antenna repair ran on it.
The detailed router reached zero violations in seven iterations (13,520,
2,812, 2,059, 45, 1, 1, 0). Two rounds of antenna repair followed, with 345
diodes on 276 violations and 10 diodes on 9, and the router cleared the
repaired routes each time (2,005, 259, 159, 0, then 115, 9, 4, 1, 1, 0). The
final antenna check found no violation.

* 26 hold endpoints fail at the slow corner, all of them write-data inputs
  (``A_DIN``) of the ring macro (``RM_IHPSG13_1P_256x32_c2_bm_bist``), worst
  -0.061 ns on ``A_DIN[26]`` and least -0.020 ns. No port path and no other
  pin fails. At the fast corner the same pins hold with 0.016 ns and more.
* Each path runs from a write-data register of the AXI4-Lite port
  (``u_axil.o_wr_data``) through one delay cell (``sg13g2_dlygate4sd3_1``) of
  the hold repair after clock-tree synthesis to the macro pin. The macro's
  hold time there is 0.83 ns at the slow corner, and its clock arrives
  0.12 ns after that of the register.
* The hold repairs met their margin on the estimated wires. The one after
  clock-tree synthesis inserted 678 delay cells for 6,256 endpoints under
  0.2 ns, and the one after global routing 39 for 71, and both ended with
  0.201 ns of worst hold slack, so routing took at least 0.26 ns from these
  paths against the estimate.

A second attempt from the same placement, with the hold repair aiming 0.4 ns
past zero for this unit (``HOLD_SLACK_MARGIN = 0.4``), stopped in clock-tree
synthesis. Its hold repair found 8,112 endpoints under the margin, inserted
6,726 delay cells (13.3% more cell area) and ended with RSZ-0060 (maximum
buffer count reached), with 0.115 ns left on a register of the completion
store. That setting was taken out of ``syn/orfs/config.mk`` again, so
the unit kept the margin of 0.2 ns of the first attempt.

``stn_ratedm`` passes, with no slew or capacitance violation left, in its
third run on the current RTL, the first with the core margin of 25 um.
``make pnr UNIT=stn_ratedm`` went from its own synthesis to the global route
in 34 min with two threads. The hold repair after clock-tree synthesis
inserted 1,126 delay cells for 1,006 endpoints, and the one after global
routing 6 for 16. The global route had no overflow, and its antenna repair
inserted 139 jumpers and 1 diode (126 violations, then 1, 1 and none). The
detailed router of that run was stopped in its fourth iteration, after
19,885, 5,605 and 4,552 violations, and its folder was kept. The run was
resumed from the global route with four
threads, so the detailed router started over, and ended 1 h 22 min later.
The detailed router repeated the same three iterations and reached zero
violations in six (19,885, 5,605, 4,552, 269, 2, 0). Two rounds of antenna
repair followed, with 36 diodes on 26 violations and 2 diodes on 2, and the
router cleared the repaired routes each time (358, 56, 48, 0, then 20, 2,
0). The final antenna check found no violation.

The first run (two threads, from its own synthesis) reached the detailed
router in 57 min, and a second run of the same RTL reached it again, both
stopped there. 55 of the 299 pins on the east edge of the second run's
placement sat in line with a VDD rail, 0.29 um from the end of the rail's
via stack in the outer power ring, the pattern that held ``stn_dma``
(below), so that run was started over with the wider core margin.

``stn_dma`` had not been laid out on the current RTL before this round. Its
first run stopped in the detailed router with 50 violations left for
twelve iterations, all of them Metal3 spacing faults between a pin on the
east edge and the VDD ring (the router had gone 24,084, 3,802, 2,632, 129,
then 50). The outer power ring ends 1 um inside the die edge and carries a
via stack at every Metal1 rail, and a Metal3 pin that lies in line with a
rail has no room to leave the edge. The unit has 991 ports, so dozens of
pins land on rail rows. ``stn_dma`` and ``stn_ratedm`` therefore leave 25 um
between the core and the die edge (``CORE_MARGIN``).

The second run of ``stn_dma``, with that margin and three threads, started
from its own synthesis (101,860 instances at the floorplan). The detailed
router reached zero violations in seven iterations (24,318, 3,610, 2,210,
71, 2, 2, 0). Two rounds of antenna repair followed, with 104 diodes and
then 16 diodes on 6 nets, and the router cleared the repaired routes each
time (802, 142, 86, 0, then 129, 19, 14, 0). The run passes, with no slew or
capacitance violation, in 2 h 27 min with three threads from its own
synthesis, laid out whole.

Before layout, ``make timing`` finds 288 slew violations, all at the
bit-mask inputs (``A_BM``) of ``stn_llrmem``. The 86 at the address inputs of
the engine macros are gone with the registered memory ports.

Layouts run at most three at a time with eight threads in all, at ``nice -n
5``, on an 8-core machine with 24 GB that the simulations and proofs of the
other checks share, so the wall times are long.

RTL changes after the layouts
-----------------------------

After the layouts had run, the RTL changed in two ways. Assertions and cover
statements were added at the ends of ``stn_top``, ``stn_enc``,
``stn_stop``, ``stn_stop_packer`` and ``stn_clkgate``, inside ``ifndef
SYNTHESIS``, and each file preprocessed with ``SYNTHESIS`` defined is
unchanged. Fixed literal widths and counts in the bodies of ``stn_ratedm``,
``stn_esd``, ``stn_enc``, ``stn_llrmem`` and the packages were replaced by
named constants of the same values. We proved each unit whose own text
changed, in its final text, equivalent to its laid-out RTL with Yosys (``read_slang -DSYNTHESIS``, ``proc``,
``flatten``, memories mapped to flip-flops, macros cut, then ``equiv_make``,
``equiv_simple``, ``equiv_induct -seq 2`` and ``equiv_status -assert``).
The proof scripts are not part of the repository.

=============== =========================== ========
unit            proved equivalence cells    run time
=============== =========================== ========
``stn_llrmem``  13,304 of 13,304            19 s
``stn_esd``     7,534 of 7,534              215 s
``stn_enc``     8,074 of 8,074              160 s
``stn_ratedm``  24,553 of 24,553            2,416 s
=============== =========================== ========

The package change of the address and tag fields also reaches ``stn_dma``,
``stn_stop``, ``stn_csr``, ``stn_sched`` and ``stn_qpp``. For these, the
netlists written without attributes before and after the change are
identical text, which is a comparison and not a proof. The same edits in the
bodies of ``stn_csr``, ``stn_sched`` and ``stn_top`` were not kept, because
their proofs did not finish (``stn_csr`` stopped in ``equiv_induct`` after
24 minutes, ``stn_sched`` in ``equiv_simple`` after 32). Two lines that rows
of the mutant table mutate (M33 in ``stn_esd`` and M36 in ``stn_enc``) keep
their literals, so that the rows still find their old text. The remaining
changes are comments and line wraps. The runs shared the machine with
``.ci/run``, and ``stn_enc`` takes its one-lane ``stn_qpp`` with it.

Layouts after release 1.0
-------------------------

Since release 1.0, ``stn_dma``, ``stn_ratedm``, ``stn_sched``, ``stn_csr``
and ``stn_stop`` have changed in their logic (README, section "Release"). The
read-port registers of ``stn_llrmem`` and ``stn_qpp`` were only renamed, and
we proved each unit equivalent to its earlier text with the Yosys flow of the
section above, with the macros of ``stn_llrmem`` cut and its small RAMs
mapped to flip-flops (7,255 of 7,255 cells in 11 s), and ``stn_qpp`` with
four lanes and with one (2,880 and 1,115 cells).

``stn_csr`` passes on the current RTL in its fifth run, 1 h 36 min with three
threads from its own synthesis, with 3.779 and 5.252 ns of setup slack and
0.465 and 0.194 ns of hold slack at the slow and fast corners. The hold
repair after clock-tree synthesis inserted 722 buffers and the one after
global routing 33. The global route had no overflow. The detailed router
reached zero violations in 24 iterations (12,982, 2,543, 1,892, 35, then 9
for sixteen iterations, 3, 3, 3, 0), and three rounds of antenna repair put
328 diodes on 279 violations, 11 on 11 and 3 on 2, each cleared by the
router.

``stn_sched`` passes on the current RTL, 1 h 54 min with three threads from
its own synthesis, with 2.580 and 4.825 ns of setup slack and 0.397 and
0.189 ns of hold slack. The hold repair after clock-tree synthesis inserted
638 buffers. The global route had no overflow, and its antenna repair
inserted 116 jumpers and 18 diodes (113 violations, then 9, 2 and none). The
detailed router reached zero violations in 25 iterations (18,497, 8,750,
8,276, 937, 113, then 37 or 38 for fifteen iterations, 2, 2, 2, 0), and one
round of antenna repair put 23 diodes on 11 violations, which the router
cleared.

Earlier runs of ``stn_stop`` and ``stn_dma`` on the current RTL did not
finish. We started ``make pnr`` again for ``stn_dma`` (three threads),
``stn_ratedm`` (three threads) and ``stn_stop`` (two threads), each from its
own synthesis, on the current RTL. The three runs started together and shared
the machine with other builds. ``stn_dma`` ended in 3 h 18 min and fails
``make pnr``. ``stn_ratedm`` passes, with no slew or capacitance violation,
in 3 h 24 min. ``stn_stop`` had not finished when these notes were written,
and its run was ended at the close of the session, so its row in the table
above is still that of release 1.0.

* ``stn_dma`` (46,445 instances at the floorplan) inserted 1,744 delay cells
  for 4,380 hold endpoints after clock-tree synthesis and 63 for 119 after
  global routing. The global route had no overflow, and its antenna repair
  inserted 370 jumpers and 47 diodes (362 violations, then 39, 17 and none).
  The detailed router reached zero violations in six iterations (16,866,
  3,931, 2,754, 129, 1, 0). Antenna repair then put 48 diodes on 38
  violations and 3 on 3, and the router cleared the repaired routes each
  time (429, 41, 34, 0, then 19, 0). A third round put one diode on one
  violation, cleared in three iterations (3, 1, 0), and the final antenna
  check found no violation.
* ``stn_ratedm`` (74,584 instances at the floorplan) inserted 1,057 delay
  cells for 983 hold endpoints after clock-tree synthesis and 11 for 11 after
  global routing. The global route had no overflow, and its antenna repair
  inserted 132 jumpers and 7 diodes (119 violations, then 3, 1 and none).
  The detailed router reached zero violations in six iterations (19,737,
  5,050, 4,158, 210, 1, 0). Antenna repair then put 37 diodes on 31
  violations and 4 on 3, and the router cleared the repaired routes each
  time (78, 46, 0, then 77, 0). The final antenna check found no violation.
* ``stn_stop`` (139,241 instances at the floorplan) inserted 754 delay cells
  for 530 hold endpoints after clock-tree synthesis and none after global
  routing. The global route had no overflow, and its antenna repair inserted
  356 jumpers and 50 diodes (275 violations, then 18, 8 and none). The
  detailed router had run two iterations (38,916 and 11,140 violations).

``stn_dma`` now holds its two 128-beat read buffers in four
``RM_IHPSG13_2P_256x32_c2_bm_bist`` macros, and the unit has none of the
macro settings of ``stn_llrmem``, ``stn_siso`` and ``stn_csr``. The routed
unit meets setup and hold at both corners and has no unrouted net or router
violation, but it fails on the macro pins:

* one slew violation, ``A_DIN[4]`` of the stream 0 macro of column 0,
  0.77 ns against the 0.60 ns limit of the slow corner,
* eight capacitance violations at read-data outputs (``B_DOUT``) of three
  of the macros, 0.07 to 0.09 pF against the 0.064 pF limit of a macro
  output.

These are the failures that the slew and capacitance margins of
``stn_llrmem`` and ``stn_siso`` were added for. ``stn_dma`` will take the
same margins in ``syn/orfs/config.mk`` and be laid out again from its
placement, because the repair after placement is the first to use them.
Neither was done in this round. The report of its global route had also
given ``A_CLK`` and ``B_CLK`` of two macros 0.42 and 0.43 ns at the fast
corner (limit 0.38 ns), driven by two ``sg13g2_buf_16`` 0.4 to 1.3 mm away,
but the routed clock pins are within the limit.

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
against the model as in every top-level test. The test runs in five parts,
and its first part has these jobs:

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

The second part is a soft-buffer write error with a dependent job behind it
(interface note, section "Interrupt and halt"). Three transmissions of one
K = 256 block, with redundancy versions 0, 2 and 3, each combine with the
soft buffer that the one before wrote and write a buffer of their own. The
memory answers one write burst in the middle of the second job's soft-buffer
write-back with SLVERR, while the third job, which combines with that buffer,
waits in the ring. We check:

* the second job's completion, with its AXI status, the soft-buffer-invalid
  and halt bits and zero access counts,
* ``STATUS``, ``HALT``, ``DISPATCH_IDX`` and ``CQ_PI`` once the second job
  is in, with ``DISPATCH_IDX`` still on the third job,
* that no AXI4 burst starts in the third job's LLR, decoded-bit or soft
  buffers before the host writes ``RESUME``, and none ever starts in the
  second job's decoded-bit buffer,
* the halted bit of ``STATUS`` after ``RESUME``,
* that each byte of the damaged buffer holds its old value or the model's
  combined value,
* the third job's decoded bits, soft buffer and completion, which the model
  computes from the bytes that the second job left.

The third part resets the block in a decode with the ring full. A K = 512
decode at eight iterations with no stop rule has fifteen K = 40 jobs queued
behind it, and the host reads no completion. The reset is asserted for one to
four cycles, 600 to 1,500 cycles after the last LLR read burst of the decode
was issued and before any decoded-bit write. In the first cycle after it the
host presents a write of ``IRQ_ENABLE`` and a read of ``RING_PI``. It then
reads ``IRQ_ENABLE`` back and ``CQ_PI``, ``DISPATCH_IDX``, ``STATUS`` and
``HALT`` at their reset values, and 200 cycles pass with no AXI4 burst. A
decode job at K = 256 with a soft-buffer write follows and runs to its
completion, and its decoded bits, soft buffer and completion are compared.

The fourth part is a soft-buffer read error. A K = 512 job combines a soft
buffer of random bytes into a buffer of its own, and the next transmission of
the same block (redundancy version two higher) combines with that output into
a third buffer. The memory answers one beat of the first job's soft-buffer
read with DECERR, 60 to 85% of the way through its walk from k0. The test
requires that a soft-buffer write burst of the job was issued before the
error, so the output buffer is partly written. By the interface note
(section "Completion") such a job ends with status 0x11 and the
soft-buffer-invalid and halt bits, so we check the same things as in the
second part. With seed 1 the error falls on byte 995 of the 1,632-byte walk,
after 7 write bursts, and 890 bytes of the damaged buffer are written.

The fifth part resets the block with AXI4 bursts open in both directions. A
K = 512 combining job loads against a memory with a read latency of 40 to 120
cycles and few W beats accepted. The reset falls once at least two read bursts
are outstanding and a write burst has its address and part of its data in
(with seed 1, eight read bursts and one write burst). The memory model drops
every open burst with the block, as the interface note (section "Reset")
requires of the subordinate. In the first cycle after the reset the host
presents a write of ``IRQ_ENABLE`` and a read of ``DISPATCH_IDX``. It then
reads ``IRQ_ENABLE`` back, clears it, reads ``RING_PI``, ``CQ_PI`` and
``STATUS`` at their reset values, and 200 cycles pass with no AXI4 burst. One
more job follows, a HARQ job at K = 80 to 200 (K = 88 with seed 1) whose E is
two to three times the non-null positions of its circular buffer, so the load
walks the buffer three times. The first walk reads SB_IN and the later ones
read SB_OUT back. Its decoded bits, soft buffer and completion are compared.

With ``+GLS_STIMULUS`` and ``+GLS_EXPECT`` the test also writes every input
of the block on every cycle, and a file of the values that the replay checks,
one line each:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Line
     - Meaning
   * - ``0 address value``
     - model's decoded, soft-buffer or encoded byte
   * - ``1 resets address low high``
     - completion word of a job that ran after the given number of resets
       in traffic, from the model
   * - ``2 cycle address value mask``
     - directed register read, the first read of the address that returns at
       or after the cycle
   * - ``3 address value``
     - byte of a failed job's soft buffer, unwritten or the model's value
   * - ``4 low high from to``
     - address window in which no AXI4 burst may start from cycle ``from``
       up to, not including, cycle ``to``

``dv/gls/stn_gls_replay_tb.sv`` feeds the recorded inputs to the netlist
cycle by cycle, from X and through the same 10 cycles of reset as the
testbench. It keeps the bytes of every AXI4 write burst in a memory image,
drops the bursts that are open at a reset as the block does, and at the end
compares each of the model's bytes with the image. It compares every
AXI4-Lite read of a completion word with the model for the jobs since the
last reset, exactly, except the cycle count (above zero) and the
dropped-access counter (within the model's bound), as the scoreboard does.
It also fails on:

* X or Z on the eleven control outputs in any cycle of the recording, which
  starts after the first reset and runs on through both resets in traffic,
* any of them high while the reset is asserted,
* a BRESP or RRESP other than OKAY, because the test makes no access that
  the block refuses,
* a directed read whose value under its mask differs from the testbench's,
  or that never happens,
* an AXI4 burst that starts in a forbidden window.

The inputs are the testbench's, not a reply to the netlist, so any cycle where
the netlist differs from the RTL breaks the handshakes and shows up as
missing or wrong bytes.

A replay of the first 9,000 cycles against a falsified copy of the file, run
once outside the make target, failed on each change: a wrong index in the
expected ``HALT`` read, the third job's LLR buffer kept closed after
``RESUME`` (two read bursts), and every byte of the damaged soft buffer
inverted (the 127 bytes that the second job wrote). That check was made
before the fourth and fifth parts were added, and they have not been replayed
against a falsified file. Their values are compared by the same code, and
every one of their directed reads and completion words must be seen.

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
   * - netlist from X against the model, test ``gls`` with both soft-buffer
       errors and both resets in traffic
     - 17,888 cycles, 9,294 bytes (1,957 of them of the two damaged soft
       buffers), 192 completion words, 21 directed reads and 10 address
       windows, none wrong, PASS
     - ``make gls-test``
   * - Icarus build and run of the reset test
     - 0.4 min (3.5 GB) and 0.4 min (1.3 GB)
     - ``make gls-reset``
   * - Icarus build and run of the netlist test
     - 0.5 min (3.5 GB) and 12.7 min (1.4 GB)
     - ``make gls-test``

These rows come from ``make gls`` on the netlist of that same RTL, run
right after ``make synth`` and ``make timing``, beside three layouts that
kept the 8 cores busy. The replay ran at about 23 cycles a second, and the
whole target took 16 minutes. ``make gls``
starts from the netlist of ``make synth`` and the built top-level testbench,
and rebuilds them first when they are out of date.

The blocks of the replay are at most K = 512. A job at K = 6,144 with one
iteration takes about 6,700 cycles (a load of 3,146, two half-iterations of
1,587 and the output), so it would add about 5 minutes to the replay at the
rate above, and it is left out.

The replay checks only what its jobs reach. Of the AXI errors it runs a
SLVERR in a soft-buffer write-back and a DECERR in a soft-buffer read, and no
error on the LLR read, decoded-bit write or encoder streams.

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
     - 35,958
     - 8,078
     - 1
     - 0.659
     - 0.049
   * - ``stn_dma``
     - 38,492
     - 7,834
     - 4
     - 0.661
     - 0.385
   * - ``stn_ratedm``
     - 41,078
     - 7,645
     - 0
     - 0.703
     - 0.000
   * - ``stn_enc``, without its ``stn_qpp``
     - 9,503
     - 1,373
     - 3
     - 0.145
     - 0.222
   * - ``stn_qpp`` of the encoder, one lane
     - 4,335
     - 408
     - 0
     - 0.059
     - 0.000
   * - ``stn_qpp`` of the decoder, four lanes
     - 15,821
     - 1,177
     - 0
     - 0.204
     - 0.000
   * - ``stn_llrmem``
     - 3,255
     - 366
     - 56
     - 0.050
     - 2.352
   * - ``stn_siso``, each of four, without its ``stn_esd``
     - 17,990 to 19,172
     - 3,455 to 3,624
     - 8
     - 0.325 to 0.343
     - 0.298
   * - ``stn_esd``, each of four
     - 7,214
     - 1,308
     - 1
     - 0.126
     - 0.080
   * - ``stn_stop``
     - 61,281
     - 13,437
     - 0
     - 1.194
     - 0.000
   * - ``stn_sched``
     - 19,389
     - 3,340
     - 0
     - 0.324
     - 0.000
   * - ``stn_top`` glue
     - 51
     - 4
     - 0
     - 0.001
     - 0.000
   * - Total
     - 332,039
     - 63,203
     - 100
     - 5.847
     - 4.522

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
   * - ``stn_dma`` read buffer, stream 2
     - 2P, 16 x 64
     - 1,024
     - A 64-word macro would be three quarters empty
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

The read buffers of ``stn_dma`` streams 0 and 1 hold 128 beats of 64 bits
(8,192 bits each), past the 4,096-bit rule, so the wrappers build each from
two ``RM_IHPSG13_2P_256x32_c2_bm_bist`` macros with half of their words in
use. These are the four macros of ``stn_dma`` in the area table.

The interleaver check of ``stn_sched`` has a constant table of 3,072 bits
(the odd prime factors of every K). It is a ROM, built as logic, and holds no
state.
