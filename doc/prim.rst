Primitives
==========

Every RAM, clock gate and FIFO of the block is an instance of one of the
wrappers below, in ``rtl/prim``. Simulation sees plain behavioural models.
Synthesis sees SG13G2 SRAM macros, flop arrays and the PDK clock-gating cell.
The file list is ``rtl/prim/prim.f``, with ``stn_prim_pkg`` first.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Module
     - Parameters
     - Use
   * - ``stn_ram_1p``
     - ``DEPTH``, ``WIDTH``
     - Single-port RAM, bit write mask, one-cycle read latency
   * - ``stn_ram_2p``
     - ``DEPTH``, ``WIDTH``, ``BIT_MASK``
     - One write port and one read port, one-cycle read latency. Whole-word
       writes, or a bit write mask with ``BIT_MASK`` set
   * - ``stn_clkgate``
     -
     - Glitch-free clock gate with test enable
   * - ``stn_fifo``
     - ``WIDTH``, ``DEPTH``
     - Synchronous first-word fall-through FIFO in flops
   * - ``stn_sram_1p_tile``, ``stn_sram_2p_tile``
     - macro ``DEPTH``, ``WIDTH``
     - Internal to the RAM wrappers. One SG13G2 macro, chosen by shape

The size defaults only let a wrapper be linted on its own, and every
instance sets its size. ``BIT_MASK`` of ``stn_ram_2p`` defaults to 0 because
every two-port instance of the design writes whole words. ``DEPTH`` must be at least 2 for the RAMs and at least
1 for the FIFO.

RAM wrappers
------------

.. list-table:: ``stn_ram_1p`` ports
   :header-rows: 1
   :widths: 20 28 52

   * - Port
     - Width
     - Meaning
   * - ``i_clk``
     - 1
     - Clock
   * - ``i_rd``
     - 1
     - Read request
   * - ``i_wr``
     - 1
     - Write request
   * - ``i_addr``
     - ``$clog2(DEPTH)``
     - Word address of the read or write
   * - ``i_wdata``
     - ``WIDTH``
     - Write data
   * - ``i_wmask``
     - ``WIDTH``
     - Bit write mask, 1 writes the bit
   * - ``o_rdata``
     - ``WIDTH``
     - Data of the read of the previous cycle

.. list-table:: ``stn_ram_2p`` ports
   :header-rows: 1
   :widths: 20 28 52

   * - Port
     - Width
     - Meaning
   * - ``i_clk``
     - 1
     - Clock
   * - ``i_wr``, ``i_waddr``, ``i_wdata``, ``i_wmask``
     - 1, ``$clog2(DEPTH)``, ``WIDTH``, ``WIDTH``
     - Write port, as for ``stn_ram_1p``
   * - ``i_rd``, ``i_raddr``
     - 1, ``$clog2(DEPTH)``
     - Read port
   * - ``o_rdata``
     - ``WIDTH``
     - Data of the read of the previous cycle

A read issued in cycle n shows its word on ``o_rdata`` from cycle n + 1, and
the word stays there through every following cycle without a read, writes
included. Bits whose mask bit is 0 keep their old value. There is no reset
port and the contents are never cleared, so a word that has not been written
holds whatever the array started with. The testbenches run Verilator with
``+verilator+rand+reset+2`` so that the arrays start random, and a unit that
reads a word before writing it shows up as a mismatch.

The user must keep to these rules. Each is a concurrent assertion at the end
of the wrapper, compiled whenever ``SYNTHESIS`` is not defined.

* ``stn_ram_1p`` never sees a read and a write in the same cycle
  (``a_single_access``). This is the single-port rule that the design review
  asked for in DR7.
* Every address of an access is below ``DEPTH`` (``a_addr_range``,
  ``a_waddr_range``, ``a_raddr_range``).
* ``stn_ram_2p`` never reads and writes the same address in one cycle
  (``a_no_collision``). The SG13G2 two-port macros have no collision logic,
  so the read data would be undefined.
* ``stn_ram_2p`` without ``BIT_MASK`` writes only with ``i_wmask`` all ones
  (``a_whole_word``), because it may be built from macros that have no mask.

Mapping to SG13G2
-----------------

In simulation every RAM is a behavioural array. Under ``SYNTHESIS`` an array
of at most 4,096 bits (``FLOP_RAM_MAX_BITS``) stays behavioural and is built
from flops. The synthesis flow refuses larger memories, so a larger array is
tiled from SG13G2 SRAM macros, in depth and in width.

* The single-port candidates are the 17 ``RM_IHPSG13_1P_*_bm_bist`` shapes,
  all with a bit mask. The one single-port macro without a mask,
  ``1P_8192x32``, holds 262,144 bits, more than any single-port array of the
  design, so it is not offered.
* The two-port candidates are the 8 ``RM_IHPSG13_2P_*_bm_bist`` shapes and,
  for a ``stn_ram_2p`` without ``BIT_MASK``, the two 64-word macros without a
  mask, ``RM_IHPSG13_2P_64x22_c2`` and ``RM_IHPSG13_2P_64x32_c2``. The masked
  two-port macros are at least 256 words deep, so a 64-word array would leave
  three quarters of them empty. The shapes and their datasheet areas are in
  ``stn_prim_pkg``. The 64 x 22 macro has no datasheet in the PDK, and its
  area is taken from its LEF.
