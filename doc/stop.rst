Stopping unit
=============

``stn_stop`` holds the two hard-decision buffers, sweeps each finished
half-iteration through the CRC, applies the stop rules of the decoder note,
and reads the decoded bits out for the output stage.

Buffers
-------

Each buffer has four banks of 48 words of 32 bits, one bank per segment, so
position ``n = bank * W + row`` is bit ``row mod 32`` of word ``row / 32``.
The engines write one bit per bank per cycle through the bit mask. A bank is
1,536 bits and stays in flops behind ``stn_ram_1p``.

A buffer is in one of four states, and only its owner touches it:

============ ===================================== ==============================
state        owner                                 left when
============ ===================================== ==============================
free         nobody                                ``i_alloc``
write        the running half-iteration            ``i_hi_done`` or ``i_abort_done``
sweep        the CRC sweep, queued in order        its verdict
output       the output stage                      the last beat is taken
============ ===================================== ==============================

Ownership gives every buffer a single user, so each bank needs one port. A
half-iteration that finds no free buffer waits in ``stn_sched``. This is the
fix of DR1: a job that stops on either buffer keeps it until its decoded bits
have left, whatever the next job does.

A buffer is written and released only by its owner, and nothing is owned
after a reset. The assertions below check these rules from the buffer states
of ``stn_stop``.

========================= ===================================================
assertion                 property
========================= ===================================================
``a_write_owner``         a hard-decision write goes to a buffer in state
                          write
``a_done_owner``          a half-iteration finishes on a buffer in state
                          write
``a_abort_owner``         an abort frees a buffer in state write
``a_verdict_owner``       a verdict frees the head of the queue in state
                          sweep, and after a sweep the buffer it read
``a_drop_owner``          a stopping verdict drops a queued half-iteration
                          whose buffer is in state sweep
``a_out_done_owner``      the last beat frees the buffer being read out, in
                          state output
``a_free_after_reset``    in the first cycle after a reset both buffers are
                          free and the queue, sweep and read-out are empty
========================= ===================================================

Sweep and verdicts
------------------

Finished half-iterations queue in order (at most two). The head is read in
natural order from position F by ``stn_stop_reader`` and checked by
``stn_stop_crc`` at eight bits per cycle, so a sweep of K = 6,144 takes about
770 cycles (at most 774 from ``i_hi_done`` to the verdict in ``make
test-stop``) and fits inside the next half-iteration. The CRC register is kept
aligned to its top bit, so lengths of 1 to 24 share one feedback tap. A head
with CRC length 0 gets its verdict at once.

The second entry is valid only when half-iteration h + 1 finishes before the
verdict of h. Both buffers are then in state sweep, so nothing runs until
that verdict either moves h + 1 to the head or stops the job and drops it.
Behind ``stn_sched`` and the engines of ``stn_siso`` this does not happen.
Half-iteration h + 1 is allocated no earlier than the end of h, and it spends
W + min(W, 32) + 12 cycles in the engines alone (SISO note, section
"Latency"), 32 at K = 40 and 1,580 at K = 6,144. The sweep of h never waits,
and ``make test-stop`` measures its verdict at most 14 cycles (K = 40, F = 0,
16-bit CRC) and 774 cycles (K = 6,144) after the end of h. The second entry
is therefore reached by ``make test-stop``, whose driver is not bound by the
engine latency, and by the cover task of ``make formal-own``, but not by the
top-level tests, so the rules of the top-level invariant checker on that
entry check nothing there. The cover statements at the end of ``stn_stop`` name the
cases:

======================== =====================================================
cover                    case
======================== =====================================================
``c_queue_full``         both entries valid
``c_queue_full_drop``    a stopping verdict drops the second entry
``c_queue_full_shift``   a verdict that goes on moves the second entry to the
                         head
======================== =====================================================

The top-level invariant checker counts the cycles with a second entry as the
cover point ``stop_queue_full``. The test ``stop_queue_full`` requires it and
fails for that reason alone, as a listed known issue.

The verdict applies the CRC, sign and limit rules in that order. The
stability counter advances at even half-iterations and is cleared at the
first half-iteration of each job, whose changed flag is forced. A stopping
verdict turns the head's buffer into the output buffer and drops a finished
half-iteration queued behind it. A running one is aborted by ``stn_sched``,
which then frees its buffer with ``i_abort_done``. A half-iteration is either
finished or aborted, never both.

