Formal proofs
=============

SymbiYosys proves at small sizes the properties that simulation reaches least
easily. Each unit keeps its own harness under ``dv/formal/<name>/``, and each
proof is written twice. It is an immediate assertion in the harness, which
Yosys reads through ``read_slang``, and a concurrent assertion at the end of
an RTL module, which is on in every Verilator test that compiles that
module. The invariants that a harness adds for its induction step are written
as concurrent assertions too, where the product has the state they need (see
"Invariants in simulation").

``make formal`` runs ``formal-qpp``, ``formal-dma``, ``formal-esd``,
``formal-order``, ``formal-own`` and ``formal-bugs``. It fails when ``sby`` is
missing, when one of these targets is missing or fails, or when any task that
it ran does not end in PASS, so a counterexample, an UNKNOWN, an error, a
time-out or an unfinished bounded run all fail it. The check reads the
``status`` file of every SymbiYosys work folder written during the run, except
the folders of the deliberate test bugs, which must fail and are checked by
``formal-bugs`` itself, and at least as many tasks as targets must have
passed. ``FORMAL_TARGETS`` selects a subset, and ``FORMAL_TIMEOUT`` (900 s)
limits each of the two targets below and each bug run. One run of ``make
formal QPP_FORMAL_JOBS=2``, which keeps every target at two SymbiYosys tasks
at a time, passed 23 tasks and caught all four bugs in 19 min 4 s on the
shared machine at a load average near 14. That run came before the DMA
stream proofs replaced the two bounded DMA tasks, which adds four tasks to
``formal-dma`` (DMA note, section "Formal checks", for its time).

Scheduler environment
---------------------

The job-order and ownership harnesses both instance ``stn_sched_env`` from
``dv/formal/common/``, so the two proofs run ``stn_sched`` with one set of
connections and one model of the units around it:

* Rate recovery ends 1 to 4 cycles (``UNIT_MAX``) after its start pulse with
  ``STATUS_OK`` or any of its three AXI errors. The encoder does the same
  with its two.
* The decoded-bit write stream waits at most two cycles (``HANDSHAKE_MAX``)
  before it takes its command or a beat, and ends at most three cycles after
  the last beat, or at any time with an error.
* The QPP row and bank inputs are free in every cycle. The RAM access events
  are tied to zero, and the busy inputs of rate recovery and the encoder are
  low.
* Every model is reset with the block. Rate recovery, the encoder and the
  decoded-bit stream stand for units inside the block, which its reset clears,
  and the AXI4 subordinate behind the stream must be reset with the block
  (interface note, section "Reset"). Their wait counters are not reset, and
  the bounds above hold across a reset as well.

Every choice of these models enters through a port of ``stn_sched_env``,
which the harness drives from one of its own inputs, so nothing in the
environment relies on an ``anyseq`` attribute (see Limits). The harness
connects the descriptor and completion ports, the column table and the QPP,
memory, engine and stopping-unit ports of ``stn_sched`` to its own models.
The same folder holds the free models of ``stn_qpp_check``, the access
counters and the single-port RAM wrapper, which both scripts read.

Base case from reset
--------------------

The depth of each prove task below (4 to 24 cycles) is both its base case
and its induction step, and every one of these base cases ends before the
first job after reset completes. A fault that the first job meets would then
show only as a failed induction step, which SymbiYosys reports as UNKNOWN
with no trace. Each of the two
harnesses therefore has a ``base`` task beside its prove tasks. It is a
bounded check from reset with every assertion of the harness on, run by
``abc bmc3``, and it is deeper than the first completion that the ``cover``
task reaches. A fault within that depth ends the ``base`` task in FAIL with a
trace from reset, and the prove tasks still decide every property at every
depth.

=========== ====================================================== ====== ==========
harness     first event after reset                                 step   ``base``
=========== ====================================================== ====== ==========
order       completion posted (a job refused at dispatch)           23     depth 42
order       completion posted for a decode job with ``STATUS_OK``   38     depth 42
ownership   buffer released by an aborted half-iteration            17
ownership   buffer released by the sweep, verdict without stop      20
ownership   buffer released at the end of its read-out              28     depth 32
=========== ====================================================== ====== ==========

