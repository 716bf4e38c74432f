Microarchitecture
=================

The block is a three-stage job pipeline (load, decode, output) behind a
descriptor ring. ``stn_csr`` owns the ring and the completion queue,
``stn_sched`` owns every job from dispatch to its report, and the data units
act only on its commands. Encode jobs leave the pipeline at dispatch and
run in ``stn_enc`` beside it. Types and widths are in ``stn_pkg``.

.. code-block:: text

             AXI4-Lite                                      AXI4 64-bit
                 |                                               |
             stn_csr --desc--> stn_sched ----------------+    stn_dma
               ring  <--cmpl--   |  |  |                  |     |  |  |
                                 |  |  +-- output ---- stn_stop |  |
                                 |  |                   ^       |  |
                                 |  +-- decode -- stn_qpp|      |  |
                                 |        |       stn_llrmem <--+--- stn_ratedm
                                 |        +------ stn_siso x4 <-+
                                 +-- load ------------------------- stn_ratedm

Interfaces between units
------------------------

Every handshake is valid/ready unless a pulse is named. A pulse is high for
one cycle. All outputs of a unit are driven from registers where the
interface says "registered".

``stn_csr`` to ``stn_sched``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``o_desc_valid``, ``i_desc_ready``, ``o_desc`` (``desc_t``), ``o_desc_slot``
  offer the next job in ring order. The offer is low while dispatch is halted.
* ``i_cmpl_valid``, ``o_cmpl_ready``, ``i_cmpl`` (``cmpl_t``), ``i_cmpl_slot``
  report a finished job, in any order of slots. ``o_cmpl_ready`` is high
  whenever the block is out of reset. A report with ``halt`` set halts
  dispatch from the next cycle, and ``stn_sched`` never accepts a descriptor
  in the cycle it sends such a report.
* ``o_perm`` (32 entries of 5 bits) is the column-permutation table.

``stn_dma`` streams
~~~~~~~~~~~~~~~~~~~

Each stream holds up to two commands (DMA note, section "Command queue").
Read streams are numbered 0 (LLR), 1 (soft buffer), 2 (encoder input) and
write streams 0 (soft buffer), 1 (decoded bits), 2 (encoder output) in the
arrays below.

Read stream ``r``:

* command: ``i_rd_cmd_valid[r]``, ``o_rd_cmd_ready[r]``, ``i_rd_cmd_addr[r]``
  (any byte address), ``i_rd_cmd_bytes[r]`` (1 or more),
* data: ``o_rd_valid[r]``, ``i_rd_ready[r]``, ``o_rd_data[r]``,
  ``o_rd_last[r]``,
* ``o_rd_done[r]`` pulse when the command is finished, with ``o_rd_err[r]``
  when an error response was seen,
* ``i_rd_abort[r]`` pulse stops the command early.

Data beats follow the 8-byte words of memory, so byte lane ``i`` of a beat
is the byte at the word's address plus ``i``. A command from address ``a`` of
``n`` bytes moves ``ceil(((a mod 8) + n) / 8)`` beats. The first and last
beats can be partial. A write stream makes the strobes from the address and
count and ignores the other lanes, and a read stream leaves them undefined.

An abort pulse while a stream is idle, or in the cycle its command is
accepted, has no effect. After an error or an abort the stream issues no more
bursts, drops the data of
the command, and pulses done once nothing of the command is outstanding.

Write stream ``w``:

* command: ``i_wr_cmd_valid[w]``, ``o_wr_cmd_ready[w]``, ``i_wr_cmd_addr[w]``,
  ``i_wr_cmd_bytes[w]``,
* data: ``i_wr_valid[w]``, ``o_wr_ready[w]``, ``i_wr_data[w]``, and the
  stream makes the strobes,
* ``o_wr_done[w]`` pulse after the last write response, with ``o_wr_err[w]``,
* ``i_wr_abort[w]`` pulse: the stream keeps ``o_wr_ready`` high and drops the
  rest of the data until done, issues no new burst, and pulses done after the
  outstanding responses. The client can stop sending at any time and must
  stop at done.

