Mutants
=======

A mutant is a one-line fault planted in the RTL to show that a unit test
notices it. The mutants below are deliberate test bugs. Each is applied to
a copy of the repository under ``build/mutants/<id>/src`` and built there, and
the RTL in ``rtl/`` never carries one. No parameter, define or port of the
product selects a mutant.

Drawing the lines
-----------------

``dv/mutants/draw.sh`` lists the candidate lines of ``rtl/<unit>/*.sv`` for the
units it is given, by default the nine units of the first draw, ``prim``,
``csr``, ``dma``, ``ratedm``, ``qpp``, ``llrmem``, ``siso``, ``stop`` and
``sched``. It skips generated files, conditional
compilation (the assertion blocks), port lists, declarations, typedef bodies,
loop and generate headers, parameter overrides, system tasks and comments, and
every line that no operator changes. An operator never matches inside ``[]``,
so bit selects and part selects are left alone.

A line is control when it sits in a state ``case``, in a reset branch, or
names a control signal (a word such as ``state``, ``valid``, ``ready``,
``en``, ``count``, ``index``, ``last``, ``owner``, ``iter`` or ``rst`` in one
of its identifiers). Every other line is datapath. The rule is a keyword rule,
and the classes were not corrected by hand afterwards, so a few rows sit in
the less obvious class (``live_r`` in M20 is sequencing logic but has no
keyword).

Each class is shuffled with ``shuf``, whose random source is an AES-CTR stream
from ``openssl`` keyed by the seed (``satun-tdec-mutants-1``) and the class
name. The lines are then taken round-robin over the units in shuffled order,
15 per class, so every unit has at least one control and one datapath row.
The fault of a line is drawn the same way, keyed by file and line, among the
operators of ``dv/mutants/operators.txt`` that change it, and replaces the
first match on the line.

============ ============ =====================================================
operator     becomes      note
============ ============ =====================================================
``==``       ``!=``
``!=``       ``==``
``&&``       ``||``
``||``       ``&&``
``<``        ``<=``
``<=``       ``<``        comparison only, a non-blocking assignment is skipped
``>``        ``>=``
``>=``       ``>``
``+``        ``-``        not ``++`` or ``+:``
``-``        ``+``        not ``->``, ``--`` or ``-:``
``1'b1``     ``1'b0``
``1'b0``     ``1'b1``
``'1``       ``'0``
``'0``       ``'1``
``~``        removed      bitwise only
``!``        removed      not ``!=``
``|``        ``&``        not ``||`` or ``|->``
``&``        ``|``        not ``&&``
``^``        ``|``        not ``~^``
============ ============ =====================================================

``dv/mutants/mutants.tsv`` holds one row per mutant: id, unit, class, file,
line, old text, new text and the test target that must catch it, which is the
unit's own target. The table was drawn once, on the RTL of commit ``18a8281``,
and written before any mutant ran. A row leaves it only when its mutant does
not build or its line is gone, with that reason in section "Rows that left
the table". A later draw with another seed appends rows and never draws a line
that is already in the table. The line number of a row is the one in the
commit that wrote the row, and the runner follows the line from there.

The units that landed after the first draw got one draw each, with its own
seed and two rows per class, in the change where their own tests first
passed:

=========== ============================================================ ==========
unit        command                                                      rows
=========== ============================================================ ==========
``esd``     ``dv/mutants/draw.sh -s satun-tdec-mutants-esd -n 2 esd``    M31 to M34
``enc``     ``dv/mutants/draw.sh -s satun-tdec-mutants-enc -n 2 enc``    M35 to M38
=========== ============================================================ ==========

Running
-------

``make mutants`` is a CI target of its own, apart from ``make test``. It makes
one target per row, ``mutant-<id>``, so the rows share the job slots of
``make -jN`` with the other targets, and the rows of the longest tests are
started first. A row starts once its own test target has passed unmutated, because a
failing run of a mutant would prove nothing otherwise. For each row
``dv/mutants/run.sh``:

1. copies the files of the checkout that git tracks or would track (``git
   ls-files --cached --others --exclude-standard``) to
   ``build/mutants/<id>/src``,
2. finds the line that holds the old text, comparing text with its runs of
   blanks collapsed, so a line that was only reformatted still matches. Where
   the commit that wrote the row holds the old text at the row's line, that
   line is followed through ``git diff -w`` from that commit to the checkout.
   Otherwise the row's line is taken if it holds the text, and failing that
   the only line of the file that does. If none is found, the row is reported
   as ``line gone``,
3. replaces the line with the new text, keeping its indentation,
4. runs the row's test target in the copy with ``BUILD`` set to
   ``build/mutants/<id>/build`` and a wall-clock limit of 1,200 s
   (``MUTANT_LIMIT``),
5. for a survivor with a proof file, runs ``eqy -j 4`` on it with twice that
   limit, and reports a survivor listed in ``dv/mutants/waivers.tsv`` as
   waived.

The unit testbenches are built again for every row. Verilator's C++ objects
go through ``ccache``, whose cache the unmutated test targets fill in
``build/ccache``, so a row recompiles only the objects that its mutation
changed. The cache reuses an object only for the same preprocessed source and
compiler options, so it does not change what is simulated.

When every row has run, ``run.sh -r`` prints one line per row and ``N passed,
M failed``. The target fails on any failed row, on a table of fewer than 30
rows, on more than two waived rows, on a waiver or proof file that names no
row, and when ``verilator``, ``make``, ``perl``, ``timeout``, ``tar``,
``git``, ``ccache`` or, with proof files present, ``eqy`` is missing. It also
fails in a shallow clone, because moved lines are followed through the
history.

============== ============================================================ ======
result         meaning                                                      counts
============== ============================================================ ======
``killed``     the simulators built and the test then failed with a failed  passed
               check, an assertion or the testbench's cycle watchdog in
               its log. The first of them in the log names the kind
``equivalent`` the test passed and ``eqy`` proved the mutant equivalent     passed
``waived``     the test passed and the row has a written waiver             passed
``survived``   the test passed                                              failed
``no-build``   a simulator of the test did not build, which is not a kill.  failed
               The row must leave the table
``line gone``  no line of the file holds the old text. The row must leave   failed
               the table
``timeout``    the wall-clock limit ended the test or the proof, which is   failed
               not a kill
``error``      the test failed without a verdict in its log (a crash or a   failed
               missing tool), which is not a kill
``not run``    the row has no result in the build folder                    failed
============== ============================================================ ======

``run.sh`` also runs rows by hand: ``run.sh -j N M05 M06`` runs the named rows
(every row without ids), N at a time, and reports them. ``-t`` sets the
limit and ``-b`` the build folder.

Equivalence proofs
------------------

``dv/mutants/eqy/<id>.eqy`` compares ``gold/``, a copy of the unmutated tracked
files, with ``gate/``, the mutated copy, both read by ``read_slang`` with
``SYNTHESIS`` defined. Each file names its cut points in a ``match`` section
and says why the mutant is equivalent. The ``sat`` strategy proves every
partition from any state by induction, so it cannot use a fact that holds
only in states reached from reset, and it compares the write data of a RAM
also in cycles without a write. A mutant that stays hidden only because of
such a fact (a reset value that every start overwrites, a port protocol,
data that no write takes) cannot be proved this way. Two of those are waived,
each with its reason in ``dv/mutants/waivers.tsv``.

Results
-------

The result column gives the outcome of the run described in section "What was
run". Where the line has moved since the row was written, the table gives the
row's line and the line where the runner found it.

.. list-table::
   :header-rows: 1
   :widths: 5 7 8 24 24 24 8 10

   * - id
     - unit
     - class
     - file:line
     - old
     - new
     - test
     - result
   * - M01
     - csr
     - datapath
     - ``csr/stn_csr.sv:348``
     - ``wr_old = '0;``
     - ``wr_old = '1;``
     - ``test-csr``
     - equivalent (eqy)
   * - M02
     - csr
     - control
     - ``csr/stn_csr.sv:366``
     - ``default: wr_accept = 1'b0;``
     - ``default: wr_accept = 1'b1;``
     - ``test-csr``
     - killed (check)
   * - M03
     - csr
     - datapath
     - ``csr/stn_csr.sv:609``
     - ``.i_wmask({LANE_W{1'b1}}),``
     - ``.i_wmask({LANE_W{1'b0}}),``
     - ``test-csr``
     - killed (assertion)
   * - M04
     - dma
     - datapath
     - ``dma/stn_dma_buffer.sv:106``
     - ``staged_nxt = staged_r - 1'b1;``
     - ``staged_nxt = staged_r - 1'b0;``
     - ``test-dma``
     - killed (assertion)
   * - M05
     - dma
     - control
     - ``dma/stn_dma_wr_stream.sv:123``
     - ``push_strb = push_strb & strb_first_r;``
     - ``push_strb = push_strb | strb_first_r;``
     - ``test-dma``
     - killed (check)
   * - M06
     - dma
     - control
     - ``dma/stn_dma_wr_stream.sv:173``
     - ``queued_nxt = queued_r + QUEUED_W'(i_req_grant) - QUEUED_W'(i_burst_sent);``
     - ``queued_nxt = queued_r - QUEUED_W'(i_req_grant) - QUEUED_W'(i_burst_sent);``
     - ``test-dma``
     - killed (assertion)
   * - M07
     - llrmem
     - datapath
     - ``llrmem/stn_llrmem.sv:79, now 91``
     - ``assign word1_wmask = i_ld1_field[b] == LLR_FIELD_SYS ? SYS_MASK : PAR1_MASK;``
     - ``assign word1_wmask = i_ld1_field[b] != LLR_FIELD_SYS ? SYS_MASK : PAR1_MASK;``
     - ``test-llrmem``
     - killed (check)
   * - M08
     - llrmem
     - control
     - ``llrmem/stn_llrmem.sv:162, now 184``
     - ``!(hold_go && hold_row_r[0] == write_half);``
     - ``!(hold_go || hold_row_r[0] == write_half);``
     - ``test-llrmem``
     - killed (check)
   * - M09
     - prim
     - control
     - ``prim/stn_fifo.sv:65``
     - ``count_r <= '0;``
     - ``count_r <= '1;``
     - ``test-prim``
     - killed (assertion)
   * - M10
     - prim
     - datapath
     - ``prim/stn_ram_1p.sv:54``
     - ``assign read = i_rd && (row == ROW_WIDTH'(r));``
     - ``assign read = i_rd || (row == ROW_WIDTH'(r));``
     - ``test-prim``
     - killed (check)
   * - M11
     - qpp
     - datapath
     - ``qpp/stn_qpp.sv:65``
     - ``collide = 1'b0;``
     - ``collide = 1'b1;``
     - ``test-qpp``
     - killed (check)
   * - M12
     - qpp
     - control
     - ``qpp/stn_qpp.sv:165``
     - ``fwd_stage_r <= '0;``
     - ``fwd_stage_r <= '1;``
     - ``test-qpp``
     - killed (check)
   * - M13
     - qpp
     - datapath
     - ``qpp/stn_qpp_setup.sv:116``
     - ``position_r <= position_e'(position_r + 2'd1);``
     - ``position_r <= position_e'(position_r - 2'd1);``
     - ``test-qpp``
     - killed (assertion)
   * - M14
     - qpp
     - control
     - ``qpp/stn_qpp_setup.sv:234``
     - ``position_bits_r <= bank_base_r[t] + offset;``
     - ``position_bits_r <= bank_base_r[t] - offset;``
     - ``test-qpp``
     - killed (assertion)
   * - M15
     - ratedm
     - control
     - ``ratedm/stn_ratedm.sv:338``
     - ``llr_live_r <= 1'b0;``
     - ``llr_live_r <= 1'b1;``
     - ``test-ratedm``
     - waived
   * - M16
     - ratedm
     - control
     - ``ratedm/stn_ratedm_colbuf.sv:193``
     - ``rd[{slot_r[2], BANK_W'(s)}] = draining && (slot_r < desc.length_a[bank]);``
     - ``rd[{slot_r[2], BANK_W'(s)}] = draining && (slot_r <= desc.length_a[bank]);``
     - ``test-ratedm``
     - killed (check)
   * - M17
     - ratedm
     - datapath
     - ``ratedm/stn_ratedm_pkg.sv:159``
     - ``return llr_t'(-CH_MAX);``
     - ``return llr_t'(+CH_MAX);``
     - ``test-ratedm``
     - killed (check)
   * - M18
     - ratedm
     - datapath
     - ``ratedm/stn_ratedm_walk.sv:218, now 229``
     - ``end else if (region_a == REGION_TAIL) begin``
     - ``end else if (region_a != REGION_TAIL) begin``
     - ``test-ratedm``
     - killed (check)
   * - M19
     - sched
     - control
     - ``sched/stn_sched_decode.sv:302, now 323``
     - ``if (abort || barrier) begin``
     - ``if (abort && barrier) begin``
     - ``test-sched``
     - killed (check)
   * - M20
     - sched
     - datapath
     - ``sched/stn_sched_decode.sv:303, now 324``
     - ``live_r <= 1'b0;``
     - ``live_r <= 1'b1;``
     - ``test-sched``
     - killed (check)
   * - M21
     - sched
     - datapath
     - ``sched/stn_sched_dispatch.sv:92, now 122``
     - ``if (desc_r.crc_len > CRC_LEN_W'(CRC_MAX)) begin``
     - ``if (desc_r.crc_len >= CRC_LEN_W'(CRC_MAX)) begin``
     - ``test-sched``
     - killed (assertion)
   * - M22
     - sched
     - control
     - ``sched/stn_sched_load.sv:120``
     - ``clk_en_r <= 1'b0;``
     - ``clk_en_r <= 1'b1;``
     - ``test-sched``
     - killed (assertion)
   * - M24
     - siso
     - control
     - ``siso/stn_siso_bwd.sv:122``
     - ``if (!i_rst_n || i_flush) begin``
     - ``if (i_rst_n || i_flush) begin``
     - ``test-siso``
     - killed (check)
   * - M25
     - siso
     - datapath
     - ``siso/stn_siso_bwd.sv:163``
     - ``assign branch.diff[0] = sys_metric + parity_metric;``
     - ``assign branch.diff[0] = sys_metric - parity_metric;``
     - ``test-siso``
     - killed (check)
   * - M26
     - siso
     - datapath
     - ``siso/stn_siso_bwd.sv:165``
     - ``assign branch.diff[2] = parity_metric - sys_metric;``
     - ``assign branch.diff[2] = parity_metric + sys_metric;``
     - ``test-siso``
     - equivalent (eqy)
   * - M27
     - stop
     - datapath
     - ``stop/stn_stop.sv:99, now 105``
     - ``bank_bit = '0;``
     - ``bank_bit = '1;``
     - ``test-stop``
     - waived
   * - M28
     - stop
     - control
     - ``stop/stn_stop.sv:254, now 265``
     - ``assign wr = i_rst_n && hd_valid_r && (hd_buf_r == 1'(b)) && bank_write_r[bank];``
     - ``assign wr = i_rst_n || hd_valid_r && (hd_buf_r == 1'(b)) && bank_write_r[bank];``
     - ``test-stop``
     - killed (assertion)
   * - M29
     - stop
     - datapath
     - ``stop/stn_stop_crc.sv:66, now 68``
     - ``holding_r <= 1'b0;``
     - ``holding_r <= 1'b1;``
     - ``test-stop``
     - killed (check)
   * - M30
     - stop
     - control
     - ``stop/stn_stop_reader.sv:185, now 186``
     - ``: ((WORD_BITS'(1) << chunk_count) - 1'b1);``
     - ``: ((WORD_BITS'(1) << chunk_count) + 1'b1);``
     - ``test-stop``
     - killed (check)
   * - M31
     - esd
     - datapath
     - ``esd/stn_esd.sv:67``
     - ``set[{r1_r2, 1'b0}] = 1'b1;``
     - ``set[{r1_r2, 1'b0}] = 1'b0;``
     - ``test-esd``
     - killed (assertion)
   * - M32
     - esd
     - datapath
     - ``esd/stn_esd.sv:175, now 182``
     - ``entry = '0;``
     - ``entry = '1;``
     - ``test-esd``
     - killed (assertion)
   * - M33
     - esd
     - control
     - ``esd/stn_esd.sv:349, now 360``
     - ``gained_now = ((stage_r[1:0] != 2'd0) && gained_r) || accept;``
     - ``gained_now = ((stage_r[1:0] != 2'd0) && gained_r) && accept;``
     - ``test-esd``
     - killed (assertion)
   * - M34
     - esd
     - control
     - ``esd/stn_esd.sv:386, now 415``
     - ``assign ram_wr = i_rst_n && wr_pending_r;``
     - ``assign ram_wr = i_rst_n || wr_pending_r;``
     - ``test-esd``
     - killed (assertion)
   * - M35
     - enc
     - control
     - ``enc/stn_enc.sv:115``
     - ``if (state_r == ENC_GEOM) begin``
     - ``if (state_r != ENC_GEOM) begin``
     - ``test-enc``
     - killed (check)
   * - M36
     - enc
     - datapath
     - ``enc/stn_enc.sv:257, now 267``
     - ``assign o_rd_cmd_bytes = (DMA_BYTES_W'(job_r.k) - DMA_BYTES_W'(job_r.f) + DMA_BYTES_W'(7)) >> 3;``
     - ``assign o_rd_cmd_bytes = (DMA_BYTES_W'(job_r.k) + DMA_BYTES_W'(job_r.f) + DMA_BYTES_W'(7)) >> 3;``
     - ``test-enc``
     - killed (assertion)
   * - M37
     - enc
     - control
     - ``enc/stn_enc_walk.sv:98``
     - ``if (!i_rst_n) begin``
     - ``if (i_rst_n) begin``
     - ``test-enc``
     - killed (check)
   * - M38
     - enc
     - datapath
     - ``enc/stn_enc_walk.sv:111``
     - ``chunk_r <= '0;``
     - ``chunk_r <= '1;``
     - ``test-enc``
     - killed (assertion)

Survivors
---------

Twelve mutants survived the first run of the first draw. Each was closed as
follows, and none of them survives now.

* M08 (``llrmem``): a write was held whenever its half matched the half of the
  last held row, one cycle late but never lost. ``tb_stn_llrmem.sv`` gained
  ``free_writes``: a write meeting no read goes at once, also beside a held
  write to the other half, and the rows are read back.
* M16 (``ratedm``): an extra column-buffer read past the end of a bank.
  ``tb_stn_ratedm.sv`` now counts column-buffer RAM reads in every completed
  job and expects one per load-port value, because only the banks still
  draining are read.
* M17 (``ratedm``): the negative bound of the HARQ combining sum, which first
  transmissions cannot reach since their stored value is zero.
  ``tb_stn_ratedm.sv`` gained ``test_combine``, which checks the combining
  function over every pair of stored and fresh values against the model's
  saturation.
* M19 and M20 (``sched``): engine input after an abort was no longer blocked,
  so the data of reads in flight reached the engines. ``tb_stn_sched.sv``
  now fails on any engine input between an abort and the next engine start.
* M22 (``sched``): the rate recovery clock enable stayed high in the first
  cycle after reset. ``tb_stn_sched.sv`` now checks that this enable is high
  exactly from a load's start pulse through its done pulse, and during reset.
* M01 (``csr``): the unused upper bits of the old register value. Proved
  equivalent by ``eqy``.
* M26 (``siso``): ``diff[2]`` of the backward branch table, which the backward
  compare never selects. Proved equivalent by ``eqy``.
* M15 (``ratedm``) and M27 (``stop``): waived, see ``waivers.tsv``.
* M12 (``qpp``): the reset value of the forward stage counter. Every start
  sets it to 0, so only a forward step before the first start after a reset
  shows it. The interleaver note does not forbid that step, and it says that
  a step moves the lanes to the next stage and that ``o_fwd_row_nat`` shows
  the stage. The first run took such a step to be outside the protocol and
  left the row open.
  ``tb_stn_qpp.sv`` gained ``step_after_reset``, with a reset while the
  forward lanes step, a setup, then a step with no start, which must advance
  ``o_fwd_row_nat`` by one. The mutant wraps the counter to 0 instead and is
  killed by that check.

Rows that left the table
------------------------

M23 (``siso``, the held flag of the neighbour's segment beta) left the table
because its line is gone. The flag only stopped the store at the end of a
half-iteration in which no beta had arrived from engine t + 1, and that cannot
happen, because the four engines take the same start, segment length and input
strobes, so the beta of engine t + 1 arrives in the cycle in which this engine
sends its own, at the end of its window 0 and before its finish. The flag was
removed from ``stn_siso``, and the assertion ``a_seg_beta_before_finish`` now
checks in every test that a beta arrived in each half-iteration that finishes.
``make test-siso`` passed with the change and the assertion never fired.
The removal rests on that argument, the assertion and simulation, and no
proof was made of it.

No other row has left the table. Every line of the rows on files that were
later reformatted to Verible's style (``rtl/stop``, ``stn_llrmem.sv`` and
``stn_sched_load.sv``) was found again: M07, M08, M27 and M28 by the diff,
M22, M29 and M30 at unchanged lines. The synchronous resets later added to
the job counters of ``stn_stop_crc``, ``stn_stop_reader`` and
``stn_sched_load`` moved M29 by two lines and M30 by one, and the runner
found both by the diff. M22 stayed at its line. The reset of the job fields
of ``stn_enc`` moved M36 by ten lines, and M35 stayed at its line.

What was run
------------

All 37 rows ran with ``make -j8 mutants`` in a clean clone, on the RTL of
commit ``4ff917a`` and with an empty ``HOME``. The machine was shared with
other builds and layout runs, and its load average stayed between 30 and 50
on eight cores. The target took 67 minutes of wall time. The eleven unit test targets
that the rows wait for took the first 27 minutes, and the rows the other 40.

* 33 rows were killed, 14 by an assertion and 19 by a check, as named by the
  first failure in each log. No row needed the cycle watchdog.
* M26 was proved equivalent by ``eqy`` in 681 s.
* M15 and M27 survived and are waived.
* M01 survived its test as before, and its ``eqy`` proof was stopped at the
  limit of 1,200 s that the runner then gave it, with every partition that it
  had reached proved. The runner now gives a proof twice the limit of the test
  and four processes. Run again with that runner
  (``dv/mutants/run.sh -j 2 M01 M26``) at a load average near 35, M01 was
  proved equivalent in 662 s and M26 in 280 s, so the result column gives
  both as equivalent.

The same rows also ran inside ``.ci/run`` in a second clean clone, partly at
the same time. There all 37 passed with the same results, M01 proved in
947 s and M26 in 368 s, and the rows ran in the last 22 of its 72 minutes,
after ``make test`` had built and passed the unit tests they wait for.

All 37 rows ran again inside ``.ci/run`` in a clean clone of the RTL with the
registered access strobes and the counter resets, before the registered
memory ports of ``stn_siso``, with three layouts on the machine. They gave the
same outcomes. 33 were killed, M01 was proved equivalent in 196 s and M26 in
79 s, and M15 and M27 were waived. The whole ``.ci/run`` took 31 minutes. A
later ``.ci/run`` on the RTL with the registered memory ports passed all 37
rows again, and its per-row outcomes are not given here. In the ``.ci/run``
of the concurrent twins of the ``stn_sched`` rules, 36 rows gave the outcomes
of the table and M21 was cut by the 1,200 s limit behind three layouts. Run
again alone, M21 was killed by an assertion in 546 s. The last CI run (test
plan, section "CI run") passed all 37 rows again.

In every row the build took more than 90% of the time. Verilator flattens the
design into a few large C++ files of the model's root, every mutation changes
them, and their compilation (up to 10 minutes each for ``stn_dma`` at that
load) is the cost that the compiler cache cannot remove. The unit tests
themselves ran for seconds in most killed rows, because a
killed test stops at its first failed check or assertion. Before the cache,
one build of the ``stn_csr`` testbench took 375 s at the same load, and a
mutated one 59 s with the cache.

After the access strobes of ``stn_siso`` were registered and the job counters
of ``rtl/stop``, ``rtl/enc`` and ``stn_sched_load`` got a synchronous reset,
the rows on the changed files (M22, M29 and M30) ran again on the RTL of
commit ``8278efe`` with ``make -j3 mutant-M22 mutant-M29 mutant-M30`` and
``run.sh -r``, which took 375 s of wall time including the unmutated ``make
test-sched`` and ``make test-stop``. No row of the table sits in
``stn_siso.sv``, ``stn_top.sv``, ``stn_sched_stats.sv``,
``stn_enc_trellis.sv`` or ``stn_enc_pack.sv``. When the job fields of
``stn_enc`` got their reset, M35 and M36 ran again the same way on the RTL of
commit ``80ffc0e``, in 41 s including the unmutated ``make test-enc``. All
five were killed, and the result column gives these runs for them:

==== ============ ============ ========================================
row  full run     this run     first failure in the log now
==== ============ ============ ========================================
M22  check        assertion    ``a_load_set_apart`` of ``stn_sched``,
                               added after the full run
M29  check        check
M30  check        check
M35  assertion    check        the output bytes of K = 40 jobs, ahead
                               of ``a_position_in_buffer``
M36  assertion    assertion
==== ============ ============ ========================================

For the other 32 rows the result column gives the kind of failure of the
first full run. The later run inside ``.ci/run`` gave the same outcome for
every row.

The results of earlier runs, before the table was followed through the
history, are in the history of this note.