Step 0 is the reset cycle, and a depth of N checks steps 0 to N - 1. The
steps are the first ones at which the ``cover`` task of the harness reaches
the event (``make formal-order``, ``make formal-own``). In the order harness
the depth reaches the first decode job posted and not only the first refused
one, so the load, decode, output and report stages each hand on a job within
the base case. In the ownership harness we chose the release at the end of a
read-out. It is the last of the three releases, so the base case holds a
buffer that passes through a half-iteration, its sweep, a stopping verdict
and its read-out before it is free again. Reset stays free after step 0 in
the ``base`` tasks too, so they also check every later reset within their
depth.

Job order
---------

``make formal-order`` runs ``dv/formal/order/order.sby``. The harness
``stn_order_formal`` holds ``stn_csr`` with four ring slots (``SLOTS = 4``) and
the scheduler environment, in which ``stn_sched`` keeps its dispatch, load,
encode and output stages and its report register. Only the decode stage is
replaced, by a free stage with the ports of ``stn_sched_decode``, so the
harness ties the memory, engine and stopping-unit inputs of ``stn_sched`` to
idle values. Four slots keep the proof small. The ring rules and the slot
state of ``stn_csr`` work the same at every size, and four jobs can be in
flight at once, one each in dispatch, load, decode and output.

Environment
~~~~~~~~~~~

* The host drives all three AXI4-Lite channels. Each channel holds its
  request until the handshake and then takes any address, data and strobe, so
  every register, descriptor and completion access can occur in any order.
* Reset is asserted in cycle 0 and is free in every later cycle, for one
  cycle or several. While it is asserted the host may drop or replace a
  request, so a request can be presented in the first cycle after it.
* The ring RAM and the completion lanes return arbitrary data, so every
  descriptor field is free. The range checks of dispatch (``param_ok`` and
  ``enc_param_ok``), the load estimate and the old value of a register write
  are cut points, so any job can pass or fail dispatch and any load start time
  is possible.
* ``stn_qpp_check`` answers 2 to 12 cycles after its start with either
  verdict. The unit itself answers after 12.
* Rate recovery, the encoder and the decoded-bit write stream are those of
  the scheduler environment.
* The decode stage keeps a job 1 to 4 cycles, with free busy flag and cycles
  left, and hands it on with ``STATUS_OK`` and an output buffer or with
  ``STATUS_COLLISION``.
* The decoded-bit read-out gives one or two beats, each after at most two
  idle cycles and held until taken.
* The access counters are replaced by zeros.

The harness follows every job from its descriptor handshake by ring index,
with bit 0 of its tag, its interrupt bit and its kind, so that two jobs can
always be told apart.

Properties
~~~~~~~~~~

=============================== ============================================= ===============================
property                        harness assertion                             concurrent assertion
=============================== ============================================= ===============================
dispatch in ring order          each handshake takes the next ring index, in  ``stn_sched.a_dispatch_once``
                                a slot with no unposted job
one report per job              a report names a running job                  ``stn_sched.a_report_once``,
                                                                              ``stn_csr.a_report_once``
report of that job              tag bit, interrupt bit and kind of the report ``stn_sched.a_report_of_job``,
                                match the job of its slot                     ``a_report_of_kind``
posting in ring order           ``CQ_PI`` passes only a reported slot         ``stn_csr.a_post_in_order``
halt                            only the newest job halts, nothing is taken   ``stn_sched.a_halt_newest``,
                                in its cycle or until ``RESUME``              ``a_no_accept_with_halt``,
                                                                              ``stn_csr.a_offer_not_halted``
progress of the oldest job      posted within 58 cycles of becoming the       ``stn_csr.a_head_progress``
                                oldest unposted job
progress of every job           posted within 4 x 58 = 232 cycles of its      follows from ``a_head_progress``
                                dispatch
quiet in reset                  no AXI4-Lite READY or VALID output and no     ``stn_csr_axil.a_quiet_in_reset``,
                                interrupt while reset is asserted, and no     ``stn_csr.a_quiet_in_reset``
                                descriptor or report taken
