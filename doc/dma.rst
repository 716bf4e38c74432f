DMA
===

``stn_dma`` is the block's only AXI4 manager. It serves three read streams and
three write streams, each with its own AXI ID, and turns every client command
into INCR bursts of at most 16 beats of 8 bytes. A read burst goes out only
when its stream has reserved buffer room for all its beats, so ``o_axi_rready``
is high whenever the block is out of reset. A write burst goes out only when
all its data sits in the stream's buffer. Every AXI output is driven from a
register, except RREADY and BREADY, which follow the reset. The handshake
outputs are also held low while ``i_rst_n`` is low.

The client interface is the one of the microarchitecture note (section
"stn_dma streams"). The AXI4 ports are those of the interface note.

Streams
-------

====== ============ ====== ================ ============
array  stream       AXI ID buffer (beats)   client
====== ============ ====== ================ ============
rd 0   channel LLR  0      128              stn_ratedm
rd 1   soft buffer  1      128              stn_ratedm
rd 2   encoder in   4      16               stn_enc
wr 0   soft buffer  2      32               stn_ratedm
wr 1   decoded bits 3      16               stn_sched
wr 2   encoder out  5      16               stn_enc
====== ============ ====== ================ ============

The two large read buffers hold eight full bursts each, so the LLR stream or
the soft-buffer stream alone can keep all eight read bursts in flight.

Client ports
~~~~~~~~~~~~

Every stream port is a packed array indexed by the stream number.

==================== ====== =========== ==========================================
port                 dir    width       meaning
==================== ====== =========== ==========================================
``i_rd_cmd_valid``   in     3           read command
``o_rd_cmd_ready``   out    3           the stream takes a command (below)
``i_rd_cmd_addr``    in     3 x 32      any byte address
``i_rd_cmd_bytes``   in     3 x 16      1 to 65,535
``o_rd_valid``       out    3           read beat
``i_rd_ready``       in     3
``o_rd_data``        out    3 x 64      lane i is the byte at the word address
                                        plus i
``o_rd_last``        out    3           last beat of the command
``o_rd_done``        out    3           pulse, the oldest command is finished
``o_rd_err``         out    3           with done, an error response was seen
``i_rd_abort``       in     3           pulse, stop every command held
``i_wr_cmd_valid``   in     3           write command
``o_wr_cmd_ready``   out    3           the stream takes a command (below)
``i_wr_cmd_addr``    in     3 x 32      any byte address
``i_wr_cmd_bytes``   in     3 x 16      1 to 65,535
``i_wr_valid``       in     3           write beat
``o_wr_ready``       out    3
``i_wr_data``        in     3 x 64      lanes outside the command are ignored
``o_wr_done``        out    3           pulse after the oldest command's last
                                        write response
``o_wr_err``         out    3           with done, an error response was seen
``i_wr_abort``       in     3           pulse, stop every command held
==================== ====== =========== ==========================================

Commands and bursts
-------------------

A command of ``n`` bytes from byte address ``a`` moves
``ceil(((a mod 8) + n) / 8)`` beats, starting at the word ``a - (a mod 8)``.

The stream cuts its command greedily. From word address ``w`` with ``b`` beats
left, the next burst has ``min(16, b, (4096 - (w mod 4096)) / 8)`` beats, so a
burst ends at a 4 KB boundary only when it would otherwise cross it. For
example, 300 bytes from 8 bytes below a boundary become bursts of 1, 16, 16
and 5 beats. ``AxLEN`` is the beat count minus one, ``AxSIZE`` is 3,
``AxBURST`` INCR, ``AxCACHE`` 4'b0011 and ``AxPROT`` 0.

Command queue
-------------

A stream holds at most two commands. It holds a command from the cycle after
the command is accepted up to its done pulse, and in the cycle of the done
pulse the command no longer counts. The bursts of the second command are
issued as soon as the first one has issued its last burst, so a client that
gives its next command early does not wait for the read or response latency
of the one before.

* ``o_rd_cmd_ready`` is high when the read stream holds no command, or holds
  one that will issue no further burst, either because every burst of it has
  been granted or because it was ended by an error response or an abort.
* ``o_wr_cmd_ready`` is high when the write stream holds no command, or holds
  one whose bursts have all been granted. Every beat of that command has then
  been taken from the client. A write command that an error response or an
  abort ends before its last burst is granted keeps the ready low until its
  done pulse.
