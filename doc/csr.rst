stn_csr
=======

``stn_csr`` is the host side of the block. It holds the registers of the
interface note, keeps the 16 descriptor slots in one single-port RAM, hands
the next descriptor to ``stn_sched`` and posts job reports to the completion
queue in ring order. It is split into three modules:

* ``stn_csr_axil`` runs the AXI4-Lite channels and presents one write and one
  read request at a time.
* ``stn_csr_desc`` holds the ring RAM, gives its port to the host or to the
  fetch, and parses the fetched words into the descriptor on offer.
* ``stn_csr`` decodes the requests, applies the ring rules, sequences the
  fetch, stores completions, keeps the halt and drives the interrupt.

.. code-block:: text

   AXI4-Lite --> stn_csr_axil --wr/rd--> register file, ring rules
                                            |            |
                                            |       fetch sequencer
                                            v            v
                     stn_csr_desc:  ring RAM 256 x 32 --> desc_r --> o_desc
                                                                   (stn_sched)
   i_cmpl --> completion lanes 14 x (16 x 32) --> host reads
          \-> slot state --> CQ_PI, IRQ_STATUS --> o_irq

Ports
-----

The AXI4-Lite ports and ``o_irq`` are those of the interface note.

================= ====== ============ =========================================
port              dir    type         meaning
================= ====== ============ =========================================
``o_desc_valid``  out    1            descriptor of ``DISPATCH_IDX`` offered
``i_desc_ready``  in     1            accepted, ``DISPATCH_IDX`` advances
``o_desc``        out    ``desc_t``   parsed descriptor, stable while offered
``o_desc_slot``   out    4            slot of the offered descriptor
``i_cmpl_valid``  in     1            job report
``o_cmpl_ready``  out    1            high whenever out of reset
``i_cmpl``        in     ``cmpl_t``   report contents
``i_cmpl_slot``   in     4            slot of the reported job
``o_perm``        out    32 x 5       column permutation table
================= ====== ============ =========================================

Host accesses
-------------

A write executes in the cycle after both its address and its data have been
accepted, and ``BVALID`` rises in the cycle after that. A read is issued in
the cycle after its address handshake, unless a write is waiting, and
``RVALID`` rises three cycles after the handshake. Each channel takes its next
address only after the response handshake.

* Every register field sits in byte 0. Unstrobed bits keep their value, so a
  write with ``WSTRB[0]`` low changes no register but is still checked against
  the ring rules with the unchanged value.
* A read of ``RESUME`` returns zero with OKAY. Unmapped reads return zero
  with SLVERR.
* Bits 1:0 of the address are ignored.

Descriptor fetch
----------------

When ``RING_PI`` is ahead of ``DISPATCH_IDX``, the fetch reads words 0 to 6
and 8 to 12 of the dispatch slot, one per cycle, and parses each into
``desc_r`` as it arrives. Word 7 is reserved, so it is skipped. The
descriptor is offered once all twelve words are in, 15 cycles after the
``RING_PI`` write executes when the host leaves the RAM alone. Host reads and
writes of ``DESC`` take the RAM port first and the fetch waits for them.
Each host channel holds one access for at least three cycles, so the fetch
always advances. The next fetch starts after the handshake, so a descriptor
can be dispatched every 15 cycles at most.

The slot being fetched and the slot on offer belong to the block, so a host
write cannot change them. The offer drops in the cycle after a report with
``halt`` set and comes back in the cycle after a ``RESUME`` write.

Completion queue
----------------

``stn_sched`` may send a report in any cycle and in any slot order, so a
report is written in the cycle it arrives. Each used completion word has a
lane of its own (``stn_ram_2p``, 16 entries). RESULT is 21 bits wide and the
other thirteen lanes (CYCLES, TAG and the eleven access counters) 32 bits,
6,992 bits in all, which the wrappers keep in flops. Words 14 and 15 are not
stored and read as zero.

Each slot has two state bits. ``dispatched`` is set by the handshake and
cleared by the report. ``reported`` is set by the report and cleared when
``CQ_PI`` passes the slot. ``CQ_PI`` advances by one in every cycle in which
the slot at ``CQ_PI`` is reported, so a report is posted one cycle after it is
written at the earliest, and never ahead of an older job. A report for a slot
that is not dispatched is dropped and stops simulation on an assertion.

A host read of a completion word is held for one cycle when a report writes
the same slot in the issue cycle, because the SG13G2 two-port macros, which
the wrapper may choose, have no collision logic.

Interrupt and halt
------------------

``IRQ_STATUS`` is the OR of the stored interrupt bits of the slots from
``CQ_CI`` up to ``CQ_PI``. ``o_irq`` is its AND with ``IRQ_ENABLE``, taken
through a register, so it follows a change of the indices one cycle later.

