Scheduler and top level
=======================

``stn_sched`` owns every job from the moment it takes the descriptor until its
report reaches ``stn_csr``. It is a pipeline of four stages with an encode
stage beside it, and each stage holds at most one job. The data units
(``stn_ratedm``, ``stn_llrmem``, ``stn_qpp``, the four ``stn_siso`` engines,
``stn_stop`` and the decoded-bit stream of ``stn_dma``) only act on its
commands. ``stn_top`` instantiates all units and connects them, and holds
nothing but wiring, the clock gates and one register per engine that marks a
cycle with an open engine clock for the access counters.

The RTL is in ``rtl/sched`` (file list ``rtl/sched/sched.f``):

========================== ==================================================
module                     role
========================== ==================================================
``stn_sched_pkg``          job records and the cycle estimates
``stn_sched_dispatch``     descriptor intake and parameter checks, with
                           ``stn_qpp_check``
``stn_sched_load``         load timing, LLR set choice, ``stn_ratedm`` control
``stn_sched_decode``       half-iteration sequencer
``stn_sched_output``       decoded-bit write and the final report
``stn_sched_encode``       encode jobs: start, clock gate and report of
                           ``stn_enc``
``stn_sched_stats``        per-job SRAM access counters
``stn_sched``              the stages, report arbitration, cycle count
========================== ==================================================

Ports
-----

The ports of ``stn_sched`` are grouped by the unit they serve. Each group is
the counterpart of the ports that the microarchitecture note and the unit's
own note give for that unit.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Ports
     - Peer
     - Use
   * - ``i_clk``, ``i_rst_n``
     -
     - Clock and synchronous active-low reset
   * - ``i_desc_valid``, ``o_desc_ready``, ``i_desc``, ``i_desc_slot``
     - ``stn_csr``
     - Next descriptor in ring order and its slot
   * - ``o_cmpl_valid``, ``i_cmpl_ready``, ``o_cmpl``, ``o_cmpl_slot``
     - ``stn_csr``
     - Job report and its slot
   * - ``i_perm``
     - ``stn_csr``
     - Column table, checked at dispatch
   * - ``o_ratedm_clk_en``, ``o_load_start``, ``o_load_desc``,
       ``i_load_done``, ``i_load_status``, ``i_load_busy``
     - ``stn_ratedm``
     - Clock enable, load start with the job, and the end of the load
   * - ``o_enc_clk_en``, ``o_enc_start``, ``o_enc_desc``, ``i_enc_done``,
       ``i_enc_status``, ``i_enc_busy``
     - ``stn_enc``
     - Clock enable, encode job start and its end
   * - ``i_load_ar_start``, ``i_enc_ar_start``
     - ``stn_dma``
     - A burst of the LLR read stream or of the encoder read stream is on
       ``ARVALID`` for the first cycle (``o_rd_ar_start`` bits 0 and 2)
   * - ``o_qpp_*``, ``i_qpp_*``
     - ``stn_qpp``
     - Setup, forward and backward lane steps, rows, banks and collision
   * - ``o_llr_*``, ``i_llr_*``
     - ``stn_llrmem``
     - Load and decode sets, stage reads, extrinsic writes, holding register
       idle and overflow
   * - ``o_siso_*``, ``i_siso_*``
     - ``stn_siso`` (four)
     - Clock enables, job and half-iteration inputs with the
       early-state-decision settings, start, abort, input strobe, outputs
       and done
   * - ``o_stop_*``, ``i_stop_*``
     - ``stn_stop``
     - Hard-decision writes, buffer ownership, the job's rules, verdicts and
       the decoded-bit read-out
   * - ``o_dec_*``, ``i_dec_*``
     - ``stn_dma``
     - Write stream 1, decoded bits
   * - ``i_acc``
     - RAM wrappers
     - Enables of every counted RAM wrapper (``acc_events_t``)

Stages
------

============ ========================================= ==========================================
stage        holds a job                               until
============ ========================================= ==========================================
dispatch     from the descriptor handshake             the load stage takes it, or its refusal
                                                       is reported
load         waiting for its start, loading, loaded    the decode stage takes it, or its load
                                                       error is reported
decode       QPP setup, half-iterations, drain         the output stage takes it
output       decoded-bit write                         its report is taken
encode       an encode job, from dispatch              ``stn_enc`` is done and its report is
                                                       taken
============ ========================================= ==========================================

An encode job leaves dispatch for the encode stage instead of the load stage,
so it runs beside the decode pipeline. Reports still reach ``stn_csr`` in any
order of slots, and ``stn_csr`` posts them in ring order.

A job that fails leaves from the stage where it failed. Dispatch, load and
output each offer a report, and a single report register sends one per cycle
to ``stn_csr`` (output first, then load, then dispatch). ``stn_csr`` puts
reports in ring order itself, so a refused job may be reported before an
earlier job that is still decoding.