* Both are high from the first cycle after reset and low while ``i_rst_n``
  is low.

Every accepted command gets exactly one done pulse, and the done pulses come
in the order in which the commands were accepted, at most one per cycle. The
bursts of a stream go out in command order, so the R beats and B responses
of its ID, which the subordinate returns in burst order, belong to the
commands in that order too.

* A read stream hands over the beats of its commands in order, and
  ``o_rd_last`` marks the last beat of each. The done pulse of a command comes
  in the cycle after its last beat is taken, and the first beat of the next
  command can be offered in that same cycle.
* A write stream takes the beats of its commands in order. The first beat of
  the second command is taken at the earliest in the cycle after the command
  is accepted. The done pulse of a command comes two cycles after the
  registered write response of its last burst, once its bursts have all sent
  their W beats.

Errors, aborts and the rest of the contract apply to each command on its
own:

* An SLVERR or DECERR ends the command that the R beat or B response belongs
  to, and no other command. ``o_*_err`` is high with the done pulse of a
  command exactly when an error response came for one of its own bursts. The
  other command held by the stream runs on, and so do the other streams.
* ``i_*_abort`` ends every command that the stream holds in that cycle. A
  command accepted in the same cycle is not ended by it, and an abort in a
  cycle in which the stream holds no command has no effect.
* A command that an error or an abort ends still has every outstanding R beat
  and B response of its bursts accepted before its done pulse, as below, and
  nothing of it is left on the bus or in the address register at its done.

The rules of the interface note for IDs, burst order and errors are
unchanged. In particular an error response still ends exactly the command,
and so the job, that it answers, provided that a client gives a command of a
new job only when the commands of the job before are finished or belong to
the same job. Every client of the block keeps to that. ``stn_ratedm``, the only
client that queues commands, gives the two halves of a walk back to back and
runs one load at a time.

Two commands per stream do not hide a read latency longer than the bursts of
one command. Back-to-back commands shorter than the read latency, such as the
16-beat reads of the encoder, still leave the stream waiting. The
``pipelined`` case of ``make test-dma`` leaves the encoder read out of its
timing check for this reason.

Read path
---------

Each read stream keeps a credit count of free buffer entries. A burst request
needs credits for all its beats, and the grant takes them. A beat handed to
the client, or thrown away, gives its credit back. The AR and AW channels each
have a round-robin arbiter over the three streams that starts its search after
the last stream it granted, so a waiting stream is served within three grants.
The granted burst is loaded into the AR register in the same cycle. A command
that finds its stream empty raises the stream's request in the cycle after it
is accepted, so its first burst is on the bus two cycles after the command is
accepted.

At most eight read bursts are outstanding. We count a burst from its grant
(it may still sit in the AR register) to the RLAST beat, so the count on the
AXI side is never above eight either. The ninth burst waits in its stream
until an RLAST arrives. A 128-beat buffer holds the beats of eight 16-beat
bursts, so the LLR stream or the soft-buffer stream can reach the limit on
its own, also when its client takes a beat in every cycle and the buffer
stays nearly empty.

R beats are registered, routed by ID and written into the stream's buffer. A
buffer is a two-port RAM (``stn_ram_2p``) with a two-entry output stage, so a
beat is offered to the client three cycles after its R handshake and a stream
delivers one beat per cycle. ``o_rd_last`` marks the command's last beat. The
done pulse comes in the cycle after that beat is taken.

Write path
----------

A write stream takes exactly the command's beats from its client, makes the
byte strobes (the first beat from the start lane up, the last beat up to the
end lane, all lanes between) and stores data and strobes in its buffer. A
burst is offered for the AW channel once all its beats are in the buffer and
not yet claimed by an earlier burst. A stream has at most 15 bursts waiting for
their write response.

Every granted write burst also queues its stream and length in an eight-entry
W order queue. The W channel sends the bursts in that order, one beat per
cycle, with WLAST on the last beat of each. Because a granted burst's data is
already buffered, W beats never wait for the client. W beats of a burst can
go out before its AW handshake, which AXI4 allows. Write responses are
registered and counted per stream, and the done pulse comes two cycles after
the last response.

Errors and abort
----------------

An SLVERR or DECERR on an R beat or B response ends the command that the
beat or response belongs to with an error. An abort pulse ends every command
the stream holds the same way without one (section "Command queue").