``stn_ratedm`` load
~~~~~~~~~~~~~~~~~~~

``stn_sched`` starts a load with ``i_start`` (pulse) and the job's
descriptor. ``stn_ratedm`` drives the LLR-read, soft-buffer-read and
soft-buffer-write streams itself and writes the LLR set that ``stn_sched``
names to ``stn_llrmem``:

* word 1 port per bank ``b``: ``o_ld1_valid[b]``, ``o_ld1_field[b]`` (SYS or
  PAR1), ``o_ld1_row[b]``, ``o_ld1_value[b]``,
* word 2 port per bank: ``o_ld2_valid[b]``, ``o_ld2_row[b]``,
  ``o_ld2_value[b]`` (PAR2),
* tail port: ``o_tail_valid``, ``o_tail_index`` (4 * stream + (n - K)),
  ``o_tail_value``.

Natural position ``n < K`` is bank ``n / W``, row ``n mod W``. Every position
of the set, the twelve tail values included, is written once in each walk of
the circular buffer, so a job of ``WK`` walks writes each ``WK`` times and the
last write holds the final value. ``o_done`` (pulse) comes with ``o_status``
(OK or the AXI stream error) once every soft-buffer write response has
arrived. ``stn_sched`` takes the start of the job's cycle count from
``stn_dma`` (``o_rd_ar_start`` of the LLR read stream), not from this unit.

``stn_qpp``
~~~~~~~~~~~

``i_setup`` (pulse) with K, f1 and f2 prepares the lane start values. The
forward lanes give the addresses of stage ``j`` of the four segments:
``i_fwd_start`` (pulse) sets ``j = 0``, ``i_fwd_step`` advances by one, and
``o_fwd_row`` (row ``pi(j) mod W`` for decoder 2, ``j`` for decoder 1),
``o_fwd_row_nat`` (``j``) and ``o_fwd_bank[t]`` are registered. The backward
lanes give the write addresses in the order the engines emit extrinsics:
window 0 from its last stage down to its first, then window 1, and so on.
``i_bwd_start`` and ``i_bwd_step`` work like the forward pair. ``i_interleave``
selects decoder 2. ``o_collision`` is set when two lanes of one cycle name the
same bank.

``stn_qpp_check`` tests (f1, f2) for a K of the table at dispatch, over several
cycles, and answers ``o_done`` with ``o_valid``.

``stn_llrmem``
~~~~~~~~~~~~~~

* Load side: the ports of ``stn_ratedm`` above and ``i_load_set``.
* Read side: ``i_rd_valid``, ``i_rd_interleave``, ``i_rd_row``,
  ``i_rd_row_nat``, ``i_rd_bank[4]`` and ``i_dec_set``. A fixed number of
  cycles later, ``o_rd_valid`` and ``o_rd_data[t]`` (``siso_in_t``) for each
  lane ``t``. Decoder 1 reads systematic and parity-1 at (bank t, row) and
  the extrinsic word at the same place. Decoder 2 reads systematic at
  (bank[t], row), parity-2 at (bank t, row_nat) and the extrinsic word at
  (bank[t], row), each routed to lane ``t``. ``i_rd_extrinsic`` low skips
  the extrinsic read, which ``stn_top`` does in the first half-iteration of
  a job, and the extrinsic fields of the data are then undefined.
* Write side: ``i_wr_valid``, ``i_wr_row``, ``i_wr_bank[4]``,
  ``i_wr_data[4]`` (``extr_word_t``). ``o_wr_idle`` is high when the holding
  register is empty.
* ``o_tail`` (twelve values of the decode set).

``stn_siso``
~~~~~~~~~~~~

Parameters ``FIRST`` (engine 0) and ``LAST`` (engine 3). Per job:
``i_mode``, ``i_scale``, ``i_seg_len`` (W) and ``i_tail``. Per
half-iteration: ``i_start`` (pulse) with ``i_dec`` (0 for decoder 1),
``i_first_job`` (h = 1), ``i_first_dec`` (h is 1 or 2), ``i_esd_thresh``
(T), ``i_esd_decide`` (early state decision on and h >= 2S - 1) and
``i_esd_read`` (on and h >= 2S + 1). ``i_abort`` (pulse) returns the engine
to idle at once and drops the rest of the half-iteration.