empty after reset               in the first cycle after a reset every index  ``stn_csr.a_empty_after_reset``,
                                is zero, no slot is dispatched or reported,   ``stn_sched.a_quiet_after_reset``,
                                dispatch is not halted, the fetch is idle, no ``a_idle_after_reset`` of
                                stage holds a job and no report is offered    ``stn_sched_dispatch``,
                                                                              ``stn_sched_decode`` and
                                                                              ``stn_sched_output``,
                                                                              ``a_empty_after_reset`` of
                                                                              ``stn_sched_load`` and
                                                                              ``stn_sched_encode``
first access after reset        AWREADY, WREADY and ARREADY are high in the   ``stn_csr_axil.a_ready_after_reset``
                                first cycle after a reset
=============================== ============================================= ===============================

The job shadow is cleared by the same reset as the block, so after a reset
the rules above treat every earlier job as gone. A stale completion would
then break one of them. A report must name a running job and carry its tag
bit, a post must pass a reported slot, and every running job must sit in
exactly one stage. The tag bit tells a job after the reset from an earlier
one in the same slot.

The 58 cycles are the sum of the longest stays of the oldest job in each
stage on the decode path: 16 in dispatch (the check answers in 12), 10 in
load, 6 in decode, 20 in output (two beats with their waits and the end of
the stream), 4 in the report register and 2 until ``CQ_PI`` moves. An encode
job stays at most 12 cycles in its stage, including up to three reports of
younger jobs that win the report arbitration. A decode job at the head is
never delayed by a younger one, because the stages ahead of it are empty.
A new job has at most three jobs ahead of it, each posted within 58 cycles of
becoming the oldest, which gives the 232 cycles.

In simulation the longest legal job is a load with E = 32,767 and five
positions a walk, which walks the soft buffer 6,554 times and took 1,258,577
cycles in test ``lim_walks_max`` (``make test-top``). A K = 6,144 job at eight
iterations takes about 30,000. ``a_head_progress`` therefore uses a bound of
2^24 - 1 cycles, over ten times the longest job, so it fires on a lost or
stuck job and not on a slow memory. An earlier bound of 2^18 - 1 cycles,
sized on the K = 6,144 job, fired on a legal load of 1,366 walks.

Tasks
~~~~~

All three proofs are by induction with smtbmc and yices. The harness also
asserts the invariants that make the step inductive: each running job sits in
exactly one stage, with its own fields, older jobs sit further down the
pipeline, the slot states of ``stn_csr`` match the shadow, a job that can
still halt dispatch is the newest, and the free units run only for the stage
that started them, within their bounds. "Invariants in simulation" lists their
concurrent twins.

========= ============================================== ========== ===================
task      assertions                                     depth      result
========= ============================================== ========== ===================
``base``  all assertions of the three prove tasks, with  BMC 42     PASS
          the 58-cycle bound asserted
``order`` order, report, posting, halt and reset rules   k-ind. 6   PASS
``head``  stay of the oldest job in each stage, and the  k-ind. 24  PASS
          58-cycle bound
``age``   232-cycle bound of every job, with the         k-ind. 4   PASS
          58-cycle bound of ``head`` assumed
``cover`` reachability                                   cover 42   all 10 reached
========= ============================================== ========== ===================

The ``head`` depth exceeds the longest stay (20 cycles), so a state in which
the oldest job has stayed longer than its stage allows can only be entered
from a state that the induction has already excluded. The ``cover`` task
reaches the report of a job refused at dispatch (step 22), a halting report
(22), the first completion posted (23), an LLR read error (29), ``RESUME``
followed by a dispatch (33), a collision status (34), an encode job reported
while an older decode job runs (34), a decoded-bit write error (36), the
first completion posted for a decode job with ``STATUS_OK`` (38), and the
first completion posted after a reset that found a job in flight (41). In
that trace a one-cycle reset at step 18 cuts off a job dispatched at step 17,
the ring is filled again, and the next job is dispatched and posted. A full
ring needs four descriptor fetches of 15 cycles and was reached at step 65 in
a trial run, which took six minutes, so it is left out of the task. The
induction covers it, including a reset while the ring is full.

Exclusive ownership
-------------------

``make formal-own`` runs ``dv/formal/own/own.sby``. The harness
``stn_own_formal`` holds the scheduler environment, with the whole
``stn_sched`` including the real decode stage, and ``stn_stop`` with its
buffer states and sweep queue.

