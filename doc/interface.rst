Interface
=========

Satun-TDEC takes turbo decode jobs from a 16-slot descriptor ring, moves every
data byte through one 64-bit AXI4 manager, and posts one completion per job in
ring order. The host programs it through a 32-bit AXI4-Lite subordinate and
sees one level interrupt. Everything runs on one clock with one synchronous
active-low reset.

The arithmetic of a decode is given in the decoder note, and this note gives
what is seen at the ports.

Ports
-----

=================== ====== ======= =============================================
port                dir    width   meaning
=================== ====== ======= =============================================
``i_clk``           in     1       clock, 64 MHz
``i_rst_n``         in     1       synchronous reset, active low
``i_test_mode``     in     1       forces every clock gate open for scan, tie
                                   low in function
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
``i_axil_araddr``   in     12      byte address, low two bits ignored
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

Every input but ``i_clk`` may change from 0.05 of the period after the rising
clock edge and must be settled 0.30 of the period after it, except
``i_rst_n``, which must be settled 0.10 of the period after the edge, as it is
when a synchronizer flop beside the block drives it. Every output holds its
value for 0.02 of the period after the edge and is settled 0.70 of the period
after it.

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
k0, which need not be. The strobes of a command form one run of byte lanes.
Inner beats are full, the first beat of a command can start above lane 0, and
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

All registers are 32 bits. Bytes not strobed keep their value. Bits outside
the fields of a register read as zero and are ignored when written. A
descriptor word reads back as written, and the job ignores its bits outside
the fields. An access to an address not listed, a write to a read-only
register, and every write refused by a rule below is answered with SLVERR and
changes nothing. A refused read returns zero.

A write takes effect in the cycle after the later of its AW and W handshakes,
and is seen from the cycle after that, so ``o_irq`` follows an
``IRQ_ENABLE`` write three cycles after the later handshake.
The rules below judge it against the state before that cycle's own updates,
so a ``CQ_CI`` write in the cycle that a job is posted cannot pass that job,
and a ``PERM`` write in the cycle that busy ends is refused.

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

``VERSION`` holds the major release in bits 31:16 and the minor release in
bits 15:0, so 0x00010000 reads 1.0.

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
that bit ANDed with ``IRQ_ENABLE`` bit 0, taken from a register, so it follows
a change of either bit one cycle later.

Dispatch halts after a job that asks for a soft-buffer write and ends with an
error before all its soft-buffer writes are acknowledged (including a parameter
error found at dispatch). Its completion has the soft-buffer-invalid and halt
bits set, and no later job starts until the host writes ``RESUME``. Writing
``RESUME`` while not halted has no effect, and a read of ``RESUME`` returns
zero.

No job is dispatched behind a job that can still halt dispatch, so at most
one job halts before the host resumes dispatch, and ``HALT`` names it. One
``RESUME`` write resumes dispatch. The write takes effect in the cycle after
the later of its AW and W handshakes. A halting completion that arrives in
that cycle or later keeps dispatch halted, and one that arrived earlier is
released by the write. At the ports, the completion of the oldest
unposted job arrives three cycles before the rise of ``o_irq`` that its
posting causes (with its interrupt bit and ``IRQ_ENABLE`` set), so a
``RESUME`` whose later handshake comes four or more cycles before that rise
leaves dispatch halted, and one that comes later releases it. Software should write
``RESUME`` only after ``CQ_PI`` has reached ``DISPATCH_IDX`` and the halted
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
note, and those of an encode job in section "Encode jobs" below. A decode job
with SB_WRITE clear must have E at most ``Ncb - 3 ND - 2F``, so it makes a
single walk of the circular buffer. With SB_WRITE set, E can be up to 32,767,
because the further walks read back the soft-buffer output.

Early state decision settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The threshold T (THRESH) and the start iteration S (START) trade SRAM
accesses against frames lost to wrong decisions, and a wrong decided state
stays for the job. Firmware should use these settings:

============================= ====== ====== ====================================
stop rules of the job         T      S      note
============================= ====== ====== ====================================
CRC stop, sign count 0        80     4      saves little, because the CRC stop
                                            ends most jobs first
CRC stop and sign count       80     4
sign count only               80     4
neither (iteration limit)     80     4
============================= ====== ====== ====================================

A lower threshold should not be used in any stop mode. At K = 6,144 and rate
1/3, T = 50 with S = 4 lost frames in the bit-exact model (``make
esd-study``) that the decoder without early state decision decodes, from -4.2
to -3.6 dB Es/N0 with the CRC stop, from -4.1 to -3.6 dB without a stop, from
-4.26 to -3.8 dB with the sign count of 3 alone, and at -4.26 dB with both
rules. T = 80 with S = 4 lost none of the same frames in any stop mode. A
threshold of 122 or more decides no stage. The measurements, their points and
the savings of each stop mode are in the accuracy note, sections "Frames lost
to early state decision" and "Saving under each stop rule".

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
                                    the completion (see below), 0 for a job
                                    that failed at dispatch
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
counter exactly are in section "Access counters" below. A job that ends
with a non-zero status reports every counter as zero.