* For a read command that ends, the stream issues no further burst of it,
  offers none of its beats, and throws away its beats in the buffer and every
  beat still to come for it. Its done pulses once every burst it was granted
  has delivered its RLAST and its last beat has left the buffer. The beats
  of a later command wait behind it in the buffer and are then offered as
  usual.
* For a write command that ends, the stream issues no further burst of it
  but still sends the W beats of its bursts already granted, because their
  addresses may be out. If the command was still taking beats, the stream
  throws away its buffered beats that no burst claimed, keeps ``o_wr_ready``
  high and drops the client's remaining beats of it. Its done pulses when
  none of its bursts is owed a response or has W beats queued and none of
  its beats is left in the buffer. The client may stop sending at any time
  and must stop at done.

``o_*_err`` is high with done if any error response of the command was seen,
including one that arrives while an abort drains. A burst granted in the
cycle the error response is registered can still appear on the bus, so at most
one burst of the command follows the error. The other command held by the
stream and the other streams are not affected.

Reset
-----

While ``i_rst_n`` is low, every VALID and READY output, on AXI4 and toward the
clients, is low. Reset clears every stream with the commands it holds, the arbiters, the
outstanding counts and the W order queue, so transactions outstanding at
reset are abandoned and the subordinate must be reset with the block. A command
presented in the first cycle after reset is accepted in that cycle. Buffer
contents are not reset.

Implementation
--------------

============================== ================================================
file                           contents
============================== ================================================
``stn_dma_pkg.sv``             widths, stream IDs, buffer sizes, the beat count
                               and burst split functions
``stn_dma_buffer.sv``          beat buffer on ``stn_ram_2p`` with a two-entry
                               output stage
``stn_dma_arbiter.sv``         round-robin arbiter
``stn_dma_rd_stream.sv``       read stream: split, credits, delivery, drain
``stn_dma_wr_stream.sv``       write stream: strobes, claims, responses, drain
``stn_dma.sv``                 AR, AW and W registers, W order queue, R and B
                               registers, routing by ID
============================== ================================================

The read buffers of streams 0 and 1 hold 128 beats of 64 bits, 8,192 bits
each, so the RAM wrapper builds each of them from SRAM macros. The cheapest
shape is two ``RM_IHPSG13_2P_256x32_c2_bm_bist`` macros side by side, half of
their words unused, at 192,534 um\ :sup:`2` a buffer by the datasheet areas
in ``stn_prim_pkg``. The four macros (0.385 mm\ :sup:`2`) replace the 8,192
flip-flops of the former 64-beat buffers. Every beat written to or read from
one of these buffers enables both macros of the buffer. The other buffers
are 4,096 bits or less and stay in flops, which leaves 5,632 of the unit's
flip-flops as buffer bits. The command queue adds two entries of counters and
flags to each stream, under 300 flip-flops for the six streams. The area and flip-flop
count of the unit from ``make synth`` are in the implementation note, section
"Area by unit".

The modules carry concurrent assertions for handshake stability on AR, AW and
W, AxLEN of at most 15 and no 4 KB crossing on AR and AW, at most eight reads
outstanding (internal count and AXI-side count), RREADY and BREADY high out of
reset and every handshake output low in reset, response IDs that belong to a
stream, no EXOKAY response, no RLAST and no W beat without a granted burst,
arbiter grants that are one-hot, requested and fair, and per stream the
accounting of credits, beats in flight and buffered beats, claimed and
unclaimed write beats, expected responses and one-cycle done pulses. The
buffer asserts its output stage bound and that a waiting beat holds.

Verification
------------

``make test-dma`` builds ``dv/unit/dma`` with Verilator (``--timing
--assert``) and runs it with ``+verilator+rand+reset+2`` on seed 1. The
testbench is class-based. An AXI4 subordinate memory model returns read data
with random latency and random valid gaps, interleaves the beats of different
IDs, answers writes out of order across IDs, holds AR, AW and W back at
random, and injects SLVERR or DECERR on a chosen R beat or B response of an
ID. It checks the burst rules, WLAST, and that a waiting channel holds. Client
drivers add random ready and valid gaps, and give their next command while one
is held whenever the two commands lie apart (their ranges, widened by the 16
guard bytes and a word, do not meet), so every burst and byte belongs to one
of them. Read data is checked lane by lane against the model's memory, and
written bytes against the client's payload, with 16 bytes on each side checked
unchanged. At every done no burst of the command may be left in the model or
in the address register, and the done must end the oldest command held.

