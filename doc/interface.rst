Interface
=========

Satun-TDEC takes turbo decode jobs from a 16-slot descriptor ring, moves every
data byte through one 64-bit AXI4 manager, and posts one completion per job in
ring order. The host programs it through a 32-bit AXI4-Lite subordinate and
sees one level interrupt. Everything runs on one clock with one synchronous
active-low reset.

The arithmetic of a decode is given in the decoder note (``decoder.rst``).
This note gives what is seen at the ports.

Ports
-----

=================== ====== ======= =============================================
port                dir    width   meaning
=================== ====== ======= =============================================
``i_clk``           in     1       clock, 64 MHz
``i_rst_n``         in     1       synchronous reset, active low
``i_axil_awvalid``  in     1       AXI4-Lite write address
``o_axil_awready``  out    1
``i_axil_awaddr``   in     12      byte address, low two bits ignored
``i_axil_awprot``   in     3       ignored
``i_axil_wvalid``   in     1       AXI4-Lite write data
``o_axil_wready``   out    1
``i_axil_wdata``    in     32
``i_axil_wstrb``    in     4       byte strobes, honoured on every register
``o_axil_bvalid``   out    1       AXI4-Lite write response
``i_axil_bready``   in     1
``o_axil_bresp``    out    2       OKAY or SLVERR
``i_axil_arvalid``  in     1       AXI4-Lite read address
``o_axil_arready``  out    1
``i_axil_araddr``   in     12
``i_axil_arprot``   in     3       ignored
``o_axil_rvalid``   out    1       AXI4-Lite read data
``i_axil_rready``   in     1
``o_axil_rdata``    out    32
``o_axil_rresp``    out    2       OKAY or SLVERR
``o_axi_awvalid``   out    1       AXI4 write address
``i_axi_awready``   in     1
``o_axi_awid``      out    4       stream number
``o_axi_awaddr``    out    32
``o_axi_awlen``     out    8       at most 15
``o_axi_awsize``    out    3       always 3 (8 bytes)
``o_axi_awburst``   out    2       always INCR
``o_axi_awcache``   out    4       always 4'b0011
``o_axi_awprot``    out    3       always 0
``o_axi_wvalid``    out    1       AXI4 write data
``i_axi_wready``    in     1
``o_axi_wdata``     out    64
``o_axi_wstrb``     out    8
``o_axi_wlast``     out    1
``i_axi_bvalid``    in     1       AXI4 write response
``o_axi_bready``    out    1
``i_axi_bid``       in     4
``i_axi_bresp``     in     2
``o_axi_arvalid``   out    1       AXI4 read address
``i_axi_arready``   in     1
``o_axi_arid``      out    4
``o_axi_araddr``    out    32
``o_axi_arlen``     out    8       at most 15
``o_axi_arsize``    out    3       always 3
``o_axi_arburst``   out    2       always INCR
``o_axi_arcache``   out    4       always 4'b0011
``o_axi_arprot``    out    3       always 0
``i_axi_rvalid``    in     1       AXI4 read data
``o_axi_rready``    out    1
``i_axi_rid``       in     4
``i_axi_rdata``     in     64
``i_axi_rresp``     in     2
``i_axi_rlast``     in     1
``o_irq``           out    1       level interrupt
=================== ====== ======= =============================================

The manager uses one AXI ID per stream:

== =================================
ID stream
== =================================
0  channel LLR read
1  soft-buffer read
2  soft-buffer write
3  decoded-bit write
4  encoder input read
5  encoder output write
== =================================

Bursts are INCR with at most 16 beats and never cross a 4 KB boundary. At
most eight read bursts are outstanding. A read burst is issued only when its
stream has room for every beat, so ``o_axi_rready`` stays high while the
block is out of reset. A write address is issued only after all the burst's
data is buffered. Data of one ID returns in order, and data of different IDs
can interleave. Write data follows the order of the write addresses, and the
data of a burst can be presented before its address, so the subordinate must
accept W beats ahead of AW as AXI4 allows. Every
buffer base address is a multiple of 8, but a soft-buffer write-back starts at
k0, which need not be. The strobes of a command form one run of byte lanes:
inner beats are full, the first beat of a command can start above lane 0, and
its last beat can end below lane 7.

Reset
-----

While ``i_rst_n`` is low, no AXI4-Lite READY or VALID output and no AXI4 VALID
or READY output is high, and ``o_irq`` is low. Reset resets the whole block.
After it the ring is empty, every index is zero, dispatch is not halted,
interrupts are disabled, and the column-permutation table holds the standard
table. The first AXI4-Lite access presented in the cycle after reset is
served. Transactions the manager had outstanding when reset was asserted are
abandoned, so the AXI4 subordinate must be reset with the block. Memory
contents are not reset.

Register map
------------

All registers are 32 bits. Bytes not strobed keep their value. An access to an
address not listed, a write to a read-only register, and every write refused
by a rule below is answered with SLVERR and changes nothing. A refused read
returns zero.