Environment
~~~~~~~~~~~

* Reset is free after cycle 0 as in the order harness. The descriptor offer
  drops in reset, as that of ``stn_csr`` does.
* Descriptors of any content arrive at the dispatch port and are held until
  taken. The range checks, the load estimate and the decode stage's cycles
  left are cut points.
* Rate recovery, the encoder and the decoded-bit write stream are those of
  the scheduler environment. ``stn_qpp_check`` and the access counters are
  free as in the order harness.
* The QPP setup ends at any time after its pulse, and a bank collision may be
  flagged in any cycle.
* LLR reads return after two cycles. A write may wait in the holding register,
  and the overflow flag may rise in any cycle while it is full.
* The four engines give their W outputs in lockstep at any pace, then one done
  pulse, and stop on an abort. The engines, the memory's read pipeline and its
  holding register are reset with the block, as in the RTL.
* The buffer RAMs of ``stn_stop`` return arbitrary data and assert the
  single-port rule. Its two readers, the CRC unit and the packer are replaced
  by free models with the same ports. A reader is busy from its start until
  its last chunk is taken, the CRC unit is done one cycle after that with any
  verdict, and the packer makes one beat of each chunk.

Properties
~~~~~~~~~~

================================= ============================================ ================================
property                          harness assertion                            concurrent assertion
================================= ============================================ ================================
a set is never reloaded while     the set of a load that runs or has ended is  ``stn_sched.a_load_set_apart``
the decode stage holds it         never the set of the decode stage
reads only for the decode job     LLR reads in flight only while the decode    ``stn_sched_decode.a_reads_of_job``
                                  stage runs or drains its job
one owner per hard-decision       running half-iteration, sweep queue entries, ``stn_sched.a_hard_one_owner``,
buffer                            stopping verdict in flight, decoded job's    ``a_hard_free_unowned``,
                                  result and read-out: at most one per buffer  ``a_hard_owned``,
                                                                               ``a_hard_write_owned``,
                                                                               ``stn_tb_invariants.a_one_stage_owner``
writes and reads by the owner     hard-decision writes come from the running   ``stn_stop.a_write_owner``,
                                  half-iteration, the sweep and the read-out   ``a_readers_apart``,
                                  read their own buffers                       ``a_sweep_head``,
                                                                               ``a_out_buffer``,
                                                                               ``stn_tb_invariants.a_readout_buffer``
releases by the owner             an abort frees the buffer of the running     ``stn_stop.a_abort_owner``,
                                  half-iteration, a verdict the buffer at the  ``a_verdict_owner``,
                                  head of the sweep queue, and the end of a    ``a_drop_owner``,
                                  read-out the buffer read out, seen from the  ``a_out_done_owner``,
                                  stages and from the ports                    ``stn_sched.a_abort_owner``,
                                                                               ``a_verdict_owner``,
                                                                               ``a_out_done_owner``
nothing owned after reset         in the first cycle after a reset both        ``stn_stop.a_free_after_reset``,
                                  buffers are free, the sweep queue, sweep and ``stn_sched.a_quiet_after_reset``,
                                  read-out are idle, no stage owns a set or a  ``stn_sched_load.a_empty_after_reset``,
                                  buffer, no load is starting and no LLR read  ``stn_sched_decode.a_idle_after_reset``,
                                  is in flight                                 ``stn_sched_output.a_idle_after_reset``
================================= ============================================ ================================

The owners are read from the stages that use the buffers, not from the
buffer states of ``stn_stop``, and the harness checks that the two agree.
``stn_sched`` cannot see the sweep queue of ``stn_stop``, so its assertions
keep the same owners from the stopping-unit ports: a finished half-iteration
joins the queue, a verdict takes it off, a stopping verdict empties the queue
and claims its buffer for the output stage until the read-out ends. The
harness keeps that port view as well and proves three of the four
assertions on it. The fourth, ``a_hard_owned`` (a buffer that is not free has
an owner), follows from the invariants of the harness that tie the port view
to the buffer states of ``stn_stop``.

