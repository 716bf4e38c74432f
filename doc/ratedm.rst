Rate recovery
=============

``stn_ratedm`` turns the channel LLRs of one code block into the three decoder
streams of a free LLR set in ``stn_llrmem``. For a retransmission it adds each
new LLR to the stored soft-buffer byte of its position, and when the job asks
for it, it writes the combined soft buffer back to memory. It walks the whole
circular buffer from ``k0``, wrapping at Ncb, in the order of the decoder note
(section "Rate recovery"), and walks it again while channel bytes are left.

The unit is split into these modules, in ``rtl/ratedm``:

=========================== ================================================
module                      contents
=========================== ================================================
``stn_ratedm_pkg``          widths, geometry types, column geometry function
``stn_ratedm``              job control, ``k0``, stream commands, errors
``stn_ratedm_ring``         byte ring between the LLR read stream and walk
``stn_ratedm_sbread``       soft-buffer read commands and their byte ring
``stn_ratedm_walk``         column sequence and the four walk stages
``stn_ratedm_colbuf``       column buffers and their drain to the load ports
``stn_ratedm_sbpack``       soft-buffer beats for the two write commands
``stn_ratedm_tail``         the twelve tail values and the tail port
=========================== ================================================

Walk
----

We walk 64 columns: the 32 columns of the systematic sub-block, then 32 parity
columns that each hold parity-1 and parity-2 of the same column interlaced, as
in the circular buffer. ``k0 = R (2 ceil(Ncb / 8R) rv + 2)`` is always an even
multiple of R, so the walk starts at the top of a column. For rv 0 it starts
at systematic column 2 without further work. For other versions a loop adds
8R until it reaches Ncb (at most 12 cycles), and ``k0`` follows by shifts and
adds. Positions from Ncb to KW are walked like the others. They take no byte,
are not written to the soft buffer, and give zero in the set. The walk then
wraps to position 0 and ends at ``k0``.

Nothing is divided. R is ``(K + 35) >> 5``, and the per-job thresholds
``ND + bW`` (b = 0 to 3), ``ND + K`` and ``ND + F`` are split into a row
(``>> 5``) and a 5-bit remainder. For a column with permutation entry P, the
first row at or above a threshold is the row part plus one when the remainder
is above P, and that row's bank row is ``(P - remainder) mod 32``. Parity-2
uses P + 1, and for P = 31 its last row wraps to position 0, which is a null
because ND is at least 4. The geometry of the next column is computed while
the current one is walked, so a column change costs no cycle.

A group of positions is formed every cycle. It holds up to eight systematic
rows or up to four parity rows (eight positions), and never crosses a region
boundary of a stream, where the regions are dummy nulls, banks 0 to 3 and the
tail row. Filler rows sit at the top of bank 0 and need no boundary. Every
position is one of:

* null (dummy, or filler of streams 0 and 1): no byte, soft-buffer value 0,
  set value 31 for systematic filler and 0 for parity-1 filler,
* beyond Ncb: no byte, no soft-buffer byte, set value 0,
* data: the next channel byte while any remain, else 0.

The walk has four stages. A0 forms the group, A1 issues it once both rings
hold its bytes and the soft-buffer packer has room, B gathers the bytes and
forms the values, and C writes the column buffers, the tail registers and the
packer. The value of a data position is the saturating sum of the stored byte
and the new one. The stored byte is zero in the first walk of a first
transmission.

Channel bytes
-------------

The ring holds four memory words of saturated 6-bit values, indexed by byte
address, so a beat always fills one aligned word and the first and last beats
can be partial. A1 takes up to eight bytes from any offset. The ready toward
the stream is a register that is set while a word is free, so the stream's
ready path does not depend on the walk. The single read command of E bytes is
issued at the start pulse.

Column buffers
--------------

A column spreads its rows over the four banks, row r landing in bank
``floor(n / W)`` at bank row ``n mod W`` with ``n = 32r + P - ND``. Bank b
receives a run of consecutive rows, its slots t = 0, 1, 2, and so on, at bank
rows ``32t + offset``. We drain slot t of all four banks in one cycle, which
is four values a cycle for a systematic column and eight for a parity column
(parity-1 on word 1, parity-2 on word 2).

=================== ==========================================================
item                value
=================== ==========================================================
RAMs                8 ``stn_ram_2p``, 96 x 6 bits (flops), two sets of four
                    sub-banks
buffers             two columns, 48 slots of each bank
placement           slot t of bank b in sub-bank ``(b + t) mod 4``
systematic          set ``t[2]``, address ``{t[5:3], t[1:0]}``
parity              parity-1 in set 0, parity-2 in set 1, address t
=================== ==========================================================

With this placement the drain reads the same address in four different RAMs,
and any eight consecutive systematic slots or four consecutive parity slots of
one bank fall in different RAMs, so a group writes each RAM at most once. Only
the RAMs of the banks still draining are read. The drain of a buffer copies
its descriptor at the first slot, so the walk may claim the buffer again while
at most three of its slots remain to be read. The walk's first write comes
three cycles after the claim at the earliest, so the read and the write never
meet.