``o_sign_due`` tells ``stn_sched``, in the cycle of ``i_hi_done``, that the
sign rule will stop the job at this half-iteration, so no successor is
started only to be dropped. It is the verdict's own test taken early, which
holds when the half-iteration is even, the sign count is not zero, and the
stability count with this half-iteration and the one before it reaches the
count. The changed
flag of the half-iteration before comes from the queue head while its verdict
is pending. ``a_sign_due_known`` checks that nothing older than that is still
queued, which holds because a sweep takes less than a half-iteration, and
``a_sign_due_stops`` checks that the verdict then stops the job. The CRC rule
still comes first, so such a job can end with reason CRC.

``o_acc_hard_wr`` (one bit per bank, both buffers ORed, since one buffer is
written at a time), ``o_acc_sweep_rd`` and ``o_acc_out_rd`` show the bank
enables of the buffers for the access counters. A sweep or output read
selects exactly one bank. The unit testbench (``make test-stop``) checks the
strobes against the RAM pins in every cycle, and the sign-rule assertions
above run in all its jobs.

Output
------

``i_out_start`` reads the output buffer from position F in 32-bit chunks,
and ``stn_stop_packer`` packs them into 64-bit beats with the last beat zero
padded. The buffer is freed when the last beat is taken.

Ports
-----

========================= === ===================== ==========================================
port                      dir width                 meaning
========================= === ===================== ==========================================
``i_clk``, ``i_rst_n``    in  1, 1                  clock, synchronous reset, active low
``i_hd_valid``            in  1                     hard decisions of one stage of each lane
``i_hd_buf``              in  1                     buffer written
``i_hd_row``              in  ``ROW_W``             common row
``i_hd_bank``             in  4 x ``BANK_W``        bank of each lane
``i_hd_bit``              in  4                     hard decision of each lane
``i_hd_changed``          in  4                     changed flag of each lane
``o_buf_free``            out 2                     buffer in state free
``i_alloc``               in  1                     pulse, ``i_alloc_buf`` goes to state write
``i_alloc_buf``           in  1
``i_abort_done``          in  1                     pulse, the aborted half-iteration frees
                                                    ``i_abort_buf``
``i_abort_buf``           in  1
``i_hi_done``             in  1                     pulse, half-iteration ``i_hi_h`` finished
                                                    on ``i_hi_buf``
``i_hi_buf``              in  1
``i_hi_h``                in  ``HALF_W``            half-iteration number
``i_k``, ``i_f``          in  ``K_W``               block size and filler of the job
``i_crc_len``             in  ``CRC_LEN_W``         CRC length, 0 to 24
``i_crc_poly``            in  ``CRC_MAX``           CRC generator without the top term
``i_crc_stop``            in  1                     CRC stopping on
``i_sign_count``          in  ``SIGN_W``            sign-stability count, 0 disables
``i_iter_limit``          in  ``ITER_W``            iteration limit
``o_verdict_valid``       out 1                     pulse, verdict of one half-iteration, in
                                                    order
``o_verdict_h``           out ``HALF_W``            its half-iteration
``o_verdict_buf``         out 1                     its buffer
``o_verdict_stop``        out ``stop_reason_e``     ``STOP_NONE`` to go on, else the reason
``o_verdict_crc``         out ``crc_result_e``      CRC result of its decisions
``o_sign_due``            out 1                     with ``i_hi_done``, the sign rule ends the
                                                    job at ``i_hi_h``
``i_out_start``           in  1                     pulse, read out ``i_out_buf``
``i_out_buf``             in  1
``i_out_k``, ``i_out_f``  in  ``K_W``               block size and filler of the output
``o_out_valid``           out 1                     64-bit beat of decoded bits
``i_out_ready``           in  1
``o_out_data``            out 64
``o_out_last``            out 1                     last beat
``o_out_done``            out 1                     pulse with the last beat taken
``o_acc_hard_wr``         out 4                     bank write enables, both buffers ORed
``o_acc_sweep_rd``        out 1                     a bank read of the CRC sweep
``o_acc_out_rd``          out 1                     a bank read of the output
========================= === ===================== ==========================================