============================ =====================================================
test                         what it shows
============================ =====================================================
basic                        aligned, unaligned, 1-byte and 200-byte commands on
                             all six streams
split_4k                     lengths 1 to 300 from 8 bytes below a 4 KB boundary,
                             bursts equal to the greedy split above
eight_outstanding            300-cycle read latency: eight bursts before the first
                             RLAST, the ninth after it, the first three bursts
                             from three different streams
stream_rate                  36,864-byte read and 18,528-byte write at once,
                             20-cycle latency, at least 0.95 beats per cycle each
random                       40 commands per stream, 1 to 5,000 bytes, random
                             latency and back-pressure on every channel
random_slow_clients          clients ready 15% of cycles (full read buffers)
random_slow_memory           AXI ready and valid 10 to 20% of cycles
read_error                   SLVERR mid-burst on stream 0, DECERR on stream 2,
                             drain, err, then a clean command on the same stream
write_error                  SLVERR on the second response of a 3,000-byte write,
                             DECERR on the first of another, other streams clean
abort                        read and write aborts, one at the first beat
one_stream_0, one_stream_1   300-cycle read latency, one 4,096-byte read on the
                             stream alone: eight bursts before the first RLAST
pipelined                    64-cycle latency, each stream alone with four
                             commands of 1,300 bytes or more back to back: each
                             accepted before the done of the one before, and
                             done at most its beats plus 4 cycles after it
                             (except the 16-beat encoder read)
pipelined_error              SLVERR or DECERR in the first of two held commands
                             on one stream and in the second on another, for
                             reads and writes: only that command ends with err
pipelined_abort              an abort with two commands held ends both without
                             err, and the command after them runs clean
reset_hold_3, reset_hold_1   reset of 3 or 1 cycles in mid-traffic with AR and AW
                             or AR and W held, quiet outputs, commands in the
                             first cycle after reset
error_at_boundary            a client ready in a quarter of the cycles, errors on
                             the last beat or response of the older held command
                             and on the first beat of the younger: only the
                             command that took the error ends with err
abort_at_accept              an abort in the cycle the next command is accepted,
                             on all six streams, ends only the older command
abort_open_write             an abort while the younger write takes beats and W
                             is stalled: the older command's granted bursts are
                             written, and no byte of the younger changes
write_responses              a slow B channel, 15 write bursts open on one
                             stream, no count wraps
largest_command              8,193-beat commands (65,535 bytes from offsets 7 and
                             4,095) on two read and two write streams
random_faults                random traffic with two commands held, error
                             responses on every ID and random aborts: each
                             command ends with err exactly when one of its own
                             bursts took an error
first_burst                  a command on an empty stream has its first burst on
                             the bus two cycles after it is accepted
write_error_at_boundary      write responses released back to back, so the
                             younger command's error comes in the cycle after the
                             older one's last response
============================ =====================================================

Each test starts with a reset and presents its first commands in the first
cycle after it. The write client checks in every test that each AW burst
covers only beats it has already handed over. All 25 tests pass on seed 1
(``25 passed, 0 failed``, 113,144 cycles, about 22 s on a loaded machine), with ``DMA_SEED`` set to 2 to 12, and with
400 commands per stream (the simulator of ``make test-dma`` run with
``+commands=400``) on seed 21. The measured stream rates are 0.994 beats per
cycle for the read and 0.983 for the write.

On the earlier RTL with one command per stream, and with the assertions
compiled out, the testbench alone caught each of these one-line faults, which
were deliberate test bugs: a ninth outstanding read, a
read drain that ends early, beats offered while draining, a write error
ignored, a write drain that does not wait for responses, an ungated ARVALID,
AWVALID or WVALID in reset, a fixed-priority arbiter, a wrong WLAST, wrong
first-beat strobes, a buffer read without room, a write drain that flushes
claimed beats, and a burst that crosses 4 KB. The line and branch coverage
of the unit is given in the coverage note, section "Results".

Formal checks
~~~~~~~~~~~~~