A halting report sets the halt and loads ``HALT`` with the job's ring index.
``stn_sched`` takes no descriptor while a job that can still halt is in
flight, so at most one halting report arrives before ``RESUME``. We keep no
comparison between halted jobs, and ``a_one_halt`` stops simulation on a
halting report that arrives while halted.

Where the interface note leaves the order free, we chose:

* A halting report in the same cycle as a ``RESUME`` write wins, so dispatch
  stays halted and ``HALT`` names the new job.
* A read and a write are both pending only once the write has its address and
  its data. A read that arrives while the write still waits for its data can
  be served first.

Note that a ``RESUME`` also releases a halt whose completion is not posted
yet. Software sees the halting job if it writes ``RESUME`` only after
``CQ_PI`` has reached ``DISPATCH_IDX`` and it has read every posted
completion, because nothing is dispatched while halted.

Reset
-----

Every READY and VALID output, ``o_cmpl_ready``, ``o_desc_valid`` and
``o_irq`` is ANDed with ``i_rst_n``, so they are low from the first cycle of
the reset, before the flops have been reset. The first access after reset is
accepted in that cycle. The control registers of the read path (source, error
flag and completion lane of a pending read) and the response codes are reset
as well. The ring RAM, the completion lanes, the parsed descriptor and the
data registers of both host channels are not reset, because control state
that is reset marks whether they hold valid data.

Assertions
----------

==================================== ==========================================
assertion                            property
==================================== ==========================================
``a_bvalid_held``, ``a_rvalid_held`` response held with stable data until
                                     taken
``a_quiet_in_reset``                 no handshake output or interrupt in reset
``a_ready_after_reset``              AWREADY, WREADY and ARREADY high in the
                                     first cycle after reset
``a_empty_after_reset``              in the first cycle after reset every index
                                     is zero, no slot is dispatched or
                                     reported, dispatch is not halted, the
                                     fetch is idle and ``o_irq`` is low
``a_ring_occupancy``                 ``RING_PI - CQ_CI`` at most 16
``a_index_order``                    ``CQ_CI <= CQ_PI <= DISPATCH_IDX <=
                                     RING_PI``
``a_unposted_jobs``                  dispatched plus reported slots equal
                                     ``DISPATCH_IDX - CQ_PI``
``a_report_once``                    a report names a dispatched, unreported
                                     slot
``a_post_in_order``                  ``CQ_PI`` passes only a reported slot
``a_offer_owned``                    no offer at ``RING_PI``
``a_offer_not_halted``               no offer while halted
``a_offer_held``                     offer held and stable until taken or
                                     halted
``a_no_accept_with_halt``            no handshake in the cycle of a halting
                                     report
``a_one_halt``                       no halting report while halted
``a_write_first``                    no read issued while a write waits
``stn_csr_desc.a_one_port_user``     host read and write of the ring RAM never
                                     meet
``stn_csr_desc.a_issue_when_asked``  the RAM port goes to the fetch only when
                                     the fetch asks for it
``stn_csr_desc.a_idle_after_reset``  no fetched word is captured in the first
                                     cycle after reset
==================================== ==========================================

Verification
------------

The unit test (``make test-csr``) runs a class-based testbench in Verilator
with assertions on, ``+verilator+rand+reset+2`` and seeds 1, 2 and 3. Its
model holds the register rules of the interface note. A scheduler stand-in
accepts descriptors after random delays and reports them out of order, with
random contents, statuses and halt flags, and sends a halting report only
while dispatch is not halted. Where the model cannot know the cycle a report
is posted, it checks ``CQ_PI``, ``STATUS``, ``IRQ_STATUS`` and ``o_irq``
against the range of values that the reports seen so far allow.

The directed parts cover the first cycle after reset, reset values, SLVERR
and ownership, write strobes, 16 reports in reverse order on consecutive
cycles, a completion read that meets its report, the interrupt bits,
halt and resume, a write and a read in one cycle, and a reset with a full
ring and accesses in flight. A random phase of 1,500 host operations with two
further resets follows. A negative run reports one job twice and passes only
if ``a_report_once`` fires. A copy of the test in which the halt section sends
a second halting report before ``RESUME`` stopped on ``a_one_halt`` in the
cycle of that report.

``make check-csr-header``, which ``make test-csr`` runs first, reads the
offsets and enumerations of ``stn_pkg`` and the tables of the interface note
with ``dv/unit/csr/check_header.py``, and the C compiler checks every macro of
``sw/stn_regs.h`` against them. A header macro that no check covers fails it.

====================== ======================================================
run                    result
====================== ======================================================
header check           823 passed, 0 failed
seed 1                 47,518 passed, 0 failed
seed 2                 53,030 passed, 0 failed
seed 3                 50,314 passed, 0 failed
negative run           assertion fired, passed
====================== ======================================================