The concurrent assertions of the last two rules in ``stn_stop`` check its
buffer states. A release must find its buffer in the state of its owner
(write for an abort, sweep for a verdict and for a queued half-iteration that
a stopping verdict drops, output for the last beat of a read-out), a verdict
that follows a sweep must free the buffer that the sweep read, and the last
beat must come from an active read-out.

Those in ``stn_sched`` check the same releases from the stage side, through
the stopping-unit ports. An abort must come from a half-iteration that holds
the buffer it names, counted from its allocation to its end or abort, while
the engines are clocked. A verdict must name the buffer at the head of the
port view of the sweep queue, and the end of a read-out must release a
buffer that a stopping verdict claimed. The harness proves all three, but it
reads the holder of an aborted buffer from the registers of the decode stage
and the clock enable, not from the allocation.

In the first cycle after a reset ``stn_sched`` offers no report, no
half-iteration holds a buffer, no buffer has an owner in the port view, and
``stn_stop`` shows both buffers free. Each stage checks its own registers in
that cycle. Dispatch, load, encode, decode and output are idle, no load or
encode run is starting or clocked, rate recovery and the encoder are not
busy, and the decode stage has no LLR read in flight or returning, no write
waiting in the holding register of the memory and no half-iteration waiting
for a verdict.

Tasks
~~~~~

========= ============================================== ========== ===================
task      assertions                                     depth      result
========= ============================================== ========== ===================
``base``  both set rules, all buffer and reset rules     BMC 32     PASS
``own``   both set rules, all buffer and reset rules     k-ind. 8   PASS
``cover`` reachability                                   cover 60   all 11 reached
========= ============================================== ========== ===================

The ``cover`` task reaches a load running under a half-iteration, each buffer
owned by a half-iteration while the other is read out or queued for its
sweep, a full sweep queue, a stopping verdict that drops a half-iteration
finished in the same cycle, an abort, the read-out of a job that ended with
an error, the first release of a buffer by each of its owners (steps 17,
20 and 28, see "Base case from reset"), and a release after a reset that
found a buffer owned (44). In that trace a reset at step 16 finds buffer 0
held by the first half-iteration of a job. Both buffers are free after it,
and the next job's output buffer is released at the end of its read-out.

Invariants in simulation
------------------------

The invariants that make the two induction steps work are also concurrent
assertions, in the Verilator build of every test that compiles the modules
they name. An invariant of one module sits at the end of that module. One that
spans units sits in the checker ``stn_tb_invariants``
(``dv/tb/stn_tb_invariants.sv``), which the top-level testbench binds into
``stn_top``, so it runs in every test of ``make test-top``. The checker keeps
the tag, interrupt bit and kind of the job taken for each slot at the
descriptor handshake, and it takes the running jobs from the slot state of
``stn_csr`` and the age of a job from ``CQ_PI``. It reads the stage registers
of ``stn_sched``, the buffer states and sweep queue of ``stn_stop``, the read
pipeline of ``stn_llrmem``, the busy and done flags of rate recovery and the
encoder, and the decoded-bit stream of ``stn_dma``. The unit tests of
``stn_csr``, ``stn_stop`` and ``stn_sched`` run the assertions of their own
modules, and none of them runs the checker. The checker and the job-order
harness read one table of stage ages, ``AHEAD`` in
``dv/formal/common/stn_stage_ahead.svh``.

===================================== =================================================================
harness invariant                     concurrent assertion
===================================== =================================================================
each running job sits in exactly one  ``stn_tb_invariants.a_job_in_one_stage``, ``a_stage_job_fields``
stage, with its own tag, interrupt
bit and kind
older jobs sit further down the       ``stn_tb_invariants.a_stage_order``
pipeline
a job that can still halt dispatch is ``stn_tb_invariants.a_dispatch_newest``,
the newest                            ``stn_sched.a_halt_risk_newest``, ``a_halt_newest``
slot states of ``stn_csr``: exactly   ``stn_csr.a_slot_window``, ``a_slot_state``,
the slots from ``CQ_PI`` to           ``a_ring_occupancy``, ``a_index_order``, ``a_fetch_owned``
``DISPATCH_IDX`` are unposted, and a
fetch runs only for an owned slot
rate recovery and the encoder run     ``stn_tb_invariants.a_ratedm_for_load``, ``a_load_started``,
only for the stage that started them, ``a_enc_for_encode``, ``a_encode_started``,
and a running stage has started its   ``stn_sched_load.a_start_while_loading``,
unit                                  ``stn_sched_encode.a_start_while_running``
the read-out and the decoded-bit      ``stn_tb_invariants.a_readout_of_output``,
stream run exactly while the output   ``a_dec_stream_of_output``, ``a_dec_stream_fed``,
stage waits for them                  ``stn_sched_output.a_pending_while_running``,
                                      ``a_command_before_done``, ``a_start_pending``
