QPP interleaver
===============

``stn_qpp`` gives the memory addresses of the segment lanes for both
constituent decoders, and ``stn_qpp_check`` tests at dispatch whether a job's
(f1, f2) is a permutation. Both are in ``rtl/qpp`` (file list
``rtl/qpp/qpp.f``).

Address generation
------------------

The interleaver is ``pi(i) = (f1 i + f2 i^2) mod K``. We never multiply in the
per-cycle path. Each lane keeps ``pi`` and its first difference
``g(i) = pi(i + 1) - pi(i) = f1 + f2 (2i + 1) mod K`` and steps with

* ``pi(i + 1) = pi(i) + g(i) mod K``,
* ``g(i + 1) = g(i) + 2 f2 mod K``.

Every modular addition is an add followed by a compare-and-subtract of K
(``stn_qpp_pkg``), so the operands must stay below K. The dispatch checks guarantee that f1 and f2
are below K.

With ``W = K / LANES``, lane ``t`` covers stage ``tW + j``. The bank of a
position is found by comparing it with ``W``, ``2W`` and ``3W``, and its row is
the position minus the start of that bank. Because W divides K,
``pi(j + tW) mod W`` equals ``pi(j) mod W`` for any (f1, f2), so the four lanes
always share one row. Only a valid pair puts them in four different banks.

In the first decoder (``i_interleave`` low) the row is ``j`` and lane ``t``
uses bank ``t``. The recursion registers are not clocked in that case, so they
do not toggle.

Backward order
~~~~~~~~~~~~~~

The backward lanes follow the order in which the engines emit extrinsics:
window 0 of the segment from its last stage down to its first, then window 1,
and so on up to the last window, which may be partial. Inside a window a lane
steps down with ``pi(i - 1) = pi(i) - g(i - 1)`` and
``g(i - 2) = g(i - 1) - 2 f2``.

At a window change the lane jumps 63 stages forward. For this each lane keeps
an anchor at the end of the next full window. The anchor moves 32 stages per
window with

* ``pi(a + 32) = pi(a) + D(a)``, where ``D(a) = 32 f1 + f2 (64 a + 1024) mod K``,
* ``D(a + 32) = D(a) + 2048 f2 mod K``,
* ``g(a + 31) = g(a - 1) + 64 f2 mod K``.

The last window of the segment starts from an end anchor at stage ``W - 1``
instead. When W is at most 32 (K up to 128), the segment is a single window
and only the end anchor is used.

Setup
~~~~~

``i_setup`` latches K, f1 and f2 and starts a sequencer that evaluates, for
every lane in parallel, the positions ``tW``, ``tW + 31``, ``tW + 63`` and
``tW + W - 1``. Each position takes two 13-step Horner products (first
``f2 n mod K``, then ``n (f1 + f2 n) mod K``), one bit of ``n`` per cycle.
A doubling chain gives ``2 f2``, ``64 f2`` and ``2048 f2 mod K`` during the
first product.

=========================== ===================================================
stored per lane             value
=========================== ===================================================
forward start               ``pi(tW)``, ``g(tW)``
window anchor               ``pi(tW + 31)``, ``g(tW + 30)``,
                            ``D(tW + 31) = pi(tW + 63) - pi(tW + 31)``
end anchor                  ``pi(tW + W - 1)``, ``g(tW + W - 2)``
=========================== ===================================================

``o_setup_done`` pulses 118 cycles after ``i_setup``, for every K. No start or
step may be given while setup runs.

Timing
~~~~~~

All address outputs are registered. A start or step in cycle ``c`` presents
the new stage in cycle ``c + 1``, and the outputs hold until the next start
or step. ``i_fwd_start`` sets ``j = 0``. A step from the last stage
(``W - 1`` forward, the first stage of the last window backward) wraps around
to the first stage of the sequence. ``i_interleave`` is sampled with each
start, separately for the forward and backward lanes, so a backward pass can
finish while the next forward pass runs.

``o_collision`` is registered as well. It is high in the cycle after a start
or step whose new forward or backward banks name one bank twice. With a pair
that passed ``stn_qpp_check`` it never rises, and an assertion says so.

One lane
~~~~~~~~

With ``LANES = 1`` the segment is the whole block, the bank output is always
0, the row output is ``pi(i)`` itself, and rows are 13 bits wide. The encoder
uses this form. ``LANES`` must be a power of two.

Ports of ``stn_qpp``
~~~~~~~~~~~~~~~~~~~~

