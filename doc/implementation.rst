Implementation
==============

The block is built for IHP SG13G2 with the open tools only: Yosys with its
``read_slang`` front end for synthesis, OpenSTA for timing before layout and
OpenROAD-flow-scripts (ORFS) with its ``ihp-sg13g2`` platform for layout. The
scripts are in ``syn/`` and the make targets in ``syn/syn.mk``. None of them
runs in CI. Every output goes to ``build/syn`` or ``build/pnr`` and is never
committed.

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
   * - ``make pnr-siso``
     - ORFS on one ``stn_siso`` engine with its macros
     - ``build/pnr/stn_siso``
   * - ``make pnr``
     - ORFS on ``stn_top``
     - ``build/pnr/stn_top``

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
flattened and mapped in its own Yosys process, all in parallel, while the
parent maps the top level and then reads the mapped units back. A unit inside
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

``syn/orfs/constraint.sdc`` is the one constraint file of both OpenSTA and
ORFS. It has no timing exception.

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

``syn/timing.tcl`` reads the slow corner libraries of the cells and the
macros and the synthesized netlist, and applies the constraint file. The clock
is ideal and there are no wire parasitics, so the numbers are an estimate of
cell delays only. Hold is not reported because it means nothing without a
clock tree. The report gives the worst setup slack, the total negative slack,
the number of failing endpoints, the slack of the forward and backward
add-compare-select loops, the slew and capacitance violations, the worst path
of the 20 worst endpoints, the five worst paths in full and the worst path of
each loop. The loops are the registers ``u_fwd.metric_r`` and ``u_bwd.beta_r``
of every engine. They cannot be pipelined, so their slack is the one that
decides whether 64 MHz holds.

The slew violations come from nets that ABC left with a weak driver and a large
load, mostly macro inputs. The layout flow buffers and resizes them before it
places the cells.

Layout
------

``syn/orfs/config.mk`` serves both layout targets. ``STN_TOP`` selects the top
(``stn_siso`` by default), and the make target runs the flow in its own work
folder under ``build/pnr``. The settings that matter are:

* ``SYNTH_HDL_FRONTEND = slang`` and ``SYNTH_ARGS = -noabc``, on the same file
  lists as ``make synth``,
* ``CORNERS = slow fast``, so setup is repaired and reported at 1.08 V, 125 C
  and hold at 1.32 V, -40 C (the macros at -55 C),
* ``HOLD_SLACK_MARGIN = 0.2``,
* every SRAM macro with a bit mask offered through ``ADDITIONAL_LEFS``,
  ``ADDITIONAL_GDS`` and the three ``ADDITIONAL_*_LIBS``, of which only the
  instantiated ones are placed,
* 35% core utilization, a square core and a macro halo of 20 um,
* filler cells without decap cells, because the decap cells break rule M1.b
  of the KLayout deck.

After the flow, ``syn/orfs/corners.tcl`` reads the routed design back with its
extracted parasitics and writes ``corners.txt`` in the reports folder: the
worst setup and hold slack at each corner, the signal nets without wires and
the violations left by the detailed router.

``syn/orfs/pdn.tcl`` is the platform grid (Metal1 rails, TopMetal1 and
TopMetal2 stripes and ring) with a grid for the SRAM macros added. The macros
bring ``VDD!``, ``VDDARRAY!`` and ``VSS!`` up as vertical Metal4 straps and
block Metal1 to Metal4, so horizontal Metal5 stripes across each macro pick up
the straps and connect to the TopMetal1 stripes. ``VDDARRAY!`` is tied to
``VDD``.

The whole block has about 300,000 cells, far past the 40,000 cells at which
the flow is run unit by unit. ``make pnr-siso`` lays out one ``stn_siso``
engine with its macros, which holds the two add-compare-select loops. The
layout results below are from the engine with ten macros, before its state
metrics moved to three 64-word macros, and were not run again. ``make pnr`` on ``stn_top`` is there for a
larger machine and was not run.

Results
-------

