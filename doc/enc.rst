Encoder
=======

``stn_enc`` runs the encode jobs of the ring beside the decode pipeline. It
reads the information bits of one job, runs both constituent encoders with
their termination, and writes the rate-matched bits for the job's redundancy
version, all as the decoder note defines them (section "Encoder and rate
matching"). The encoder has its own three bit buffers and its own one-lane
``stn_qpp``, so it shares nothing with the decoder except the DMA and the
column table of ``stn_csr``.

The unit is split into these modules, in ``rtl/enc`` (file list
``rtl/enc/enc.f``):

=========================== ================================================
module                      contents
=========================== ================================================
``stn_enc_pkg``             buffer shapes, job and geometry types, RSC step
                            and tail functions
``stn_enc``                 job control, geometry, stream commands, buffers,
                            the one-lane QPP
``stn_enc_input``           read beats aligned behind the filler into the
                            information-bit buffer
``stn_enc_trellis``         both encoders and their tails, coded-bit writes
``stn_enc_walk``            bit selection over the circular buffer, one
                            column chunk per cycle
``stn_enc_pack``            kept bits packed into 64-bit beats, cut at E,
                            output FIFO
=========================== ================================================

``stn_sched_encode`` in ``rtl/sched`` is the scheduler's side of the unit. It
takes a checked encode job from dispatch, opens the encoder's clock gate,
starts the job, and turns the done pulse into a report.

Job flow
--------

A job runs through four phases, one after the other.

#. Read. The read command for ``ceil((K - F) / 8)`` bytes and the QPP setup
   (118 cycles) start together. Each beat is shifted by ``F mod 64`` and
   written as one word of the information-bit buffer, starting at word
   ``F / 64``, so bit ``n`` of the input lands at block position ``F + n``.
   One more word is written after the last beat when ``F mod 64`` is not
   zero. Words wholly below F are never written, and every filler position is
   read as zero by comparing the position with F.
#. Trellis. Encoder 2 takes ``c[pi(k)]``, one bit a cycle, from a random read
   of the buffer at the address the QPP lane gives. Encoder 1 takes ``c[k]``
   from a 64-bit word register. It needs a new word every 64 bits, and that
   fetch takes the buffer port for one cycle, so the QPP lane pauses once
   every 64 cycles. Each encoder writes one coded bit a cycle with a bit mask.
   When both have finished, four more cycles write the twelve tail bits.
#. Rate matching. The walk reads one chunk a cycle and the packer emits a
   beat whenever 64 bits have gathered. The write command for
   ``ceil(E / 8)`` bytes is issued at the start of the phase.
#. End. After the write stream's done pulse the encoder drains whatever is
   left in the packer, waits for the QPP setup if a read error cut it short,
   and pulses done with the status.

Coded-bit buffers
-----------------

The coded bits are stored by sub-block column so that the walk can read the
interleaved order straight out. Sub-block position ``i`` (``i = ND + k`` for
stream bit ``k``) is column ``i mod 32`` and row ``i / 32``. A buffer word
holds eight consecutive rows of one column, at address
``32 (row / 8) + column``, with row ``r`` in bit ``r mod 8``. These are plain
bit fields of ``i``, so no address needs arithmetic.

* The systematic and parity-1 buffer holds ``d0`` in bits 7:0 and ``d1`` in
  bits 15:8 of each word.
* The parity-2 buffer holds ``d2`` one position down, at ``(i - 1) mod KPI``.
  Column P of this buffer then reads out ``y2[(P + 32 r + 1) mod KPI]``, the
  shifted column that the sub-block interleaver uses for stream 2.

The ND dummy positions are never written. The filler positions of ``d0`` and
``d1`` are written like the others but never sent, because the walk skips
both kinds of null by position.

Walk
----

The walk keeps the circular-buffer position of its chunk, the half (systematic
or parity), the column and the chunk of eight rows. ``k0`` is a multiple of R,
so every walk starts at row 0 of a column, and so does every wrap from Ncb to
position 0. A systematic chunk is eight positions of ``d0``. A parity chunk is
sixteen positions, parity-1 and parity-2 of the same eight rows interlaced as
in the circular buffer. The last chunk of a column holds ``R mod 8`` rows when
R is not a multiple of 8.

Each position of a chunk is kept unless it is:

* a null of streams 0 and 1, that is a row below ``(ND + F) / 32``, plus one
  when the column's permutation entry P is below ``(ND + F) mod 32``,
* a null of stream 2, that is row 0 when ``P < 31`` and ``P + 1 < ND``, or the
  last row when ``P = 31`` and ND is not zero,
* at or beyond Ncb.

``ceil(Ncb / 8R)`` is found by comparing Ncb with ``8R j`` for ``j = 4`` to
12, so ``k0`` needs one small product and no division. The walk counts the
kept positions it has sent and stops once they reach E. When E exceeds the
kept positions of a turn, the walk simply goes round again.

The packer squeezes the kept bits of a chunk together, takes no more than the
bits still owed up to E, and appends them to a 64-bit accumulator. A full
accumulator goes to an eight-entry FIFO as one beat, and the last beat is
flushed with zeros above E. The walk issues a chunk only while the FIFO holds
four beats or fewer, because the three chunks in flight and the flush can add
four.

Timing
------

For K = 6,144 and E = 18,444 (rv 0, 1 and 2) the unit testbench (``make
test-enc``), with 30% of the stream cycles idle, measures these phases on
seeds 1 and 2:

=================== =========== ==============================================
phase               cycles      what sets it
=================== =========== ==============================================
geometry            3
read                227 to 243  96 beats, with the QPP setup beside it
trellis             6,247       K, one pause per 64 bits, the tails
rate matching       1,605 to    about 62 columns of 25 chunks, and the last
                    1,615       write responses
drain and end       2
total               8,092 to    from the accepted read command to done,
                    8,106       against the 26,000 of the interface note
=================== =========== ==============================================

The trellis is the bulk of it, because the one QPP lane gives one interleaved
address a cycle. At the top level, ``make latency-enc`` reads 8,057 to 8,063
cycles from the completions of four such jobs run back to back (seed 1).

A job with a large E relative to a small buffer takes longer. K = 40 with
E = 32,767 and Ncb = KPI = 64 takes 29,312 cycles in ``make test-enc``,
because R is 2 there, so each chunk holds only two positions.

Memories
--------

=================== =========== ============================ ====================
buffer              words       SG13G2 macro                 accesses per job
=================== =========== ============================ ====================
information bits    96 x 64     ``1P_256x64``                ``ceil((K - F) / 64)``
                                                             writes, about
                                                             ``K + K / 64`` reads
systematic and      800 x 16    ``1P_1024x16``               K + 4 single-bit
parity-1                                                     writes (two bits),
                                                             one read per chunk
parity-2            800 x 8     ``1P_1024x8``                K + 4 single-bit
                                                             writes, one read per
                                                             parity chunk
output FIFO         8 x 64      flops (``stn_fifo``)         one push and one pop
                                                             per beat
=================== =========== ============================ ====================

The sizes follow from K = 6,144 alone (R = 193 rows give 25 chunks of eight
rows, times 32 columns). Every buffer enable is high only in a cycle with an
access and is held low in reset. The encoder's clock gate is open from the
start pulse through the done pulse, and in reset.

Each coded bit costs one masked write, because consecutive bits of a stream
fall into different columns. Gathering eight rows before writing would cut
those writes eightfold at the price of two 256-bit staging registers per
stream. The energy of either choice has not been measured.

Ports
-----

=================== ====== ========== ==============================================
port                dir    width      meaning
=================== ====== ========== ==============================================
``i_clk``           in     1          gated encoder clock
``i_rst_n``         in     1          synchronous reset, active low
``i_start``         in     1          pulse, starts the job in ``i_desc``
``i_desc``          in     ``desc_t`` checked descriptor, sampled with the start
``i_perm``          in     32 x 5     column table, sampled with the start
``o_busy``          out    1          from the start to the done pulse
``o_done``          out    1          pulse, the job is over
``o_status``        out    8          with done: OK, ``STATUS_AXI_ENC_RD`` or
                                      ``STATUS_AXI_ENC_WR``
``o_rd_*``,         out,   as read    client side of ``stn_dma`` read stream 2
``i_rd_*``          in     stream 2
``o_wr_*``,         out,   as write   client side of ``stn_dma`` write stream 2
``i_wr_*``          in     stream 2
=================== ====== ========== ==============================================

The stream ports are those of the microarchitecture note (section "stn_dma
streams") without the aborts, which ``stn_top`` ties low. Read beats are
always accepted. From the write stream's done pulse on, no beat is offered,
because the stream may end early on an error.

Errors and reset
----------------

A read error ends the job before the trellis, so nothing is written. A write
error ends the job at the done pulse of the write stream, and the drain then
throws away the beats still in the packer. The next encode job starts clean
from either. Reset returns every phase to idle, empties the FIFO and abandons
the job. The encoder accepts a start in the first cycle after reset.

Assertions
----------

The modules assert that a job starts only when idle, that read beats and done
pulses come only in the phases that expect them, that the trellis never makes
a natural and an interleaved read in one cycle and never reads beyond K, that
coded positions stay below KPI, that no buffer sees a read and a write in one
cycle, that the one-lane QPP never flags a collision, that the walk stays
below Ncb and inside its column, that a beat is pushed only into a FIFO with
room, that no more than E bits are taken, and that the walk and the packer
are idle once the job ends. A read or write command stays valid with the
same address and length until it is accepted (``a_rd_cmd_held``,
``a_wr_cmd_held``), and a write beat stays valid with the same data until it
is taken or the write stream's done pulse ends the command
(``a_wr_data_held``). ``stn_sched_encode`` asserts that it takes only
encode jobs, reports only the three encoder statuses, keeps the clock open
while the encoder is busy, and holds its report until it is taken.

Verification
------------

``make test-enc`` builds ``dv/unit/enc`` with Verilator (``--timing
--assert``) and runs seeds 1 and 2 with ``+verilator+rand+reset+2``. The
testbench drives ``stn_enc`` through behavioural models of the two stream
clients with random gaps on both sides, and compares every output byte with
the reference model (``stn_channel::encode`` and
``stn_channel::rate_match``). The model's rate matcher stops after four turns
of the circular buffer, so where E needs more, the testbench walks the
model's circular-buffer map (``stn_rm_model::cb_map``) itself and checks that
walk against the rate matcher over three turns first. Sixteen bytes on each
side of the output must stay unchanged.

=================== ============================================================
case                what it shows
=================== ============================================================
k40_filler, k40,    K = 40 with F = 8, 0 and 24, every rv, Ncb = KW and
k40_short_ncb       Ncb = KPI + 17
e_sweep             every E from 60 to 140 at K = 40 and from 120 to 136 at
                    K = 1,056, so the last beat holds every count of bits
k6144, k6144_rv2    K = 6,144, E = 18,444, with the cycle count
k40_repeat,         E up to 512 times Ncb (K = 40, Ncb = KPI, E = 32,767), Ncb
k1024_repeat,       below KW
k104_repeat
random (40 jobs)    random K of the table, F up to K - 1, every rv, Ncb from KPI
                    to KW, E up to three times Ncb, shuffled column tables, no
                    gaps or 50% gaps
read_error_*        error on the first or the 18th beat: status 0x14, output
                    untouched, no write command, then a clean job
write_error_*       error on the first, the 151st or the last beat: status 0x15,
                    each output byte old or new, nothing outside, then a clean
                    job
cut_by_reset,       reset of one to three cycles in the read, trellis and rate
after_reset         matching phases of a K = 6,144 job, quiet outputs in the
                    first cycle after it, and a job started in that cycle
=================== ============================================================

Both seeds pass with 516 checks each (168 jobs). Six one-line faults, which
were deliberate test bugs each applied to a copy of the RTL, were all caught
on seed 1: a swapped tail bit, a parity-2 null kept, filler read from the
buffer, a parity-2 position beyond Ncb kept, a missed flush of a one-bit last
beat (caught only once the E sweep was added), and a QPP lane stepped during
the natural fetch. No formal proof covers this unit. Its line and branch
coverage is given in the coverage note, section "Results", and its area and
layout in the implementation note, sections "Area by unit" and "Layout
results".