* For a single-port array the shape with the smallest total area (tiles times
  macro area) wins, and on a tie the earlier, smaller macro is kept because it
  spends less energy per access. For a two-port array every shape within 1%
  of the smallest total area counts as equal, and of those the one with the
  fewest macros wins, because every macro of a row is enabled on each access.
  For 64 x 80 this picks three 64 x 32 macros (157,863 um\ :sup:`2`) over four
  64 x 22 macros (157,536 um\ :sup:`2`). The choice is a constant function of
  the parameters.
* Macro depths are powers of two, so the upper address bits select the row
  of macros and the lower bits address inside it. Only the macros of the
  addressed row get their memory enable (``A_MEN``/``B_MEN``), and only in a
  cycle with an access, to save array energy.
* The row of the last read is registered and steers the output multiplexer.
  The macro outputs hold between reads, so ``o_rdata`` holds as in the
  behavioural model. The read latency is one cycle in both.
* Unused upper bits of the last column of macros are written with mask 0, or
  with zero data in a macro without a mask, and never read.
* ``A_DLY`` and ``B_DLY`` are tied to 1 and the BIST inputs to 0. Two-port
  macros write through port A and read through port B, also the 64-word
  macros, whose two ports can both read and write.
* The tiles carry no assertions of their own. A tile is elaborated only
  under ``SYNTHESIS``, where no assertion is compiled. Its enables are the
  wrapper's, gated by the row, and its address cannot leave the power-of-two
  depth of its macro, so the wrapper assertions already state its rules.

The sizes 1536 x 12, 768 x 10, 96 x 80, 64 x 80 (with and without
``BIT_MASK``) and 32 x 10 are elaborated by ``make elab-prim``, which also
checks their macro counts. The macros of the other two rows were read from
the cell statistics of ``make synth`` (``build/syn/stat_stn_top.txt``).

.. list-table::
   :header-rows: 1
   :widths: 14 14 36 36

   * - Wrapper
     - Size
     - Implementation
     - Planned use
   * - 1P
     - 1536 x 12
     - 3 x ``RM_IHPSG13_1P_512x16_c2_bm_bist``
     - LLR bank, systematic and parity-1
   * - 1P
     - 1536 x 6
     - 3 x ``RM_IHPSG13_1P_512x8_c3_bm_bist``
     - LLR bank, parity-2
   * - 1P
     - 768 x 10
     - 1 x ``RM_IHPSG13_1P_1024x16_c2_bm_bist``
     - Extrinsic bank half (even or odd rows)
   * - 1P
     - 96 x 80
     - 5 x ``RM_IHPSG13_1P_256x16_c2_bm_bist``
     - Boundary metrics (7,680 bits, so macros)
   * - 1P
     - 768 x 16
     - 1 x ``RM_IHPSG13_1P_1024x16_c2_bm_bist``
     - Decided-state memory of both decoders, four stages a word
   * - 2P
     - 64 x 80
     - 3 x ``RM_IHPSG13_2P_64x32_c2``
     - State metrics of one engine, whole words
   * - 2P
     - 64 x 80, ``BIT_MASK``
     - 3 x ``RM_IHPSG13_2P_256x32_c2_bm_bist``
     - No instance, elaborated for the masked rule
   * - 2P
     - 32 x 10
     - Flops
     - Small buffers

A memory of narrow words wastes most of each macro. A 1536 x 4 array, for
example, takes the same three 512 x 8 macros as a 1536 x 6 array, so narrow
fields should be packed several to a word before they reach a wrapper.

Yosys ``read_slang`` defines ``SYNTHESIS`` by itself. A formal run that needs
the behavioural arrays and the wrapper assertions reads the sources with
``-U SYNTHESIS``.

Clock gate
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Port
     - Meaning
   * - ``i_clk``
     - Free-running clock
   * - ``i_en``
     - Functional enable, from a flop on ``i_clk``
   * - ``i_test_en``
     - Test enable, forces the clock on
   * - ``o_clk``
     - Gated clock

The gate passes the clock edges of every cycle in which ``i_en`` or
``i_test_en`` was high just before the rising edge. The simulation model is a
latch that is transparent while the clock is low, followed by an AND gate, so
an enable change while the clock is high reaches ``o_clk`` only in the next
cycle.

The assertions at the end of the wrapper check that:

* ``o_clk`` rises only at a rising edge of ``i_clk`` (``a_rise_with_clock``),
* ``o_clk`` is low at the end of every low phase of ``i_clk``
  (``a_low_before_rise``),
* ``o_clk`` rises only when ``i_en`` or ``i_test_en`` was high just before the
  edge (``a_rise_when_enabled``).

A pulse that starts and ends inside one low phase, and a pulse cut short in
the high phase, are not seen by them. ``tb_stn_clkgate`` checks ``o_clk`` in
both phases. A check on the falling edges of ``o_clk`` is left out because
the gated clock falls at time zero, when it leaves its initial value.