the permutation check runs exactly    ``stn_tb_invariants.a_check_of_dispatch``
while dispatch waits for it
statuses on the way to the report     ``stn_sched_dispatch.a_report_status``,
register                              ``stn_sched_load.a_report_status``,
                                      ``stn_sched_encode.a_report_status``,
                                      ``stn_sched_decode.a_result_status``,
                                      ``stn_sched_output.a_job_status``
a buffer is in its write, sweep or    ``stn_tb_invariants.a_write_state``, ``a_output_state``,
output state exactly while the        ``stn_stop.a_sweep_queued``, ``a_queue_packed``
matching stage owns it
the port view of ``stn_sched`` keeps  ``stn_tb_invariants.a_port_queue``, ``a_port_claimed``,
the sweep queue and owners of         ``stn_sched_decode.a_clock_exactly_while_running``
``stn_stop``
only a running half-iteration has     ``stn_sched_decode.a_live_while_running``
live stages or writes
half-iterations waiting for a verdict ``stn_tb_invariants.a_pending_sweeps``,
are counted alike by both units, and  ``a_result_queue_empty``, ``a_queue_of_decode``,
the queue is empty once an output     ``stn_sched_decode.a_result_draining``
buffer is claimed
LLR reads in flight are those of the  ``stn_tb_invariants.a_reads_in_flight``
memory pipeline
the readers of ``stn_stop`` work only ``stn_stop.a_sweep_head``, ``a_out_buffer``,
for their active sweep or read-out,   ``a_sweep_reader_active``, ``a_out_reader_active``,
on its own buffer                     ``stn_tb_invariants.a_readout_buffer``
===================================== =================================================================

At most one buffer is in its write state because ``stn_sched`` runs one
half-iteration at a time. ``stn_stop`` itself accepts two writers, and its unit
test allocates both buffers at once, so that rule is checked at the top level
through ``a_write_state`` and not in ``stn_stop``.

The harness invariants below stay formal-only:

* The wait bounds of the free units (``UNIT_MAX``, ``HANDSHAKE_MAX``, the run
  time of the free decode stage and the answer time of the free
  ``stn_qpp_check``) and the stay limits of the oldest job, its budget and the
  age of every job (tasks ``head`` and ``age``). They count cycles of the
  models. The real units have no such bound, and in simulation
  ``stn_csr.a_head_progress`` bounds the oldest job at 2^24 - 1 cycles.
* The relations between the free readers, CRC unit and packer of ``stn_stop``
  in the ownership harness. The real readers work differently, and
  ``a_sweep_reader_active`` and ``a_out_reader_active`` take their place.
* The upper slot-index bits of each stage being zero, which matters only with
  four ring slots.
* The slot states and the halt flag of ``stn_csr`` equal to the shadow. In the
  product a shadow kept from the same ports would repeat the update rule of
  ``dispatched_r``, ``reported_r`` and ``halted_r``, so it is not written. The
  stage contents are tied to ``dispatched_r`` instead.

In simulation the progress of jobs is therefore checked only by
``stn_csr.a_head_progress``, with its bound of 2^24 - 1 cycles, and by the
cycle watchdog of the testbench (test plan, section "Running"). The bounds of
58 and 232 cycles of the tasks ``head`` and ``age`` hold for the timing of
the free units only.

Every assertion that was added for this table fired on a one-line fault,
planted in a scratch copy of the design and run through a test that reaches
it (the unit tests of ``stn_stop`` and ``stn_csr`` or a top-level test). The
faults are not kept in the project.

Deliberate test bugs
--------------------