The numbers below were measured on the RTL at the time of writing. Synthesis
and layout ran on an 8-core machine that other jobs kept loaded, so the wall
times are long, and the synthesis time is given with the processor time of all
its processes. The ``stn_top`` rows come from one ``make timing`` run (which
synthesizes first) on the final RTL, with the state metrics in the 64-word
macros and the encoder and early state decision in. The ``stn_siso`` rows and
the layout rows are from earlier runs, before those changes, and those targets
were not run again.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Result
     - Value
     - Measured by
   * - ``stn_top`` standard cells
     - 372,041
     - ``make synth``
   * - ``stn_top`` flip-flops
     - 69,973
     - ``make synth``
   * - ``stn_top`` SRAM macros
     - 96
     - ``make synth``
   * - ``stn_top`` area, cells and macros
     - 6.40 and 4.14 mm\ :sup:`2`
     - ``make synth``
   * - ``stn_top`` worst setup slack, before layout
     - 4.20 ns, no failing endpoint
     - ``make timing``
   * - ``stn_top`` forward and backward ACS loops
     - 8.96 and 8.52 ns
     - ``make timing``
   * - ``stn_siso`` standard cells and flip-flops
     - 18,143 and 3,190
     - ``make timing-siso``
   * - ``stn_siso`` area, cells and macros
     - 0.314 and 0.428 mm\ :sup:`2`
     - ``make timing-siso``
   * - ``stn_siso`` worst setup slack, before layout
     - 6.56 ns, no failing endpoint
     - ``make timing-siso``
   * - ``stn_siso`` forward and backward ACS loops
     - 8.77 and 8.56 ns
     - ``make timing-siso``
   * - ``stn_siso`` layout, die and standard cells
     - 1,539 um square, 25,753 cells
     - ``make pnr-siso``
   * - ``stn_siso`` unrouted nets and router DRC violations
     - 0 and 0
     - ``make pnr-siso``
   * - ``stn_siso`` setup and hold slack, slow corner
     - 5.53 and 0.005 ns
     - ``make pnr-siso``
   * - ``stn_siso`` setup and hold slack, fast corner
     - 9.39 and 0.049 ns
     - ``make pnr-siso``
   * - ``stn_siso`` forward and backward ACS loops after layout, slow corner
     - 7.04 and 6.47 ns
     - ``make pnr-siso``
   * - ``make pnr-siso`` wall time
     - 1 h 50 min
     - ``make pnr-siso``

The tightest hold paths of the routed engine end at the data inputs of the
alpha array macros, whose hold time is 0.62 ns at the slow corner, so hold is
closest at the slow corner and not at the fast one. The flow repairs hold with
a 0.2 ns margin before routing, and routing takes most of it back. The worst
setup path after layout starts at the mode register ``log_map_r`` and ends in
``u_ext.half_r``, and both loops keep more slack than that path.

The KLayout DRC deck of the PDK was also run by hand on the final GDS of the
engine, with the extra rules and the density rules off because the flow adds
no metal fill. Its only markers are 1,280 off-grid Metal1 pin shapes, all
inside the SRAM macros, and the 1P 256 x 16 macro shows the same rule on its
own. The GatPoly filler table ran out of memory on this machine and the NWell
table was stopped after 20 minutes, so those two tables are not covered.

The worst path of the block before layout runs from ``i_rst_n`` through the
valid gating of ``stn_dma`` to ``o_axi_awvalid``, ``o_axi_wvalid`` and
``o_axi_arvalid``. It is a path from input to output, so it gets only the 40%
of the period left by the two port delays. The worst register path ends in
the rate-matching walk of ``stn_enc`` (``u_walk.active_r``) at 4.46 ns, and
the next ones in the address walk of ``stn_ratedm`` (``u_walk.group_r``).

Area by unit
------------

``make synth`` prints ``build/syn/area_stn_top.txt`` when it ends. The table
below comes from that file. A unit inside another has its own row, and the row
of its parent leaves it out. The macro areas are those of the Liberty files.
The figures were measured on the RTL at the time of writing and must be
measured again after a change of the RTL.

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
     - 0.661
     - 0.049
   * - ``stn_dma``
     - 75,573
     - 15,945
     - 0
     - 1.312
     - 0.000
   * - ``stn_ratedm``
     - 39,382
     - 7,640
     - 0
     - 0.688
     - 0.000
   * - ``stn_enc``, without its ``stn_qpp``
     - 9,364
     - 1,373
     - 3
     - 0.146
     - 0.222
   * - ``stn_qpp`` of the encoder, one lane
     - 4,297
     - 408
     - 0
     - 0.059
     - 0.000
   * - ``stn_qpp`` of the decoder, four lanes
     - 15,837
     - 1,177
     - 0
     - 0.204
     - 0.000
   * - ``stn_llrmem``
     - 3,150
     - 366
     - 56
     - 0.050
     - 2.352
   * - ``stn_siso``, each of four, without its ``stn_esd``
     - 18,101 to 19,149
     - 3,121 to 3,290
     - 8
     - 0.309 to 0.326
     - 0.298
   * - ``stn_esd``, each of four
     - 7,242
     - 1,307
     - 1
     - 0.124
     - 0.080
   * - ``stn_stop``
     - 66,253
     - 13,437
     - 0
     - 1.184
     - 0.000
   * - ``stn_sched``
     - 18,989
     - 3,348
     - 0
     - 0.323
     - 0.000
   * - ``stn_top`` glue
     - 42
     - 0
     - 0
     - 0.000
     - 0.000
   * - Total
     - 372,041
     - 69,973
     - 96
     - 6.398
     - 4.137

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