=========== ================ ====== ==========================================
offset      name             access contents
=========== ================ ====== ==========================================
0x000       ``ID``           RO     0x53544E44
0x004       ``VERSION``      RO     0x00010000
0x008       ``STATUS``       RO     bit 0 busy (a submitted job is not yet
                                    posted), bit 1 halted
0x00C       ``IRQ_ENABLE``   RW     bit 0 enables the interrupt
0x010       ``IRQ_STATUS``   RO     bit 0 pending
0x014       ``RING_PI``      RW     bits 4:0, ring producer index
0x018       ``DISPATCH_IDX`` RO     bits 4:0, index of the next job to
                                    dispatch
0x01C       ``CQ_PI``        RO     bits 4:0, completion producer index
0x020       ``CQ_CI``        RW     bits 4:0, completion consumer index
0x024       ``HALT``         RO     bit 0 halted, bits 12:8 index of the job
                                    that halted dispatch
0x028       ``RESUME``       WO     writing 1 to bit 0 resumes dispatch
0x080-0x0FC ``PERM[0..31]``  RW     bits 4:0, column permutation entry
0x400-0x7FC ``DESC[s][w]``   RW     descriptor slot s (0 to 15) word w
                                    (0 to 15) at 0x400 + 64s + 4w
0x800-0xBFC ``CMPL[s][w]``   RO     completion slot s word w at
                                    0x800 + 64s + 4w
=========== ================ ====== ==========================================

Ring indices
~~~~~~~~~~~~

Indices count modulo 32, and slot ``s`` of index ``i`` is ``i mod 16``. The host
writes descriptors, advances ``RING_PI`` past them, waits for ``CQ_PI`` to
move, reads the completions, and advances ``CQ_CI`` past them.

* A slot belongs to the host until ``RING_PI`` passes it, then to the block
  until ``CQ_CI`` passes it. The block owns the slots from ``CQ_CI`` up to,
  not including, ``RING_PI``.
* A write to ``RING_PI`` is accepted when the new value is at or after the old
  one and at most 16 after ``CQ_CI``.
* A write to ``CQ_CI`` is accepted when the new value is at or after the old
  one and not after ``CQ_PI``.
* A write to a descriptor word of a slot the block owns is refused.
* A write to ``PERM`` while busy is refused.
* A write to a completion word is refused.

Jobs are dispatched in ring order and completed in ring order, each exactly
once, including jobs that end by error. ``CQ_PI`` advances past a job only
after every word of its completion is written.

Interrupt and halt
~~~~~~~~~~~~~~~~~~

``IRQ_STATUS`` bit 0 is set while some completion between ``CQ_CI`` and
``CQ_PI`` belongs to a descriptor with its interrupt bit set. ``o_irq`` is
that bit ANDed with ``IRQ_ENABLE`` bit 0.

Dispatch halts after a job that asks for a soft-buffer write and ends with an
error before all its soft-buffer writes are acknowledged (including a parameter
error found at dispatch). Its completion has the soft-buffer-invalid and halt
bits set, and no later job starts until the host writes ``RESUME``. Writing
``RESUME`` while not halted has no effect, and a read of ``RESUME`` returns
zero.

Jobs dispatched before the halt run on, so several jobs can halt dispatch
before the host resumes it. ``HALT`` names the earliest of them in ring order,
and one ``RESUME`` write resumes dispatch. A halting completion that arrives in
the cycle of a ``RESUME`` write keeps dispatch halted. Software should write
``RESUME`` only after ``CQ_PI`` has reached ``DISPATCH_IDX`` and every halted
job has been read.

Descriptor
----------

============== ====== ========= ==============================================
word           bits   field     meaning
============== ====== ========= ==============================================
0 ``CTRL``     0      TYPE      0 decode, 1 encode
               1      IRQ       interrupt on completion
               2      HARQ      combine with the soft buffer at SB_IN
               3      SB_WRITE  write the combined soft buffer to SB_OUT
               4      MODE      0 log-MAP, 1 max-log
               5      CRC_STOP  stop when the CRC passes
               6      ESD       early state decision
               11:8   ITER      iteration limit, 1 to 8
               15:12  SIGN      sign-stability count, 0 disables
               20:16  SCALE     max-log extrinsic scale in 1/16, 1 to 16
               28:24  CRC_LEN   CRC length, 0 to 24
               31:30  RV        redundancy version
1 ``SIZE``     12:0   K         block size from the LTE table
               28:16  F         filler bits
2 ``QPP``      9:0    F1        QPP coefficient f1
               25:16  F2        QPP coefficient f2
3 ``E``        14:0   E         received LLRs
4 ``NCB``      14:0   NCB       circular-buffer length
5 ``CRC_POLY`` 23:0   POLY      CRC generator without the top term
6 ``ESD``      7:0    THRESH    early-state-decision threshold
               11:8   START     first iteration with decisions