Under ``SYNTHESIS`` the wrapper instantiates ``sg13g2_lgcp_1``. That cell has
the ports ``GATE``, ``CLK`` and ``GCLK`` and no test pin, so the wrapper ORs
``i_test_en`` into ``GATE`` ahead of the cell. The cell is marked
``dont_use`` in the platform, which stops only inference, not an explicit
instance.

FIFO
----

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Port
     - Width
     - Meaning
   * - ``i_clk``
     - 1
     - Clock
   * - ``i_rst_n``
     - 1
     - Synchronous reset, active low
   * - ``i_push_valid``, ``o_push_ready``, ``i_push_data``
     - 1, 1, ``WIDTH``
     - Push side, valid/ready
   * - ``o_pop_valid``, ``i_pop_ready``, ``o_pop_data``
     - 1, 1, ``WIDTH``
     - Pop side, valid/ready, the head entry shown while valid
   * - ``o_count``
     - ``$clog2(DEPTH+1)``
     - Entries held

The FIFO is first-word fall-through, so a pushed entry can be popped in the
next cycle. ``o_push_ready`` is high when the FIFO is not full, so a push into a
full FIFO is refused even if a pop happens in the same cycle, and there is no
path from ``i_pop_ready`` to ``o_push_ready``. The entries sit in flops
without reset, and the pointers and the count are reset.

While ``i_rst_n`` is low, both ``o_push_ready`` and ``o_pop_valid`` are low,
including the first cycle of reset, so no transfer takes place on either
side. In the first cycle after reset the FIFO is empty and accepts a push.

The assertions, disabled during reset, are:

* the count never exceeds ``DEPTH`` (``a_count_bound``),
* a push is accepted only when the FIFO is not full (``a_push_not_full``),
* ``o_pop_valid`` equals ``count != 0`` (``a_pop_valid_count``),
* once ``o_pop_valid`` is high it stays high with the same data until the
  entry is popped (``a_pop_valid_held``, ``a_pop_data_held``).

Verification
------------

``make test-prim`` builds four Verilator testbenches in ``build/prim`` with
``--assert`` and runs each from a random initial state on fixed seeds.

* ``tb_stn_ram`` runs five single-port instances (1536 x 12, 768 x 10,
  96 x 80, 1536 x 80 as three rows by five columns of macros, and 40 x 7) and
  five two-port instances (64 x 80 with whole words, 1536 x 10 and 32 x 10 with
  ``BIT_MASK``, and 40 x 10 and 128 x 40 with whole words, where 128 x 40 is
  two rows by two columns of 64 x 22 macros). Each instance reads unwritten
  words, fills and reads back, then runs 20,000 cycles of random reads and
  writes, with random masks where the instance has ``BIT_MASK``, back-to-back
  accesses to one address and the first and last address. The model tracks
  which bits have been written and checks those bits of every read, and checks
  that ``o_rdata`` holds in every cycle without a read. It also fails if every
  read of an unwritten word returns zero, because then the random start is not
  in effect.
* The same testbench is built a second time with ``SYNTHESIS`` defined and
  the PDK's functional SRAM models, so the macro tiling, the row select and
  the mask padding are checked against the same model. This build needs
  ``PDK_ROOT``.
* ``tb_stn_fifo`` runs depths 16, 1, 5 and 2 against a queue model with
  phases of filling, draining and balanced traffic, resets of one to three
  cycles under traffic (also when full), and a push and a pop in the first
  cycle after each reset. It fails if any of these cases did not occur.
* ``tb_stn_clkgate`` changes the enables at random points of both clock
  phases, checks ``o_clk`` in each phase and counts the edges seen by a flop
  on the gated clock.

The negative runs inject one violation each and pass only if the simulation
stops with the named assertion. For the FIFO the testbench forces the count
register past ``DEPTH``, because no input sequence can break its invariants.

``make elab-prim`` reads the synthesis view with Yosys ``read_slang``, with
black-box stubs of the macros and the gate cell from ``syn/stubs``, and runs
``hierarchy -check``, ``proc`` and ``check -assert``. It then checks the
macro counts of the table above and that no latch was inferred.

.. list-table:: Results of ``make test-prim elab-prim``
   :header-rows: 1
   :widths: 46 18 18 18

   * - Run
     - Seeds
     - Checks passed
     - Failed
   * - ``tb_stn_ram``, behavioural
     - 1, 2
     - 210,905 each
     - 0
   * - ``tb_stn_ram``, SRAM macros
     - 1
     - 210,905
     - 0
   * - ``tb_stn_fifo``
     - 1, 2
     - 295,601 and 295,048
     - 0
   * - ``tb_stn_clkgate``
     - 1, 2
     - 80,001 each
     - 0
   * - Negative runs (rdwr, addr, collision, waddr, raddr, mask, count)
     - 1
     - 7
     - 0
   * - ``elab-prim``
     -
     - 1
     - 0

Gate-level simulation and layout of the wrappers were not run on their own.