The stream properties are written once, as concurrent assertions in the
checker ``dv/formal/dma/stn_dma_props.sv``. The same file binds the checker
into every ``stn_dma`` of ``make test-dma`` and of the top-level testbench,
and the formal harness instantiates it. The checker watches only the ports of
``stn_dma`` and its two grant vectors. It keeps per stream a queue of the two
commands held, and for each the command's beat count, the beats asked for on
AR and accepted on AW, the R beats and B responses matched to it, the beats
handed over, and whether an error response or an abort came for it. It
matches by the order rules of section "Command queue": an AR or AW burst
belongs to the second command once that command is accepted, except a burst
of the first one still waiting in the address register, an R beat or B
response belongs to the first command while the first still has bursts
without their last beat or response, and a beat handed over in the cycle of a
done pulse belongs to the next command.

============================= =========================================================
property                      the checker asserts
============================= =========================================================
``p_reads_outstanding``       read bursts accepted on AR and not ended by RLAST, plus a
                              burst waiting in the AR register, never exceed eight
``p_rd_held``                 a read stream takes a command only while it holds fewer
                              than two, and every done pulse ends a command it holds
``p_rd_start_clean``          a read command taken by an empty stream finds no burst of
                              its ID on the bus or in the AR register
``p_rd_request_in_command``   an AR burst of a stream belongs to a command it holds
                              and never asks for more beats than that command has
``p_rd_beat_in_command``      every R beat of the ID belongs to a command held that
                              still has beats on their way, so beats of the second
                              command come only after all those of the first
``p_rd_take_received``        every beat handed to the client was received with the
                              stream's ID during the command, and the client never gets
                              more beats than it received or than the command has
``p_rd_watched_beat``         the n-th beat handed over carries the data of the n-th R
                              beat of that ID in the command (n any index in a proof,
                              a pseudo-random one per command in simulation)
``p_rd_last``                 ``o_rd_last`` marks exactly the command's last beat
``p_rd_done_drained``         at done no burst of the command is left on the bus
``p_rd_done_complete``        a done without error or abort has handed over every beat
``p_rd_error_own``            ``o_rd_err`` at done is high exactly when an error
                              response came for one of the command's bursts
``p_rd_error_stops``          from the second cycle after such a response no beat of
                              the command is handed over and no AR grant is its own
``p_wr_held``                 a write stream takes a command only while it holds fewer
                              than two, and every done pulse ends a command it holds
``p_wr_start_clean``          a write command taken by an empty stream finds no
                              response of its ID owed and no burst of its ID in the AW
                              register, and a second command finds every beat of the
                              first one taken
``p_wr_take_in_command``      the client hands over no more beats than the command has
``p_wr_address_buffered``     an AW burst covers only beats the client already handed
                              over for the same command
``p_wr_response_in_command``  every B response of the ID belongs to a command held
                              that has a burst waiting for it
``p_wr_done_answered``        at done every burst of the command has had its response
``p_wr_done_complete``        a done without error or abort has put every beat under
                              an AW burst
``p_wr_error_own``            ``o_wr_err`` at done is high exactly when an error
                              response came for one of the command's bursts
``p_wr_error_stops``          from the second cycle after such a response no AW grant
                              is the command's own
============================= =========================================================

Together these say that every R beat reaches the stream whose ID it carries
and, within the stream, the command it belongs to, in order and once, that a
write response is counted by the command that issued the burst and by no
other, and that an error response ends the command that received it and
touches no other command or stream. The done, last, error and stop
properties apply to the command that the done or the beat ends.

``make formal-dma`` runs ``dv/formal/dma/dma.sby`` with SymbiYosys and fails
unless every task ends in PASS. The harness ``dv/formal/dma/stn_dma_formal.sv``
puts ``stn_dma`` between free clients and a free AXI4 subordinate, in reset in
cycle 0 and out of reset from then on.

* Clients give commands of 1 to 65,535 bytes at any address, and every other
  client input (ready, valid, write data, abort) is free in every cycle.
* ARREADY, AWREADY and WREADY are free. An R beat may carry any ID that has an
  accepted burst without its RLAST, follows the bursts of that ID in order
  with RLAST on the last beat of each, and carries any data and any of OKAY,
  SLVERR and DECERR. IDs interleave freely.
* A B response may carry any ID with an accepted burst that has not had its
  response, in any order, with OKAY, SLVERR or DECERR. The harness does not
  hold a response back until the burst's last W beat, so it allows more than
  AXI4 does, and the proofs hold for the AXI4 case too.