=================== === ========================== =================================
port                dir width                      meaning
=================== === ========================== =================================
``i_clk``           in  1
``i_rst_n``         in  1                          synchronous reset, active low
``i_setup``         in  1                          pulse, latches K, f1 and f2
``i_k``             in  ``K_W``                    block size, a multiple of LANES
``i_f1``, ``i_f2``  in  ``QPP_F_W``                coefficients, below K
``o_setup_done``    out 1                          pulse when the lanes are ready
``i_interleave``    in  1                          decoder 2, sampled with each start
``i_fwd_start``     in  1                          forward lanes to stage 0
``i_fwd_step``      in  1                          forward lanes to the next stage
``o_fwd_row``       out ``ROW_BITS``               common row
``o_fwd_row_nat``   out ``ROW_BITS``               stage ``j``
``o_fwd_bank``      out ``LANES`` x ``BANK_BITS``  bank of each lane
``i_bwd_start``     in  1                          backward lanes to their first stage
``i_bwd_step``      in  1                          backward lanes to the next stage
``o_bwd_row``       out ``ROW_BITS``               common row
``o_bwd_bank``      out ``LANES`` x ``BANK_BITS``  bank of each lane
``o_collision``     out 1                          two lanes named one bank
=================== === ========================== =================================

``ROW_BITS`` is ``$clog2(K_MAX / LANES)`` (11 for four lanes, 13 for one) and
``BANK_BITS`` is ``$clog2(LANES)``, at least 1. The setup ports are in
addition to the list of the microarchitecture note.

Permutation check
-----------------

For a K of the LTE table, (f1, f2) is a permutation exactly when f1 is odd, f2
is even, and every odd prime factor of K divides f2 and not f1.
``stn_qpp_check`` looks up the odd prime factors of K in a constant table (at
most two per K, the largest is 89) and finds ``f1 mod p`` and ``f2 mod p`` for
both primes at once by shift and subtract, one bit per cycle. ``o_done``
pulses 12 cycles after ``i_start``, and ``o_valid`` holds the answer until the
next check. K must be in the table. ``k_index`` of ``stn_pkg`` gives the table
index.

The table is ``rtl/qpp/stn_qpp_prime_pkg.sv``, the only generated RTL of the
block. It is written by ``rtl/qpp/gen_qpp_prime_pkg.py``, run from the
repository root, and its first line names the script.

================ === ============= ========================================
port             dir width         meaning
================ === ============= ========================================
``i_clk``        in  1
``i_rst_n``      in  1             synchronous reset, active low
``i_start``      in  1             pulse, latches K, f1 and f2
``i_k``          in  ``K_W``       block size from the LTE table
``i_f1``         in  ``QPP_F_W``
``i_f2``         in  ``QPP_F_W``
``o_done``       out 1             pulse with the answer
``o_valid``      out 1             the pair is a permutation
================ === ============= ========================================

Assertions
----------

* f1 and f2 below K and K a multiple of LANES within K_MIN to K_MAX at setup,
* no setup while setup runs, no lane start or step during setup,
* no bank collision,
* every lane's row equal to lane 0's row,
* K in the table and no start while a check runs (``stn_qpp_check``).

Verification
------------

``make test-qpp`` runs ``dv/unit/qpp/tb_stn_qpp.sv``. The expected positions
come from evaluating ``(f1 i + f2 i^2) mod K`` directly in 64-bit arithmetic,
and the expected check answer from a brute-force permutation test.

* Every K and pair of the LTE table, both decoders, forward and backward lanes
  at once with random stalls: every lane's bank and row against
  ``pi(tW + j)``, ``o_fwd_row_nat``, four distinct banks every cycle, the
  backward window order, the wrap after the last stage, and full coverage of
  the K positions.
* K = 40 with f1 = 3 and f2 = 2: four distinct banks every cycle, and the
  sequence is found not to be a permutation.
* One lane at K = 40, 48, 1,008, 6,144 and three random K.
* ``stn_qpp_check`` on every K with its table pair, f1 made even, f2 made odd,
  f2 missing an odd prime, f1 sharing one, f2 a multiple of the odd prime and
  three random pairs, and K = 40 with (3, 2).
* Reset while both lane sets step, and setup in the first cycle after it.
* After a reset in mid-sequence and a setup, a forward step with no start
  moves the forward lanes on by one stage.

Formal proof
~~~~~~~~~~~~