============ ==================================================
status       meaning
============ ==================================================
0x00         decoded or encoded
0x01         parameter error, found at dispatch
0x02         (f1, f2) is not a permutation, found at dispatch
0x03         bank collision during decode
0x10 + ID    AXI SLVERR or DECERR on the stream with that ID
============ ==================================================

CYCLES is E - R, where R is the cycle in which ``ARVALID`` of the job's
first LLR read burst is first asserted and E is the cycle in which the job's
last stage completes it. A completion that waits behind older jobs to be
posted does not count the wait. For the oldest unposted job, E is the cycle
before the rise of ``o_irq`` that its posting causes.

When more than one stream of a job answers with an error, the status names
one of them, and which one is free. After an error
response the job's stage may still issue bursts it had already prepared,
and how many is free, but each lies inside the job's own buffers.

A job that ends by error reports stop reason 0, CRC 0 and half-iterations 0,
and writes no decoded bits, except that decoded bits already written before a
decoded-bit write error may remain. The soft-buffer-invalid and halt bits are
set on a job with SB_WRITE that ends with status 0x01 or 0x02 at dispatch or
with an AXI error on the LLR read, soft-buffer read or soft-buffer write
stream.

Access counters
---------------

A counter adds one for every RAM wrapper of its class and every cycle in which
that wrapper's read or write enable is high, so it counts exactly what the
macros or flop arrays see. Each access is counted for the job whose stage made
it, so the load, decode and output of overlapping jobs never mix. The counts
below follow from the job's parameters and from the decoder's own decisions
(decoder note, section "Early state decision"), and counters 0 to 9 do not
depend on the AXI4 timing.

=== ================ ===========================================================
m   counter          wrappers
=== ================ ===========================================================
0   ``LLR_RD``       systematic and parity-1 word, parity-2 word, per set and
                     bank (16)
1   ``LLR_WR``       the same 16
2   ``EXTR_RD``      even-row and odd-row half of each extrinsic bank (8)
3   ``EXTR_WR``      the same 8
4   ``METRIC_RD``    forward-metric array of each engine, read port (4)
5   ``METRIC_WR``    forward-metric array of each engine, write port (4)
6   ``DECIDED_RD``   decided-state memory of each engine (4)
7   ``DECIDED_WR``   the same 4
8   ``BOUNDARY``     boundary-metric memory of each engine, reads and writes (4)
9   ``HARD``         each bank of the two hard-decision buffers, reads and
                     writes (8)
10  ``DROPPED``      all of the above, by half-iterations after the last one used
=== ================ ===========================================================

The normalization and stage-input arrays of the engines, the column buffers
of rate recovery, the DMA buffers, the tail registers, the completion store
and the encoder's own buffers are in no class. An encode job reports zero in
every counter.

We write W = K / 4, NW = ceil(W / 32) and U = ceil(W / 4) for the job's block
size, H for its half-iterations used (``HALF_ITERS``), L for its CRC length,
S for its early-state-decision start iteration and WK for the walks of its
load (decoder note, section "Rate recovery"). R is the number of 32-bit
hard-decision words that hold positions F to K - 1. With ``b = floor(F / W)``
and ``r = F mod W``, it is ``R = (4 - b) NW - floor(r / 32)``.

The load writes each of the 3K set positions once per walk, systematic and
parity-1 as separate masked writes of word 1, so ``LLR_WR = 3 K WK``. The
twelve tail values go to registers and are not counted.

Half-iteration ``h`` of decoder ``d`` (1 for odd ``h``) adds:

================ =============================================================
counter          accesses in half-iteration ``h``
================ =============================================================
``LLR_RD``       K for odd ``h``, 2K for even ``h``
``EXTR_RD``      0 for ``h = 1``, K otherwise
``EXTR_WR``      K
``METRIC_RD``    K - D(h)
``METRIC_WR``    K - D(h)
``DECIDED_RD``   V(h) for ``h >= 2S + 1``, else 0
``DECIDED_WR``   G(h) for ``h >= 2S - 1``, else 0
``BOUNDARY``     4 (NW - 1) writes, and 4 (NW - 1) reads when ``h >= 3``
``HARD``         K writes, and R reads of the CRC sweep when L > 0
================ =============================================================