8              31:0   LLR_ADDR  channel LLRs (encode: information bits)
9              31:0   SB_IN     soft-buffer input
10             31:0   SB_OUT    soft-buffer output
11             31:0   OUT_ADDR  decoded bits (encode: rate-matched bits)
12             31:0   TAG       copied to the completion
7, 13 to 15           reserved  stored, not used
============== ====== ========= ==============================================

The parameter checks and the error codes they give are listed in the decoder
note. In this release encode jobs, HARQ combining and early state decision are
not built, and a job that asks for one ends with a parameter error.

Completion
----------

============== ====== ============= ==========================================
word           bits   field         meaning
============== ====== ============= ==========================================
0 ``RESULT``   7:0    STATUS        status code, below
               9:8    STOP          0 none, 1 CRC, 2 sign stability, 3 limit
               11:10  CRC           0 not checked, 1 pass, 2 fail
               12     SB_INVALID    the output soft buffer may be partly
                                    written
               13     HALT          dispatch halted after this job
               20:16  HALF_ITERS    half-iterations whose decisions were
                                    output
1 ``CYCLES``   31:0   CYCLES        cycles from the first LLR read request to
                                    the completion, 0 for a job that failed
                                    at dispatch
2 ``TAG``      31:0   TAG           the descriptor's tag
3 to 13        31:0   ACCESS[m]     SRAM access counter m, below
14 to 15              reserved      read as zero
============== ====== ============= ==========================================

=== ================ ==================================================
m   name             counts
=== ================ ==================================================
0   ``LLR_RD``       LLR buffer-set word reads
1   ``LLR_WR``       LLR buffer-set word writes
2   ``EXTR_RD``      extrinsic-memory word reads
3   ``EXTR_WR``      extrinsic-memory word writes
4   ``METRIC_RD``    forward-metric array reads
5   ``METRIC_WR``    forward-metric array writes
6   ``DECIDED_RD``   decided-state memory word reads
7   ``DECIDED_WR``   decided-state memory word writes
8   ``BOUNDARY``     boundary-metric memory reads and writes
9   ``HARD``         hard-decision buffer reads and writes
10  ``DROPPED``      accesses of every class by half-iterations after
                     the one whose decisions were output
=== ================ ==================================================

Each counter counts the cycles in which a RAM wrapper of its class has its
enable high for the job, one per wrapper and cycle, and saturates at
0xFFFFFFFF. Counters 0 to 9 cover the job's load, the half-iterations 1 to
HALF_ITERS with the CRC sweeps of their hard decisions, and the output. The
work of a half-iteration that a CRC stop aborts or drops depends on when the
verdict arrives, so it is kept apart in counter 10. The rules that give each
counter exactly are in the access-counter section below. A job that ends
with a non-zero status reports every counter as zero.

============ ==================================================
status       meaning
============ ==================================================
0x00         decoded
0x01         parameter error, found at dispatch
0x02         (f1, f2) is not a permutation, found at dispatch
0x03         bank collision during decode
0x10 + ID    AXI SLVERR or DECERR on the stream with that ID
============ ==================================================

A job that ends by error reports stop reason 0, CRC 0 and half-iterations 0,
and writes no decoded bits, except that decoded bits already written before a
decoded-bit write error may remain. The soft-buffer-invalid and halt bits are
set on a job with SB_WRITE that ends with status 0x01 or 0x02 at dispatch or
with an AXI error on the LLR read, soft-buffer read or soft-buffer write
stream.

Memory formats
--------------

* Channel LLRs: E signed bytes ``e_0`` to ``e_{E-1}`` in transmission order,
  little-endian in the 64-bit beats. A positive value favours bit 0. -128 is
  read as -31, like every value beyond [-31, 31].
* Soft buffer: Ncb signed bytes, byte ``q`` holding circular-buffer position
  ``q``, nulls stored as zero.
* Decoded bits: ``ceil((K - F) / 8)`` bytes, bit ``n`` of the block after the
  filler in byte ``n / 8`` at bit ``n mod 8``, the last byte padded with
  zeros. Bytes after the last are not written.

Where requests meet
-------------------

* A host write to a descriptor slot that the block owns is refused with
  SLVERR, so a dispatched job never changes.
* A write to ``PERM`` while busy is refused. A job uses the table in force when
  its load starts.
* When an AXI4-Lite read and write are both pending, the write is served
  first. Each channel serves one access at a time.
* A completion word read below ``CQ_PI`` is final. A read at or beyond
  ``CQ_PI`` returns whatever the slot holds and may change.
* A job's load ends only after all its soft-buffer writes are acknowledged,
  and loads run one at a time in ring order, so a later job that reads the
  same soft buffer sees the new contents.
* A job's decoded-bit writes can overlap later jobs' reads. If a job's output
  buffer overlaps a later job's input, the order is free and the later job may
  read either value.
* Two jobs may write the same output buffer. Their writes land in ring order
  because outputs run one at a time in ring order.