``make formal-qpp`` runs ``dv/formal/qpp/qpp.sby`` with SymbiYosys, one task
per K and kind of pair, and fails unless every task ends in PASS. The harness
``dv/formal/qpp/stn_qpp_formal.sv`` holds ``stn_qpp`` (four lanes) and
``stn_qpp_check`` in reset in cycle 0 and gives ``i_setup`` and ``i_start``
in cycle 1. In the cycle of ``o_setup_done`` (cycle 119) it starts the
forward and the backward lanes together with ``i_interleave`` high, as in
decoder 2, and from then on steps both lane sets once per cycle, so stage
``j`` is presented in cycle ``120 + j``.

In every cycle that presents a stage the harness asserts

* four different forward banks, four different backward banks and
  ``o_collision`` low,
* both rows below W and ``o_fwd_row_nat`` equal to ``j``,
* that neither lane set names a (bank, row) it has named before (one seen bit
  per position and lane set),
* for a fixed pair, that lane ``t`` names ``pi(tW + j)`` forward and
  ``pi(tW + W - 1 - j)`` backward, as ``bank W + row``, with pi taken from a
  table that the harness evaluates directly from ``(f1 i + f2 i^2) mod K`` at
  elaboration.

After W stages it asserts that each lane set has named all K positions, so
the four lanes of each set have walked a permutation of 0 to K - 1 between
them. For a fixed pair the harness also asserts that ``stn_qpp_check``
accepts it. In the ``_any`` tasks f1 and f2 are free inputs below K, f1 not
zero, and are assumed to pass ``stn_qpp_check``. Those tasks therefore cover
every pair that dispatch lets through at that K: 64 pairs at K = 40, 128 at
48, 96 at 56 and 1,024 at 64.

The runs are bounded (bounded model check from reset). At these K, W is at
most 32, so a segment is a single window, and one whole sequence is stages 0
to W - 1 forward and W - 1 down to 0 backward. The unit presents it in
cycles 120 to 119 + W, and the check that all K positions were named falls
in cycle 120 + W. Each task therefore runs 121 + W steps, and in its last
step the harness asserts that the sequence has ended, so a depth that is too
short fails instead of passing.

=========== ====== ============ ===================== ===== ====== ==========
task        K      pair         engine                depth result CPU time
=========== ====== ============ ===================== ===== ====== ==========
``k40``     40     (3, 10)      abc bmc3              131   pass   22 s
``k48``     48     (7, 12)      abc bmc3              133   pass   22 s
``k56``     56     (19, 42)     abc bmc3              135   pass   19 s
``k64``     64     (7, 16)      abc bmc3              137   pass   17 s
``k40_any`` 40     any accepted smtbmc with bitwuzla  131   pass   73 s
``k48_any`` 48     any accepted smtbmc with bitwuzla  133   pass   92 s
``k56_any`` 56     any accepted smtbmc with bitwuzla  135   pass   90 s
``k64_any`` 64     any accepted smtbmc with bitwuzla  137   pass   103 s
=========== ====== ============ ===================== ===== ====== ==========

The pairs are those of the LTE table (3GPP TS 36.212, Table 5.1.3-3). The
CPU times (user and system) were measured with two tasks at a time, on a
machine shared with other jobs. Together they come to 437 s. The target runs
four tasks at a time (``QPP_FORMAL_JOBS``, default 4), and on the shared
machine one run of it took 14 minutes of wall time and 451 s of CPU time. A run
of ``k40`` with the pair (3, 2), which is not a permutation, fails in step 14
on the assertion that ``stn_qpp_check`` accepts the pair.

The proof does not reach these cases, which ``make test-qpp`` checks by
simulation, the one-lane form at the seven K of its one-lane case and the
others on every K of the table:

* K above 128, where W is above 32 and the backward lanes jump between
  windows through the window anchors,
* the first decoder (``i_interleave`` low), the wrap after the last stage,
  and one lane.

The two lane sets start together here, while the decoder starts the
backward set later. They share only the setup outputs and ``o_collision``,
so the offset does not change either sequence.

The properties of the proof are also concurrent assertions in ``stn_qpp``,
so every Verilator test that contains the unit checks them: no bank
collision, every lane on lane 0's row, and for a pair that passes the
dispatch rule (the rule of ``stn_qpp_check``, evaluated in the assertion
code) no position named twice within one forward or one backward sequence of
decoder 2. With four lanes of W stages each, that last one means every
sequence names all K positions. ``make test-qpp`` runs them on every K and
pair of the table, including the K above 128 that the proof leaves out.