Here D(h) is the number of stages of decoder ``d`` that are decided at the
end of ``h``, whether earlier or in ``h``. G(h) is the number of
decided-state words, over the four engines, that hold a stage accepted in
``h``, and V(h) the number of words of decoder ``d`` that hold a stage decided
before ``h`` (the words whose used flag is set when ``h`` starts). Without
early state decision D(h), G(h), V(h) and both decided-state counts
are zero.

Counters 0 and 2 to 8 are the sums over ``h = 1`` to H. ``HARD`` is that sum
plus R, the reads of the output. Every half-iteration up to H has its CRC
sweep when L > 0, whether or not CRC stopping is on. Note that the first
half-iteration of a job reads no extrinsic word, because every field of it
would be taken as zero. Each decoder's first half-iteration reads no boundary
vector, since it starts from equiprobable vectors, but writes its own. A write
that waits in the extrinsic memory's holding register is counted once, when
it reaches the RAM.

With early state decision off the totals are:

* ``LLR_RD = K (H + floor(H / 2))``,
* ``EXTR_RD = K (H - 1)``, ``EXTR_WR = K H``,
* ``METRIC_RD = METRIC_WR = K H``,
* ``BOUNDARY = 4 (NW - 1) (2H - 2)`` for H of 2 or more, and 4 (NW - 1) for
  H = 1,
* ``HARD = K H + R`` plus ``H R`` when L > 0.

For example, K = 6,144 with F = 0, L = 24 and H = 12 gives R = 192, so
``LLR_RD`` = 110,592, ``LLR_WR`` = 18,432, ``EXTR_RD`` = 67,584,
``EXTR_WR``, ``METRIC_RD`` and ``METRIC_WR`` = 73,728, ``BOUNDARY`` = 4,136
and ``HARD`` = 76,224.

Dropped half-iterations
~~~~~~~~~~~~~~~~~~~~~~~

The CRC verdict of half-iteration H comes after its sweep, and by then
half-iteration H + 1 may be running or even finished. When the verdict stops
the job, H + 1 is aborted or its result is discarded, and every access it made,
of every class, goes to ``DROPPED`` instead of counters 0 to 9. It has no CRC
sweep. How far H + 1 got depends on when it could take a hard-decision buffer,
which can wait for the output of the previous job and so for the AXI4 timing,
so only bounds are given for this counter:

* ``DROPPED`` is zero unless the stop reason is CRC. A half-iteration after
  the iteration limit is never started, and neither is one after a
  half-iteration that the sign-stability rule will end.
* With a CRC stop, ``DROPPED`` is at most the accesses of a whole
  half-iteration H + 1 by the table above, with D(H + 1) = 0,
  G(H + 1) = V(H + 1) = 4U and no sweep.

Memory formats
--------------

* Channel LLRs: E signed bytes ``e_0`` to ``e_{E-1}`` in transmission order,
  little-endian in the 64-bit beats. A positive value favours bit 0. -128 is
  read as -31, like every value beyond [-31, 31]. Reads move whole beats, so
  the bytes after ``e_{E-1}`` in its beat are read as well and ignored.
* Soft buffer: Ncb signed bytes, byte ``q`` holding circular-buffer position
  ``q``, nulls stored as zero. A byte read from SB_IN is saturated to
  [-31, 31] like a channel LLR, and bytes at null positions are read but not
  used. Bytes at SB_IN and SB_OUT from offset Ncb on are never written. They
  are read only in the beat that holds byte Ncb - 1, and ignored.
* Decoded bits: ``ceil((K - F) / 8)`` bytes, bit ``n`` of the block after the
  filler in byte ``n / 8`` at bit ``n mod 8``, the last byte padded with
  zeros. Bytes after the last are not written.

Encode jobs
-----------

A descriptor with TYPE = 1 is an encode job. The encoder reads the K - F
information bits from ``LLR_ADDR``, encodes the block and writes E
rate-matched bits for the job's redundancy version to ``OUT_ADDR``. The
arithmetic is in the decoder note, section "Encoder and rate matching". The
encoder runs beside the decode pipeline, so encode jobs overlap with the
decode jobs around them, but they are dispatched and completed in ring order
with them, each exactly once, under the rules above.

=============== ===============================================================
field           use in an encode job
=============== ===============================================================
TYPE            1
IRQ             interrupt on completion
RV              redundancy version, which gives k0
K, F            block size from the LTE table, filler bits (below K)
F1, F2          QPP of the second constituent encoder
E               rate-matched bits to write, 1 to 32,767
NCB             circular-buffer length, KPI to KW
LLR_ADDR        information bits, a multiple of 8
OUT_ADDR        rate-matched bits, a multiple of 8
TAG             copied to the completion
=============== ===============================================================