* RREADY and BREADY are high whenever the block is out of reset, so the rules
  that VALID holds until READY and the payload stays stable are met on R and B
  without further assumptions. The peers send nothing in the reset cycle.

Read buffers of more than 4,096 bits map to SRAM macros under the synthesis
define, so the harness reads ``stn_sram_2p_tile`` with
``dv/formal/dma/stn_dma_formal_sram.sv``, a behavioural model of
``RM_IHPSG13_2P_256x32_c2_bm_bist`` that writes through port A with its bit
mask and returns a word on port B in the cycle after its read.

The outstanding bound is proved by k-induction. The harness asserts
invariants of its own next to the property and proves them together, so the
induction step starts only from states that satisfy them. These are the
design's count against the bus (it leads by the burst in the AR register and
trails by the RLAST in the R register), its limit of eight, the subordinate's
queued bursts against the bus count, and a read stream's ID on every AR.

The stream properties are proved by k-induction, one task for each stream.
The task checks the properties of its own stream and states the invariants
below for it, while the other five streams and their clients stay live and
free, so their bursts, beats and responses interleave with those of the
checked stream on every channel. Before the model is written the script
deletes every cell outside the input cone of the assertions, assumptions and
covers. The unchecked streams then keep only the logic through which they can
reach the checked one (the arbiters, the address, R and B registers and the W
order queue).

The harness states these invariants next to the properties and proves them
together with them. A queue slot of the design is the checker's slot plus the
done pulse, because the checker retires a command in the cycle after the
design has shifted it out. Per stream they state:

* the credits against the buffer and the beats owed by the subordinate, and
  against the beats each held command has asked for and not yet popped,
* for each held command, the beats asked for, received, handed over or
  buffered against the checker's counts, with the beat or response in the R
  or B register and the burst in the address register given to its command,
* that the subordinate owes the first command's beats ahead of the second
  one's, that no burst of the second command goes out while one of the first
  waits in the address register, and that the second command has handed over
  no beat while the first is held,
* the remaining beat and burst counts of the command that is issuing,
* the W order queue against the write streams' claims,
* the error, abort and stop flags against the checker's,
* for a read buffer, the write address equal to the read address plus the
  stored beats, and for the watched beat of each held command its place in
  the buffer behind the beats of the commands ahead, whether or not the
  command ahead was stopped. In a 128-beat buffer the watched lane is read
  from the first macro column, and the row select of the macro is zero after
  every read.

Several of these restate, as immediate assertions, the concurrent
assertions of the stream modules, which are on in every simulation that
compiles them: the reserved and due counts (``a_queue_accounted``), owed
within due (``a_owed_within_due``), free slots clear
(``a_free_slots_clear``), the held bound, the issuing and open flags, the
output stage bound of the buffer (``a_stage_bound``) and, for the write
streams, the unsent and unanswered counts. The others relate the design to
the checker or to the subordinate model and exist only in the harness. The
proofs needed no new assertion in the RTL.

With these invariants every stream proof closes at a depth of one step.
Bitwuzla decides each step in 2 to 10 minutes on the shared machine. Yices did
not decide the step of write stream 0 within 10 minutes, and a task that
checks all three write streams at once ran more than 10 minutes with
bitwuzla without a result, so the streams are proved one at a time. A depth
of one also makes the base case a single cycle, the reset cycle. A lemma
that a later change of the RTL breaks therefore shows as UNKNOWN without a
trace, and the bounded tasks below give the trace from reset.

The bounded tasks ``reads16`` and ``writes`` check every stream at once from
reset, to a depth of 11 and 12 steps (step 0 is the reset cycle), with
``abc bmc3``. The cover
tasks ``reads16_cover`` and ``writes_cover`` run on the same configuration
and depth as their bounded task and reach the cases that simulation misses
most easily:

=================== ======================================================== ====
task                cover point (stream 0)                                   step
=================== ======================================================== ====
``reads16_cover``   an abort with both command slots held                    4
``reads16_cover``   the last beat of the younger command handed over after   10
                    an error response ended the older one
``writes_cover``    an abort with both command slots held                    5
``writes_cover``    a clean done of the younger command, with its last beat  11
                    written and answered, after an error response ended the
                    older one
=================== ======================================================== ====

In release 1.0 these tasks ran to 10 and 11 steps, one short of the error
cases, so each was deepened by one step. The ``cover`` task shows further
cases at the product sizes: a second read command taken at step 3 and a
second write command at step 4, a write ended by an error with two commands
held at step 8, a read ended by an error with two held at step 9, and the
LLR stream alone with eight reads outstanding at step 10.