``dv/formal/bugs.tsv`` holds two deliberate test bugs for each harness, each a
one-line change of an RTL file. ``make formal-bugs`` copies ``rtl/`` and
``dv/formal/`` into ``build/formal/bugs/<id>/``, applies the change to the
copy (the old text must occur exactly once in its file), and runs the
``base`` task of the harness there. A run passes only when the task ends in
FAIL, writes a trace, and lists the assertion named in the table among the
assertions that fail in the trace. The design itself is never changed, and
the target fails if the table has fewer than four rows.

================ ========= ============================================== ================================== ====
bug              harness   change                                         failing assertion                  step
================ ========= ============================================== ================================== ====
``early-post``   order     ``stn_csr`` posts a completion in the cycle    posting in ring order              22
                           its report is written, even when the report    (``reported_r[post_slot]``)
                           is not for the oldest job
``owned-pick``   ownership ``stn_sched_decode`` picks buffer 1 whenever   no owner of a buffer that          21
                           buffer 0 is free, even while buffer 1 is       ``stn_stop`` reports free
                           owned                                          (``port_owner[b] == '0``)
``stale-report`` order     ``stn_sched`` keeps its report register valid  empty after reset                  2
                           through reset, so a report of a job from       (``holds == '0 && !cmpl_valid``)
                           before the reset is offered after it
``stale-owner``  ownership ``stn_stop`` keeps its buffer states through   nothing owned after reset          2
                           reset, so a buffer owned before the reset is   (``stop_buf_free == 2'b11``)
                           still owned after it
================ ========= ============================================== ================================== ====

``early-post`` and ``owned-pick`` fail within the first job after reset. The
prove tasks alone do not give a trace for them. Run on the same copies, the
``order`` and ``own`` tasks pass their base cases of 6 and 8 cycles and end
in UNKNOWN at the induction step. The two reset bugs fail in the first cycle
after the reset that opens the trace, because that reset already meets any
state of the design (see Limits). The four runs take about 40 s
together, so ``formal-bugs`` is part of ``make formal``.

Summary
-------

The rows of the other units are taken from their notes (QPP interleaver,
section "Verification", early state decision, section "Formal proof", and
DMA), which give their results.

============ =========== ============================================ ========== ==========
target       task        checks                                       method     result
============ =========== ============================================ ========== ==========
formal-qpp   k40 to k64  permutation and distinct banks at K = 40,    BMC 131 to PASS
                         48, 56 and 64 with their LTE pairs           137
formal-qpp   k40_any to  the same for every pair the dispatch check   BMC 131 to PASS
             k64_any     accepts at those K                           137
formal-esd   prove_w10   reachability of decided states and bits,     k-ind. 4   PASS
                         start state, memory and record, W = 10
formal-esd   prove_w20   the same at W = 20                           k-ind. 4   PASS
formal-esd   cover       a later pass next to an earlier decision,    cover 40   PASS
                         start-state cases
formal-dma   outstanding at most eight reads outstanding              k-ind. 2   PASS
formal-dma   reads0 to   read beats reach their own command once and  k-ind. 1   PASS
             reads2      in order, errors end only their own command,
                         one stream each, 16-beat read buffers
formal-dma   writes0 to  write responses reach their own command,     k-ind. 1   PASS
             writes2     errors end only their own command, one
                         stream each, product write buffers
formal-dma   cover       eight reads open from one stream, a second   cover 20   PASS
                         command held, error endings
formal-order base        all order, progress and reset assertions     BMC 42     PASS
                         from reset, with later resets free
formal-order order       job order, reports, posting, halt, reset     k-ind. 6   PASS
formal-order head        progress of the oldest job, 58 cycles        k-ind. 24  PASS
formal-order age         progress of every job, 232 cycles            k-ind. 4   PASS
formal-order cover       error, halt and encode cases, first          cover 42   PASS
                         completions, completion after a reset
formal-own   base        all ownership and reset assertions from      BMC 32     PASS
                         reset, with later resets free
formal-own   own         LLR sets, hard-decision buffers, releases,   k-ind. 8   PASS
                         reset
formal-own   cover       loads under a decode, aborts, drops, first   cover 60   PASS
                         releases, release after a reset
formal-bugs  base        four deliberate test bugs on copies          BMC 42, 32 FAIL, as
                                                                                 required
============ =========== ============================================ ========== ==========

The stream properties of ``stn_dma`` with two commands per stream are
proved without a bound in ``make formal``, one stream per task, at 16-beat
read buffers and the product write buffers. The proofs at the product read
buffers, and the bounded runs from reset (11 steps for the reads, 12 for the
writes) with their covers, run in ``make formal-dma-streams`` outside it. The
DMA note, section "Formal checks", gives their results and run times, which
are not part of the run below.

Run times
~~~~~~~~~

We measured the times below in that run of ``make formal``, on a shared
8-core machine with a load average near 14.
The wall-clock time of each target is what CI waits for, and the process time
is the solver time that SymbiYosys reports, which is closer to what a free
machine needs.

============ ============ ========== =============
target       task         wall clock process time
============ ============ ========== =============
formal-order base         2 min 18 s 1 min 56 s
formal-order order        22 s       24 s
formal-order head         1 min 4 s  1 min 8 s
formal-order age          46 s       41 s
formal-order cover        2 min 49 s 3 min 40 s
formal-order (target)     2 min 50 s
formal-own   base         17 s       10 s
formal-own   own          9 s        8 s
formal-own   cover        58 s       56 s
formal-own   (target)     58 s
formal-bugs  early-post   14 s
formal-bugs  owned-pick   8 s
formal-bugs  stale-report 11 s
formal-bugs  stale-owner  6 s
formal-bugs  (target)     40 s
============ ============ ========== =============

The tasks of a target run in parallel, at most two at a time, and the four
bug runs one after the other. Before the reset was made free, the order
and ownership targets took 2 min 24 s together, run one after the other on
the same machine at a similar load, against 3 min 48 s here. The run times
of the other targets are in their notes.

Limits
------

* The order proof uses four ring slots and the ownership proof any K, with
  the free units above. The decode stage of the order harness and the readers
  of ``stn_stop`` in the ownership harness are not the RTL, so their own
  behaviour is checked by the unit and top-level tests only.
* The progress bounds hold for the bounds of the free units. In the product
  they scale with the time of the real units, which the tests measure.
* The ``base`` tasks are bounded. A fault that needs more than 42 cycles
  after reset (order) or 32 (ownership) gives no trace, and the prove tasks
  report it as a FAIL or an UNKNOWN.
* Reset is free in every cycle after the first, and every free unit and
  model is reset with the block. A peer that kept running through a reset
  of the block, such as an AXI4 subordinate with a reset of its own, is
  outside the proofs, because the specification rules it out (interface
  note, section "Reset").
* Every register of the design without a reset starts from any value, so
  the reset in cycle 0 already meets every state of the design that a reset
  in mid-operation can meet. What the free reset adds is resets of any length
  in any cycle of the prove and ``base`` tasks, with the shadow, the host and
  the free units taken through them, and the rules that span a reset.
* The reset and release rules have concurrent twins in ``stn_csr``,
  ``stn_csr_axil``, ``stn_stop``, ``stn_sched`` and its five stages (see the
  two property tables), on in every test that compiles them. The invariants
  that each harness adds for its induction step have twins too, except the
  ones that "Invariants in simulation" leaves formal-only: the bounds of the
  free units and the stays of the oldest job, the free readers of
  ``stn_stop``, the slot-index width with four slots, and the slot and halt
  state of ``stn_csr`` against the shadow.
* The twins that tie the stage registers of ``stn_sched`` to the job shadow
  and to the buffer states of ``stn_stop`` sit in ``stn_tb_invariants`` and run
  in the top-level tests only. The unit tests of ``stn_sched`` and
  ``stn_stop`` do not check them, and the checker reads internal registers by
  name, so a change of those registers must be carried into it. The rules of
  the property tables that involve another unit stay written in
  ``stn_sched`` on the ports through which it sees that unit (the free flags
  of ``stn_stop``, the busy flags of rate recovery and the encoder, and the
  LLR read return and write-idle flags of the memory).
* The cut points and free RAM data only widen the behaviour, so a property
  proved here also holds for the real logic behind them.
* ``read_slang`` keeps an ``anyseq`` attribute on a declaration but makes no
  free value of it, so both scripts run ``setundef -undriven -anyseq`` before
  ``prep``. Without it, the undriven nets were folded to constants.