Tail rows are at most one per column and stream. They go to twelve tail
registers and leave on the tail port, one a cycle. All ``3K`` set positions
and the twelve tails are written exactly once in every walk.

Stored soft buffer
------------------

A walk that combines reads the soft buffer with two commands on the
soft-buffer read stream, ``[k0, Ncb)`` from ``base + k0`` and then ``[0, k0)``
from ``base``. The second command is offered as soon as the first is
accepted, so the DMA issues its bursts right behind those of the first and
the wrap costs no read latency. The base is
``sb_in_addr`` in the first walk of a HARQ job and ``sb_out_addr`` in every
later walk. The bytes are saturated to [-31, 31] on entry into a ring of four
memory words. Every position below Ncb takes one stored byte, nulls included,
and the positions of a group that lie below Ncb always start at its lane 0,
so the walk gathers them at the ring pointer plus the lane number. The second
command starts in a new word, so the read pointer skips the rest of the last
word of the first command. The ready toward the stream is a register, like
that of the channel byte ring.

Both read streams share the 8 bytes a cycle of the AXI4 read data. Each of
the two DMA read buffers holds eight bursts, so either stream alone can keep
the eight outstanding reads busy while the walk takes up to 8 bytes a cycle
from each ring.

Repeated walks
--------------

A walk ends when its groups have left the pipeline, the column buffers and
the tail port are drained, both read commands of a combining walk are done,
and with ``sb_write`` both write commands have reported done. If channel
bytes are left, the unit starts the next walk from ``k0`` with the same
geometry, and that walk reads back ``sb_out_addr``. Every write response of
the walk before has arrived by then, so the read sees the new values. A job
that repeats must have ``sb_write`` set, which the dispatch check makes sure
of, and an assertion checks it here.

Every walk writes all ``3K`` set positions and the twelve tails once, so the
set ends with the values of the last walk and the load makes ``3K WK`` set
writes in ``WK`` walks. Writing the set in every walk costs nothing in time,
because the reads limit a combining walk, and it saves a count of the non-null
positions, which the unit would need to know which walk is the last.

Soft buffer
-----------

With ``sb_write`` set, every walk issues two write commands: ``[k0, Ncb)`` at
``sb_out_addr + k0`` once the walk starts, and ``[0, k0)`` at ``sb_out_addr``
as soon as the first one is accepted. The DMA takes the second command once
the bursts of the first have all been granted, so the two halves are written
back to back and only the last write response of the walk is waited for.
The packer offers the beats of the second command only after the DMA has
accepted it. The packer places each byte in the lane of its
address and pushes whole words into an 8-entry FIFO, tagged with the command.
A1 reserves FIFO entries for the beats a group will make. A group that ends a
command with bytes in two words pushes the second word a cycle later, and the
next group with soft-buffer bytes waits that cycle. ``o_sb_write_issued`` is
set when the first write command is accepted.

Completion and errors
---------------------

``o_done`` pulses at the end of the walk that takes the last channel byte,
once the LLR read has reported done. With ``sb_write`` every write response
of the job has arrived by then.

=============================== ===================== ===========================
error                           status                other streams
=============================== ===================== ===========================
LLR read done with error        ``STATUS_AXI_LLR_RD`` every running command is
                                                      aborted
soft-buffer read done with      ``STATUS_AXI_SB_RD``  every running command is
error                                                 aborted
write done with error           ``STATUS_AXI_SB_WR``  every running command is
                                                      aborted
=============================== ===================== ===========================

Any error stops the walk, the drain and the tail port at once, and no new
command is issued. ``o_done`` follows when every stream has reported done.
The first error decides the status, and errors of one cycle rank in the order
of the table. The set is then partly written and the
scheduler discards the job. One abort pulse ends every command that the DMA
stream holds. A command that is waiting for its ready is held until it is
accepted and then aborted with a pulse of its own, so a stream can see two
aborts in one job.

Reset is synchronous and resets all control state. While ``i_rst_n`` is low
every valid and ready output is low and no RAM is written. A start in the
first cycle after reset is served.

Ports
-----

============================ ===== ============================================
port                         dir   meaning
============================ ===== ============================================
``i_start``, ``i_desc``      in    start pulse and job, of which K, F, E, Ncb,
                                   rv, ``harq``, ``sb_write``, ``llr_addr``,
                                   ``sb_in_addr`` and ``sb_out_addr`` are used
``i_perm``                   in    32 x 5-bit column permutation, sampled at
                                   the start pulse
``o_busy``                   out   from the start pulse to the done pulse
``o_done``, ``o_status``     out   done pulse, OK or the AXI stream error
``o_sb_write_issued``        out   a soft-buffer write command was accepted
``o_llr_*``, ``i_llr_*``     both  DMA read stream 0 (channel LLRs)
``o_sb_rd_*``, ``i_sb_rd_*`` both  DMA read stream 1 (stored soft buffer)
``o_sb_*``, ``i_sb_*``       both  DMA write stream 0 (soft buffer)
``o_ld1_*``, ``o_ld2_*``     out   per bank, word 1 (SYS or PAR1) and word 2
                                   (PAR2) writes toward ``stn_llrmem``