* Input: W stages in forward order on consecutive cycles, ``i_in_valid``,
  ``i_in`` (``siso_in_t``).
* Output: ``o_out_valid``, ``o_out`` (``siso_out_t``), W stages in the
  backward-lane order above, then ``o_done`` (pulse).
* Segment exchange: ``o_seg_alpha_valid``/``o_seg_alpha`` (alpha at the
  segment end, to engine t + 1) and ``o_seg_beta_valid``/``o_seg_beta`` (beta
  at the segment start, to engine t - 1). The receiver keeps them per decoder
  for its next half-iteration of that decoder.
* Access strobes: ``o_acc_metric_rd``, ``o_acc_metric_wr``,
  ``o_acc_decided_rd``, ``o_acc_decided_wr``, ``o_acc_boundary_rd`` and
  ``o_acc_boundary_wr``, each registered on the engine's gated clock, so it
  is high in the cycle after its RAM wrapper enable is high and holds while
  the engine clock is stopped.

``stn_esd``
~~~~~~~~~~~

One instance inside each ``stn_siso``. It takes the forward unit's stream of
normalized alpha vectors, decides stages, returns the vector to store and the
write enable of the alpha array in the same cycle, keeps the decided-state
memory of its segment for both decoders, and answers the backward and
extrinsic units' per-stage questions from a 64-entry stage record. Its ports
and timing are in the early-state-decision note.

``stn_stop``
~~~~~~~~~~~~

* Hard-decision writes: ``i_hd_valid``, ``i_hd_buf``, ``i_hd_row``,
  ``i_hd_bank[4]``, ``i_hd_bit[4]``, ``i_hd_changed[4]``.
* Buffer ownership: ``o_buf_free[2]``, ``i_alloc`` (pulse) with
  ``i_alloc_buf``, and ``i_abort_done`` (pulse) with ``i_abort_buf`` for an
  aborted half-iteration once none of its writes is outstanding.
* ``i_hi_done`` (pulse) with ``i_hi_buf``, ``i_hi_h`` and the job's rules
  (``i_k``, ``i_f``, ``i_crc_len``, ``i_crc_poly``, ``i_crc_stop``,
  ``i_sign_count``, ``i_iter_limit``) queues the buffer for its sweep.
  ``o_verdict_valid`` (pulse) gives, in half-iteration order,
  ``o_verdict_h``, ``o_verdict_buf``, ``o_verdict_stop`` (``STOP_NONE`` to go
  on) and ``o_verdict_crc``. A half-iteration that finishes in the cycle of a
  stopping verdict, or before it, is dropped by ``stn_stop``. A running one
  must be aborted by ``stn_sched``.
* Output: ``i_out_start`` (pulse) with ``i_out_buf``, ``i_out_k`` and
  ``i_out_f``, then ``o_out_valid``, ``i_out_ready``, ``o_out_data`` (64-bit
  beats of packed decoded bits), ``o_out_last`` and ``o_out_done`` (pulse
  with the last beat taken).
* ``o_sign_due``, combinational and read with ``i_hi_done``, is set when the
  sign-stability rule will end the job at ``i_hi_h``. ``stn_sched`` then
  starts no further half-iteration and waits for the verdict, as it does at
  the iteration limit. The CRC rule still comes first at the verdict.

``stn_enc``
~~~~~~~~~~~

``stn_sched`` hands a checked encode job to ``stn_enc`` with ``i_start``
(pulse) and ``i_desc``, and ``stn_enc`` samples ``i_perm`` with it. The
encoder drives read stream 2 and write stream 2 itself, and ``o_done``
(pulse) comes with ``o_status`` (OK, ``STATUS_AXI_ENC_RD`` or
``STATUS_AXI_ENC_WR``) after the last write response, or after the read error. ``o_busy`` is high from the
start to the done pulse. The encoder holds one job at a time, and the
encode stage of ``stn_sched`` (``stn_sched_encode``) takes the next encode job
from dispatch only after it has reported the last one.