The descriptor copies and job data of the stages are not reset, because the
state of each stage, which is reset, marks whether they hold a job.

``CYCLES`` starts in the cycle in which the first burst of the job's input
read is on ``ARVALID``. The load stage clears its stamp when it starts the
load and then keeps the cycle of the first ``i_load_ar_start``. The encode
stage does the same with ``i_enc_ar_start`` from the cycle it takes the job.
The count is taken when the report is granted and includes the three cycles
until ``CQ_PI`` of ``stn_csr`` counts the report of the oldest unposted job
(the report register, the reported flag and ``CQ_PI``), so it ends in the
cycle before the ``o_irq`` rise that the posting causes. A job refused at
dispatch reports 0, and so does a job whose input read ended before it issued
a burst, which the interface note does not define.

The three cycles of ``stn_csr`` are added as a constant, and no assertion ties
the two units. A change of that delay in ``stn_csr`` shows only in the
top-level tests ``spec_cycles`` and ``spec_cycles_ar_wait``.

No burst of an earlier job can stamp the next one. The DMA gives a read
stream its done only when none of its bursts is left in the AR register or
on the bus, and ``stn_ratedm`` and ``stn_enc`` end a job only after the done
of their read stream, also after an error or an abort. Every strobe of a job
therefore comes while its stage is running, which the assertions
``a_ar_start_while_loading`` and ``a_ar_start_while_running`` check.