===================== ================================ ============== ========== ==========
task                  checks                           sizes          method     result
===================== ================================ ============== ========== ==========
``outstanding``       ``p_reads_outstanding``          product        k-ind. 2   PASS
``cover``             the ten cover points of the      product        cover 20   PASS
                      harness
``reads0`` to         every ``p_rd_`` property of      16-beat read   k-ind. 1   PASS
``reads2``            stream 0, 1 or 2, watched beat   buffers
``writes0`` to        every ``p_wr_`` property of      product write  k-ind. 1   PASS
``writes2``           stream 0, 1 or 2                 buffers
``reads0_full``,      every ``p_rd_`` property of      product        k-ind. 1   PASS
``reads1_full``       stream 0 or 1, watched beat
``reads16``           every ``p_rd_`` property, all    16-beat read   BMC 11     PASS
                      streams at once                  buffers
``writes``            every ``p_wr_`` property, all    product write  BMC 12     PASS
                      streams at once                  buffers
``reads16_cover``,    the cover points above           as their       cover 11,  PASS
``writes_cover``                                       bounded task   12
===================== ================================ ============== ========== ==========

Commands are 1 to 65,535 bytes at any address in every task, so bursts have
1 to 16 beats and a command has up to 8,193 beats. The read tasks compare the
watched read beat in one data bit (``DATA_BITS`` is 1), because the design
moves all 64 bits with the same enables and never looks at the data. The
watched beat is any beat of the command, because the script makes every
undriven net a free value before ``prep``. Stream 2 has a 16-beat read buffer
at the product sizes too, so ``reads2`` proves it at its own size, with 16-beat
buffers on the two unchecked read streams. The fairness of the arbiters is
not claimed.

Together the tasks prove every stream property at the product buffer sizes.
CI runs the read proofs at 16-beat read buffers, where the buffer RAM is an
array of flip-flops. At 128 beats the buffer is the SRAM macro model, and a
product-size read step takes 6 to 10 minutes.

``make formal-dma`` runs ``outstanding``, ``cover`` and the six stream proofs
above. ``make formal-dma-streams`` runs the product-size read proofs, the
bounded tasks and their covers outside CI, because the stream proofs already
cover the configurations of the bounded tasks and adding them would more
than double the time of ``formal-dma``. Both targets fail unless every task
ends in PASS.

We measured the times below on the shared 8-core machine at a load average
near 14, with two tasks at a time. ``make formal-dma`` took 8 min 31 s of
wall time, with ``make lint`` running beside it for part of that time, and
``make formal-dma-streams`` took 10 min 2 s. For a
proof the table gives the time of its induction step, which is nearly all of
the task, and for the other tasks the time of the engine.

================== ================= ==========
target             task              time
================== ================= ==========
formal-dma         ``outstanding``   16 s
formal-dma         ``cover``         37 s
formal-dma         ``reads0``        2 min 54 s
formal-dma         ``reads1``        3 min 19 s
formal-dma         ``reads2``        2 min 34 s
formal-dma         ``writes0``       3 min 2 s
formal-dma         ``writes1``       1 min 50 s
formal-dma         ``writes2``       2 min 17 s
formal-dma-streams ``reads0_full``   6 min 53 s
formal-dma-streams ``reads1_full``   9 min 43 s
formal-dma-streams ``reads16``       20 s
formal-dma-streams ``reads16_cover`` 4 s
formal-dma-streams ``writes``        16 s
formal-dma-streams ``writes_cover``  4 s
================== ================= ==========

The bounded tasks run on ``abc bmc3``, whose times the table gives. With
smtbmc and yices, ``writes`` took 4 min 12 s and ``reads16`` had not finished
its last step after 11 minutes.

Under the full CI command, beside the coverage and mutant runs, the same
steps took 14 to 18 minutes, and with two tasks at a time and a limit of
1,200 s counted from the start of ``sby``, ``writes0`` and ``writes2`` ran
out of time before their solvers finished. ``make formal-dma`` therefore runs
four tasks at a time (``DMA_FORMAL_JOBS``), and each stream proof has a limit
of 2,700 s.

The checker is bound into ``make test-dma`` and the top-level testbench, so
every stream property is also checked there in simulation at the product
sizes.