The other fields (HARQ, SB_WRITE, MODE, CRC_STOP, ESD, ITER, SIGN, SCALE,
CRC_LEN, POLY, THRESH, START, SB_IN and SB_OUT) are ignored and are not
checked. The column permutation is the ``PERM`` table in force when the job
is dispatched.

An encode job is checked at dispatch and ends with ``STATUS_PARAM`` (0x01)
when K is not in the LTE table, F is not below K, f1 is not in 1 to K - 1, f2
is not in 0 to K - 1, E is zero, Ncb is outside KPI to KW, ``LLR_ADDR`` or
``OUT_ADDR`` is not a multiple of 8, or ``PERM`` is not a permutation of 0 to
31. A job that passes these checks and whose (f1, f2) is not a permutation
ends with ``STATUS_QPP`` (0x02). A job refused at dispatch reads and writes no
memory. E has no upper bound beyond its field, because an E above the non-null
positions of the circular buffer repeats bits.

* Information bits: ``ceil((K - F) / 8)`` bytes at ``LLR_ADDR``, bit ``n``
  of the information bits (block position F + n) in byte ``n / 8`` at bit
  ``n mod 8``. Bits of the last byte beyond K - F are ignored. The read moves
  whole 8-byte beats, so up to seven bytes after the last are read as well and
  ignored.
* Rate-matched bits: ``ceil(E / 8)`` bytes at ``OUT_ADDR``, bit ``e_n`` in byte
  ``n / 8`` at bit ``n mod 8``, the last byte padded with zeros. Exactly these
  bytes are written, and bytes after the last are not.

The encoder runs one encode job at a time in ring order. It reads all the
information bits of a job before it writes any output, and it starts the next
encode job only after every write response of the current one has arrived. An
encode job of K = 6,144 and E = 18,444 completes within 26,000 cycles of its
first read request.

A bus error ends an encode job and touches no other job:

* An SLVERR or DECERR on the encoder input read (ID 4) ends the job with
  status 0x14. Nothing has been written to the output buffer.
* An SLVERR or DECERR on the encoder output write (ID 5) ends the job with
  status 0x15. Each byte from ``OUT_ADDR`` to ``OUT_ADDR + ceil(E / 8) - 1``
  then holds either its old value or its encoded value, in any mix, and no
  byte outside that range is written.

An encode job never halts dispatch. Its completion has:

=============== ===============================================================
field           value
=============== ===============================================================
STATUS          0x00 when the bits were written, else as above
STOP, CRC       0
SB_INVALID      0
HALT            0
HALF_ITERS      0
CYCLES          cycles from the information-bit read request to the
                completion, counted as for a decode job, 0 for a job that
                failed at dispatch
TAG             the descriptor's tag
ACCESS[m]       0
=============== ===============================================================

Where requests meet
-------------------

* A host write to a descriptor slot that the block owns is refused with
  SLVERR, so a dispatched job never changes.
* A write to ``PERM`` while busy is refused. A job uses the table in force when
  its load starts.
* When an AXI4-Lite read and write are both pending, the write is served
  first. A write is pending once both its AW and its W have been presented.
  Each channel serves one access at a time.
* A completion word read below ``CQ_PI`` is final. A read at or beyond
  ``CQ_PI`` returns whatever the slot holds, RESULT bits 14 and 15 included,
  and may change.
* The soft buffer is read and written in walk order, bytes ``k0`` to
  ``Ncb - 1`` first and then bytes 0 to ``k0 - 1``. The first walk reads SB_IN
  in a HARQ job and no soft buffer in a first transmission. With SB_WRITE,
  every walk writes all Ncb bytes of SB_OUT once, and every walk after the
  first reads all Ncb bytes of SB_OUT back, with its first read issued after
  every write response of the walk before has arrived.
* SB_IN may equal SB_OUT. Each byte is then read before its combined value is
  written, so the job combines with the old contents. If the two buffers
  overlap without being equal, the order is free and the result is undefined.
  An LLR buffer that overlaps SB_OUT likewise gives an undefined result.
* A job's load ends only after all its soft-buffer writes are acknowledged,
  and loads run one at a time in ring order, so a later job that reads the
  same soft buffer sees the new contents.
* A job's decoded-bit writes can overlap later jobs' reads. If a job's output
  buffer overlaps a later job's input, the order is free and the later job may
  read either value.
* Two decode jobs may write the same output buffer. Their writes land in ring
  order because outputs run one at a time in ring order. The same holds for
  two encode jobs, because the encoder runs one job at a time.
* An encode job and a decode job run at the same time. If the buffer one of
  them writes overlaps a buffer the other reads or writes, the order is free,
  whichever comes first in the ring.