Access counters
~~~~~~~~~~~~~~~

Every RAM wrapper of a counted class hands its own enable to
``stn_sched_stats`` (inside ``stn_sched``) through one ``acc_events_t``
(``stn_sched_pkg``), one bit per wrapper and cycle:

================ ============== ================================================
field            source         enables
================ ============== ================================================
``llr_rd``       ``stn_llrmem`` word 1 and word 2 of each bank, ORed over the
``llr_wr``                      two sets (reads go to one set, writes to the
                                other)
``extr_rd``      ``stn_llrmem`` even and odd half of each extrinsic bank
``extr_wr``
``metric_rd``    ``stn_siso``   alpha array, per engine
``metric_wr``
``decided_rd``   ``stn_siso``   decided-state memory, per engine
``decided_wr``
``boundary_rd``  ``stn_siso``   boundary memory, per engine
``boundary_wr``
``hard_wr``      ``stn_stop``   each bank, ORed over the two buffers
``sweep_rd``     ``stn_stop``   any bank read by the CRC sweep
``out_rd``       ``stn_stop``   any bank read by the decoded-bit output
================ ============== ================================================

The engine strobes come from registers on the gated clock, so ``stn_top``
passes a strobe on only in the cycle after one in which the engine's gate
enable (or test mode) was high, and a strobe held by a stopped clock is
counted once.

``stn_sched_stats`` registers the strobes of ``stn_llrmem`` and ``stn_stop``
together with the stage events, so an access and an event of one cycle stay
in order. The engine strobes are already a cycle late and skip that register,
so they meet the same stage events. The unit then counts:

* The load writes count per LLR set, from ``o_load_start`` of that set.
* The decode stage takes the set's count at its take and then keeps two
  half-iteration slots, chosen by the parity of the running ``h``. The
  verdict of ``h`` adds slot ``h mod 2`` and the count of the CRC sweep to the
  job's totals and clears them. Half-iteration ``h + 2`` needs the buffer that
  this verdict frees, so the slot is quiet when it is cleared.
* At the hand-over to the output stage, whatever is left in the slots
  belongs to half-iterations after the last verdict and becomes ``DROPPED``.
* The output stage adds its reads to ``HARD``. The report takes the totals
  when the output stage's report is granted, and zero for any other report
  and for a status other than OK.

Per-cycle increments are a few bits wide, the slots are 17 bits (a
half-iteration at K = 6,144 makes at most about 46,500 accesses), and the
32-bit totals saturate at all-ones. Assertions check that no slot overflows,
that nothing lands in a slot or the sweep count in its clearing cycle, and that
the output reads of a job are over before its report.

Clock enables and chip selects
------------------------------

``stn_sched`` drives one clock-gate enable per SISO engine, one for the
rate-recovery unit and one for the encoder, which is open only while an encode
job runs. Each memory wrapper's chip select is high only in cycles
with an access, and the access counters count exactly these chip selects. The
first half-iteration of a job reads no extrinsic word, parity-2 is read by
the second decoder only, a decided stage reads and writes no alpha, and no
half-iteration is started after one that the iteration limit or the
sign-stability rule ends.

The ``i_test_mode`` input of ``stn_top`` drives the test enable of every
``stn_clkgate``, so scan sees every clock open. It is tied low in function.

The assertions at the end of ``stn_top`` check the gate enables and the ports:

* the four engine enables are equal (``a_engines_lockstep``),
* the engine enables are high in every cycle that starts, aborts or feeds the
  engines (``a_engines_clocked``),
* the rate-recovery enable is high with the start pulse, the done pulse and
  busy of ``stn_ratedm`` (``a_load_clocked``),
* the encoder enable is high with the start pulse, the done pulse and busy of
  ``stn_enc`` (``a_encode_clocked``),
* every enable is high while ``i_rst_n`` is low, so each gated unit sees its
  reset (``a_gates_open_in_reset``),
* while ``i_rst_n`` is low, no AXI4-Lite READY or VALID output, no AXI4 VALID
  or READY output and ``o_irq`` is high (``a_ports_quiet_in_reset``).