The access counters come from ``stn_sched_stats``, which attributes every RAM
enable to the job of the stage that made it (interface note, section "Access
counters"). It registers every enable together with the stage events of the
same cycle, so an access and the event that ends its half-iteration or job
are counted in order. The SISO engines register their strobes themselves, so
``stn_sched_stats`` takes those from its input without a second register and
they line up with the same stage events.

Dispatch and the halt rule
--------------------------

A descriptor is checked in two register stages (block geometry, then every
range check of the decoder note) and then, if it passed, by
``stn_qpp_check``, which answers about a dozen cycles later. A job that fails
is reported with ``STATUS_PARAM`` or ``STATUS_QPP`` and touches nothing else.

A job with ``SB_WRITE`` that fails at dispatch (either status) or in its load
is reported with ``SB_INVALID`` and ``HALT``. ``stn_csr`` halts dispatch from
the next cycle, so we must never hold a later job at that point. Descriptor
intake therefore waits while:

* the dispatch stage holds a job,
* the load stage holds an ``SB_WRITE`` job whose load has not ended with
  ``STATUS_OK`` (waiting, loading or failed),
* a report with ``HALT`` is being offered.

The cost is that the successor of an ``SB_WRITE`` job is checked only after
that job's load. Its own load cannot start earlier anyway, because the load
stage is busy until then.

Load timing
-----------

The load goes into the LLR set that the decode stage does not use. Since a
load starts only when the load stage is empty, the one set in use is the set
of the last job that entered the decode stage.

A waiting job starts its load at once when the decode stage is not decoding
toward a limit (idle, draining or handing off), and otherwise when the decode
stage's estimate of the cycles left is at most the load estimate. Both
estimates avoid division:

* load: ``max(B / 8, KPI / 8 + Ncb / 8) + 64``, the reads at eight bytes a
  cycle or the column drain of the walk. B is E, plus Ncb for a HARQ job, plus
  E again when E is above Ncb and the walk repeats. A margin of ``m / 16`` of
  this value is added, with ``m`` from 0 to 7 learned from the loads that ended
  with ``STATUS_OK``. ``m`` grows by one after a load that took longer than its
  estimate and shrinks by one after one that ended more than 1/16 early. This
  follows the real memory latency without a per-system constant.
* decode: at each half-iteration start, ``(2 L - h + 1) (W + 48)`` plus the
  last verdict (``K / 8 + 16`` with a CRC, 16 without), counted down by one
  each cycle. ``L`` is the iteration limit. A half-iteration takes ``W + 51``
  cycles since the engines register their memory ports, so the estimate
  falls short by at most ``3 (2 L - h + 1)`` cycles and the next load starts
  that much early, which costs nothing.

A decode that stops early drops out of the decoding state, so the next load
starts at once. A loaded job enters the decode stage as soon as it is free.

Half-iteration sequence
-----------------------

On entry the decode stage starts the QPP setup, which takes 118 cycles at
any K. Half-iterations are numbered from 1. Half-iteration ``h``
runs decoder 2 when ``h`` is even, and the engines get ``i_first_job`` for
``h = 1`` and ``i_first_dec`` for ``h <= 2``. With early state decision on and
start iteration S, they also get ``i_esd_decide`` for ``h >= 2S - 1`` and
``i_esd_read`` for ``h >= 2S + 1``, with the job's threshold. The settings
travel with the job record from the load stage.

============== ===========================================================
cycle          action
============== ===========================================================
``a``          a hard-decision buffer is free: ``i_alloc``. With no free
               buffer the half-iteration waits here (DR1).
``s = a + 1``  ``i_start`` to the four engines, forward and backward QPP
               lane starts
``s + 1`` to   one LLR read a cycle at the forward lane addresses, the
``s + W``      lanes stepping after each read but the last
``s + 3`` on   read data enters the engines (``LLRMEM_RD_LATENCY = 2``)
``o``          engine output: the backward lanes step
``o + 1``      extrinsic write to ``stn_llrmem`` and hard-decision write to
               ``stn_stop``, both at the backward-lane address of cycle
               ``o``
``b``          barrier: all W outputs written, ``o_done`` seen, no read in
               flight, and ``o_wr_idle`` of ``stn_llrmem`` seen in the cycle
               before with no write in it. ``i_hi_done`` with the buffer and
               ``h``. The next half-iteration allocates from ``b + 1``.
============== ===========================================================

So half-iteration ``h + 1`` never reads before every extrinsic of ``h`` is in
memory. The idle flag is taken from a register, so that ``i_hi_done`` comes
from registers alone and has room for the delay cells of its hold. After the
barrier of ``h = 2 L`` no further half-iteration starts, and
neither does one after a barrier at which ``stn_stop`` reports that the
sign-stability rule will end the job (``o_sign_due``), because its result
would only be dropped. That report depends on the outputs of this unit in the
barrier cycle, so it is registered there and acts from ``b + 1``. Taken into
the allocation of cycle ``b``, it would make one path from the registers of
this unit through ``stn_stop``, back through this unit and into ``stn_stop``
again, which the port budgets cannot fit into one period.

The verdicts of ``stn_stop`` are registered once. A stopping verdict names
the output buffer and ends the job:

* a running half-iteration is aborted: ``i_abort`` to the engines, reads and
  writes stop in that cycle, and ``i_abort_done`` frees its buffer,
* a half-iteration that was allocated but not started is freed the same way,
* a finished half-iteration queued behind the verdict is dropped by
  ``stn_stop`` itself.

The job then waits until no read is in flight and the extrinsic holding
register is empty, and passes to the output stage.

A QPP bank collision or an extrinsic holding-register overflow aborts the
running half-iteration in the same way and ends the job with
``STATUS_COLLISION``. The fault is registered first and acts in the next
cycle, so the fault flags of ``stn_qpp`` and ``stn_llrmem`` end at a register
of this unit instead of starting a path through it, ``stn_stop`` and back. In
the cycle between, the stage may still allocate, start or finish a
half-iteration, which the abort then handles like any other. The stage still waits for the verdicts of finished
half-iterations. If one of them stops the job, its buffer belongs to the
output stage, which reads it out and drops it so the buffer is released.
Neither fault can happen with a pair that passed ``stn_qpp_check``, and both
are assertions in their units.

Output
------

The output stage sends ``i_out_start`` with the buffer, K and F to
``stn_stop`` and one command of ``ceil((K - F) / 8)`` bytes at ``OUT_ADDR``
to the decoded-bit stream, and passes the beats from one to the other. The
report is offered once the last beat has left ``stn_stop`` and the stream has
pulsed done. After an error response the stream finishes without taking the
rest of the data, so the stage reads the remaining beats and drops them to
release the buffer. The job then reports ``STATUS_AXI_DEC_WR`` without a
halt.

Clock enables
-------------

The four SISO gate enables are high from the cycle of ``i_start`` to the
barrier or abort, so the engines run only inside a half-iteration. The
``stn_ratedm`` enable is high from the start pulse through the done pulse.
Both enables come from flops and are also high while ``i_rst_n`` is low, so
the gated units see every reset cycle. The test enable of every gate is
``i_test_mode`` of ``stn_top``, which opens all of them for scan.

Top level
---------

``stn_top`` connects the units by name:

* ``stn_csr`` to ``stn_sched`` for descriptors and reports, and its column
  permutation table straight to ``stn_ratedm``,
* ``stn_ratedm`` to DMA read stream 0 (LLR) and write stream 0 (soft buffer),
  and to the load ports of ``stn_llrmem``,
* ``stn_llrmem`` read data straight to the engines, ``o_tail`` to every
  engine (only engine 3 uses it),
* ``o_seg_alpha`` of engine ``t`` to ``i_seg_alpha`` of ``t + 1``, and
  ``o_seg_beta`` of ``t`` to ``i_seg_beta`` of ``t - 1``, with the outer
  inputs tied to zero,
* ``stn_sched`` to DMA write stream 1 (decoded bits),
* ``stn_enc`` to DMA read stream 2 and write stream 2, with its own one-lane
  ``stn_qpp`` inside.

``rtl/top/stn_top.f`` lists the package, the wrappers,
every unit list in dependency order and ``stn_top``.

The AXI field widths in the port list of ``stn_top`` are literals, because
the package does not name them.

Assertions
----------

=============================== ==============================================
assertion                       checks
=============================== ==============================================
``a_dispatch_once``,            every slot is taken once and reported once
``a_report_once``               before it is taken again
``a_no_accept_with_halt``       no descriptor is taken in the cycle of a
                                halting report
``a_take_when_*``               each stage takes a job only when empty
``a_stage_slots_distinct``      no job sits in two stages
``a_start_after_writes``        no half-iteration starts with an extrinsic
                                write or an LLR read outstanding
``a_sets_apart``                the load set differs from the decode set while
                                both are in use
``a_lockstep_out``,             the four engines output and finish together
``a_lockstep_done``
``a_alloc_free``                only a free hard-decision buffer is allocated
``a_clock_while_running``,      the gate enables are high whenever the gated
``a_clock_while_loading``       unit is working
``a_verdict_pending``           every verdict answers a finished
                                half-iteration
``a_ar_start_while_loading``,   a first-cycle strobe of the job's input read
``a_ar_start_while_running``    comes only while the load or encode stage
                                runs the job
=============================== ==============================================

Smoke test
----------

``make test-sched`` builds ``dv/unit/sched/tb_stn_sched.sv`` around
``stn_top`` with a sparse AXI4 memory (random ready, valid gaps and response
delays, bursts checked against the interface rules, error responses at chosen
addresses) and an AXI4-Lite host. It checks status, stop reason, CRC result,
half-iteration count, ``SB_INVALID`` and ``HALT``, ring order, exactly one
completion per job and the decoded-bit footprint (exactly ``ceil((K - F) / 8)``
bytes, none for a job that fails before its output, never past the buffer).
Expected values follow from the specification. With both stopping rules off a
job runs exactly its limit, and an all-zero block at full confidence decodes
to zeros, passes its CRC at ``h = 1`` and becomes sign-stable in the second
iteration. The full comparison against the reference model is the top-level
testbench's.

The sequence is:

1. an AXI4-Lite read in the first cycle after reset,
2. five small jobs (K = 40 and 1,024, both modes, one invalid QPP pair),
3. three back-to-back K = 6,144 jobs at six iterations with soft-buffer
   write-back,
4. five early stops (CRC and sign, a K = 6,144 stop followed by K = 40 jobs)
   with the write channel ready 5% of the time, so that half-iterations wait
   for a buffer while the output stage holds the other (DR1),
5. decoded-bit write errors on a K = 40 output and in the first burst of a
   K = 6,144 output,
6. an LLR read error part-way through the walk of a job with ``SB_WRITE``,
   with a job queued behind it that must read nothing until ``RESUME`` (DR5,
   DR10),
7. a reset with two K = 6,144 jobs in flight, a register read in the first
   cycle after it, and two more jobs,
8. timed cases with the bus fully ready and one transfer held and then
   released at a chosen cycle: a failed load's report held behind an output
   report, an encode report held behind a job refused at dispatch, and a stop
   verdict in the cycle after the next half-iteration got its buffer, so that
   it ends in ``DEC_START``,
9. slow loads that raise the learned load margin to its maximum and hold it
   there, and loads whose walk repeats (K = 1,024, E = 6,158 with
   ``SB_WRITE``) that bring it back to 0, with the margin followed load by
   load from the rule in "Load timing",
10. a limit job whose access counts are checked against the formulas of the
    interface note, run again with its totals preloaded so that the counters
    pass 0xFFFFFFFF, end on it, end one below it, or start full.

Every report that is not taken must be offered again, unchanged, in the next
cycle. The test fails unless it reached a half-iteration waiting for a buffer,
a running half-iteration aborted by a stop, decoded bits dropped after a write
error, a load running under a decode, and every case of steps 8 to 10 (its
``COVER`` lines). Seeds 1 and 2 run with random initial state.

================================================ ===========================
measurement (seeds 1 and 2)                      result
================================================ ===========================
checks passed, failed                            22,148 and 22,148, 0
``CYCLES``, K = 6,144, six iterations, no stop   23,046 to 23,231
                                                 (target 26,000)
half-iteration, start to start, W = 1,536        1,587 = W + 51
                                                 (budget W + 64)
half-iteration, first stage in to ``o_done``     1,580
half-iteration, start to start, W = 10 and 256   40 and 307
load of K = 6,144 with back-pressure             3,198 to 3,691 cycles
================================================ ===========================

For back-to-back K = 6,144 jobs the next load ends 80 to 110 cycles before the
decode stage frees, once the margin has been learned from the first load. The
test does not exercise the collision path and does not check decoded bits
against the model.