``o_tail_*``                 out   tail writes, index ``4 * stream + (n - K)``
============================ ===== ============================================

Results
-------

The load budgets are for K = 6,144, E = 18,444 and Ncb = 18,528 with
``sb_write``, and ``make test-ratedm`` measures them (section
"Verification"). A first transmission at rv 0 is counted from the start pulse
to the done pulse. A retransmission, which also reads the 18,528 stored bytes,
is counted from the acceptance of the LLR read command to the done pulse.

=============================================== ======== ===============
run                                             budget   cycles
=============================================== ======== ===============
first transmission, ``stn_dma`` and AXI4 memory 3,200    3,146
first transmission, behavioural stream model    3,200    3,145
retransmission rv 0, ``stn_dma`` and memory     4,800    4,709
retransmission rv 2, ``stn_dma`` and memory     4,800    4,684
=============================================== ======== ===============

The AXI4 memory answers in the cycle after each address and never holds a
ready low. The behavioural model gives the first read beat 4 cycles after the
command and the write done 20 cycles after the last beat.

A first transmission is limited by the drain of four values a cycle in the
systematic half (48 cycles a column) and by the 8 bytes a cycle of the read
stream in the parity half (49 cycles a column, 193 rows in groups of four). A
retransmission reads 36,972 bytes through the one 64-bit read channel, which
takes at least 4,622 cycles, so the retransmission budget leaves about 2% for
set-up and the last write responses. With this one-cycle memory the command
change at the wrap cost nothing before either, so these figures did not move
when the second commands were issued early.

Of the unit's flip-flops, 4,608 hold the column buffers. The area and
flip-flop count of the unit from ``make synth`` are in the implementation
note, section "Area by unit".

Verification
------------

``make test-ratedm`` builds ``dv/unit/ratedm/tb_stn_ratedm.sv`` twice. The
first build drives the unit with behavioural stream models (random ready and
valid gaps, random latencies, an error on a chosen read beat or write beat)
and runs on seeds 1 to 3. The second build puts ``stn_dma`` and a one-cycle
AXI4 memory behind the unit and measures the budgets. The expected set values,
tails and soft-buffer bytes are computed in the testbench from the decoder
note, walk by walk, and ``stn_rm_model::recover`` of the reference model must
give the same values for every job.

The testbench checks that every set position and tail is written exactly once
per walk, that no row at or above W is written, that SB_OUT holds the expected
bytes, that a separate SB_IN and the bytes around both buffers are unchanged,
and the command counts and addresses. It also checks that every read-back is
issued after all write commands of the walk before have finished, the aborts
after an error, and that done comes only after every stream is done. Each
command gets at least one abort and at most two aborts come in a job,
because a second command that was waiting at the error is aborted on its
own once accepted. The behavioural stream models take one command at a time,
so the two halves of a walk are held by one stream together only in the
``stn_dma`` build and in the top-level tests.

=========================================================== =================
case                                                        checks per seed
=========================================================== =================
saturating sum over every pair of LLRs                      1
budget, K = 6,144 (fails above 3,200 cycles)                2
every rv at K = 40, 512, 1,056, 3,200, 6,144                20
filler, firmware permutations                               4
Ncb below KW, with and without filler                       6
E below the non-null count, E = 1                           4
byte addresses not word aligned                             8
random K, F, E, Ncb, rv, ``sb_write``                       40
HARQ in rv order 0, 2, 3, 1, saturating, one in place       15
random HARQ, SB_IN equal to SB_OUT or not, any ``sb_write`` 30
E of N, N + 1, 2N (N non-null) and up to 300 Ncb, HARQ      21
LLR read error (beat 0 and part-way)                        3
LLR read error in each cycle of the set-up                  24
soft-buffer write error (either command)                    3
soft-buffer write error in a second walk                    2
soft-buffer read error, first walk and read-back            6
reset mid-job and mid-repetition, a start after it          4
through ``stn_dma``: budgets, rv, HARQ, repetition          13 (second build)
=========================================================== =================

All 193 checks pass on each of seeds 1 to 3 and the ``stn_dma`` build passes
its 13. Seeds 4 to 30 were run once without a failure on the RTL that waited
for the first command's done, and seeds 4 to 9 on the RTL that issues both
commands of a walk back to back. The checks were
shown to fail on deliberate test bugs, a sample of one-line faults of the
first-transmission path (filler value, tail index, head lane, beyond compare,
abort, status, reclaim lead, ring ready, group size, parity-2 wrap row,
double-beat wait) and of the combining path (stored byte forced to zero,
read-back from SB_IN, no skip to the second read command, read error reported
as a write error, next walk before the write responses). No formal proof
covers this unit. Its line and branch coverage is given in the coverage note,
section "Results".
