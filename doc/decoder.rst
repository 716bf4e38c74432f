Decoder arithmetic
==================

The decode path is defined here bit-exactly, from rate recovery through the
constituent decoders and stopping to the decoded bits. The reference model
follows it line by line, and the RTL must produce the same decoded bits, soft
buffer, half-iteration count, stop reason and CRC result for every valid job.

The algorithm is the normalized log-domain MAP decoder of J. Lindblom, *Turbo
Decoding with Early State Decisions*, Linköping University, 2008 (Chapter 3,
Sections 3.4 and 3.5), with one normalization term per trellis stage shared by
both recursions. The code is the LTE turbo code of 3GPP TS 36.212, Section
5.1.3.2.

Conventions
-----------

All LLRs are ``log P(bit = 0) / P(bit = 1)`` in units of 1/4 nat, so a
positive value favours 0. Channel values are 6-bit signed and saturated to
[-31, 31]. Extrinsic and a-priori values are 8-bit signed in [-127, 127].
``sat(x, m)`` clamps ``x`` to [-m, m].

The encoder state is the shift register (r1, r2, r3) with r1 the newest bit,
numbered ``s = 4*r1 + 2*r2 + r3``. For input bit ``u`` in state ``s``:

* feedback ``a = u ^ r2 ^ r3``,
* parity ``p = a ^ r1 ^ r3``,
* next state ``s' = 4*a + (s >> 1)``.

The two branches that enter state ``s'`` come from ``s = 2*(s' & 3) + r3``
with ``r3 = 0`` (first) and ``r3 = 1`` (second).

Modular metrics
---------------

State metrics are 10-bit two's complement values that wrap modulo 1,024.
``x - y`` and ``x + y`` are taken modulo 1,024. ``x`` is at least ``y`` when
``(x - y) mod 1024``, read as a signed 10-bit number, is not negative.
``max(x, y)`` returns ``x`` in that case and ``y`` otherwise, so a tie returns
the first argument.

The eight-way maximum used for normalization is the tree
``max(max(max(v0, v1), max(v2, v3)), max(max(v4, v5), max(v6, v7)))``.

Max-star and the correction table
---------------------------------

In log-MAP mode ``maxs(x, y) = max(x, y) + T(|d|)``, where ``d`` is the
signed difference of the two arguments (modular for state metrics, exact for
the 12-bit extrinsic sums) and ``T`` is:

=========== ===
``|d|``     T
=========== ===
0           3
1 to 3      2
4 to 8      1
9 and above 0
=========== ===

``T(d) = round(4 ln(1 + exp(-d / 4)))``, the Jacobian correction at 1/4 nat.
In max-log mode ``maxs(x, y) = max(x, y)``.

Branch metrics
--------------

For trellis stage ``k`` with channel systematic value ``Ls``, channel parity
value ``Lp`` and a-priori value ``La``:

* ``G = sat(Ls + La, 88)``, the systematic term,
* ``gamma(s, u) = (u == 0 ? G : 0) + (p(s, u) == 0 ? Lp : 0)``.

The limit of 88 keeps the spread of eight state metrics below 512, so the
modular comparisons stay exact. The extrinsic sums below use the parity term
alone, ``gp(s, u) = (p(s, u) == 0 ? Lp : 0)``.

Forward recursion
-----------------

For every state ``s'`` with entering branches from ``s0`` and ``s1``
(inputs ``u0`` and ``u1``):

* ``c(s') = maxs(alpha_k(s0) + gamma_k(s0, u0), alpha_k(s1) + gamma_k(s1, u1))``
* ``n_k = max8(c(0), ..., c(7))``
* ``alpha_{k+1}(s') = c(s') - n_k``

The largest stored forward metric is therefore zero, and every stored
``alpha`` read as a signed 10-bit number is its true value.

Backward recursion
------------------

* ``beta_k(s) = maxs(beta_{k+1}(s'(s, 0)) + gamma_k(s, 0), beta_{k+1}(s'(s, 1)) + gamma_k(s, 1)) - n_k``

The backward unit subtracts the same ``n_k`` that the forward unit formed at
stage ``k``, so backward metrics drift, and only their modular differences are
meaningful.

Extrinsic and hard decision
---------------------------

At stage ``k`` the backward metrics are first taken relative to state 0:
``b(s') = (beta_{k+1}(s') - beta_{k+1}(0)) mod 1024``, read as signed 10 bits.
The forward metrics ``alpha_k(s)`` are read as signed 10 bits. For each state
``s`` and input ``u`` the 12-bit signed sum is:

* ``lambda(s, u) = alpha_k(s) + gp_k(s, u) + b(s'(s, u))``

``M_u`` is the tree ``maxs(maxs(maxs(l0, l1), maxs(l2, l3)), maxs(maxs(l4, l5),
maxs(l6, l7)))`` over ``l_s = lambda(s, u)``, with exact signed comparisons.
Then:

* ``Le = M_0 - M_1`` (12-bit signed, never saturates),
* log-MAP mode: ``E = sat(Le, 127)``,
* max-log mode: ``E = sat((Le * S + 8) >>> 4, 127)``, where ``S`` is the job's
  extrinsic scale (1 to 16, in 1/16) and ``>>>`` is the arithmetic shift,
* hard decision ``h = (G + Le < 0) ? 1 : 0``,
* changed flag ``(h != hard bit read with the a-priori)``, forced to 1 in the
  first half-iteration of a job.

``E`` is the value written to the extrinsic memory, together with ``h`` and a
decided flag of 0.

Constituent decoders
--------------------

Half-iterations are numbered ``h = 1, 2, 3, ...``. Odd ``h`` runs decoder 1
and even ``h`` runs decoder 2. Let ``d0``, ``d1``, ``d2`` be the three
recovered streams of K + 4 values (see rate recovery), ``pi`` the QPP
``pi(i) = (f1*i + f2*i*i) mod K``, and ``X`` the extrinsic memory of K words
(extrinsic, hard bit, decided flag) in natural order.

============ ====================== ============== ==================== ==================
decoder      ``Ls`` at stage ``j``  ``Lp``         ``La``, hard bit     writes
============ ====================== ============== ==================== ==================
1            ``d0[j]``              ``d1[j]``      ``X[j]``             ``X[j]``, bit j
2            ``d0[pi(j)]``          ``d2[j]``      ``X[pi(j)]``         ``X[pi(j)]``, bit pi(j)
============ ====================== ============== ==================== ==================

In the first half-iteration of a job every field read from ``X`` is taken as
zero (a-priori 0, hard bit 0, not decided), whatever the memory holds.

Segments and windows
--------------------

The K stages of a decoder are split into four segments of ``W = K / 4``
stages. Engine ``t`` owns stages ``tW`` to ``tW + W - 1``. A segment is cut
into ``NW = ceil(W / 32)`` windows, window ``w`` holding stages
``tW + 32w`` to ``tW + min(32w + 31, W - 1)``, so only the last window can be
partial. At K = 40 each segment is one window of 10 stages.

The forward recursion runs through the whole segment without restarting at
window edges. The backward recursion runs each window separately, from the
window's last stage down to its first. Every recursion starts from one of the
vectors below. "Previous" always means the previous half-iteration of the
same decoder (``h - 2``), and "first" means the first half-iteration of that
decoder in the job (``h = 1`` or ``h = 2``).

============================== ================================= ===============================
start vector                   first half-iteration of decoder   later half-iterations
============================== ================================= ===============================
``alpha_0``, engine 0          ``(0, -128, ..., -128)``          same
``alpha_{tW}``, engine t > 0   all zero                          previous ``alpha_{tW}`` of engine t - 1
``beta`` after window w,       all zero                          previous ``beta_{tW + 32(w+1)}``
w < NW - 1                                                       of engine t
``beta_{(t+1)W}``, t < 3       all zero                          previous ``beta_{(t+1)W}`` of engine t + 1
``beta_K``, engine 3           tail vector                       tail vector
============================== ================================= ===============================

The values are stored exactly as the recursion produced them (10-bit modular).

Tail vector
-----------

Each decoder's trellis is terminated by three tail stages. Their systematic
and parity values (``X0, Z0, X1, Z1, X2, Z2``) are:

============ =============================================================
decoder 1    ``d0[K], d1[K], d2[K], d0[K+1], d1[K+1], d2[K+1]``
decoder 2    ``d0[K+2], d1[K+2], d2[K+2], d0[K+3], d1[K+3], d2[K+3]``
============ =============================================================

From state ``s`` at tail stage ``i`` the input is ``u = r2 ^ r3``, so ``a = 0``,
``p = r1 ^ r3`` and the next state is ``s >> 1``. Every state at stage K
reaches state 0 at K + 3 by exactly one such path, and

* ``S(s) = sum over i = 0..2 of (u_i == 0 ? Xi : 0) + (p_i == 0 ? Zi : 0)``,
* ``beta_K(s) = S(s) - max over s of S(s)``, computed exactly and stored in
  10 bits.

Early state decision
--------------------

Early state decision follows J. Lindblom, *Turbo Decoding with Early State
Decisions*, Linköping University, 2008 (Chapter 4). A job enables it with the
ESD bit and gives a threshold ``T`` (0 to 255) and a start iteration ``S`` (1
to 15). Decisions are made in half-iterations ``h >= 2S - 1``. A start
iteration beyond the job's iteration limit is legal and decides nothing.

Stages and decided states
~~~~~~~~~~~~~~~~~~~~~~~~~

The state of stage ``k`` is the encoder state before input ``k``, the state
that ``alpha_k`` describes. Each decoder keeps a decided state ``D_k`` (or
"undecided") for every stage ``k`` of 0 to K - 1. Decided states are kept for
the rest of the job and never change. A stage at local index
``j = k - tW`` of its segment can be decided only if ``j >= 2``, so no engine
decides the first M - 1 = 2 stages of its segment.

For a decided state ``D``, ``F_a(D)`` is the set of states reachable from
``D`` in exactly ``a`` trellis steps and ``B_b(D)`` the set of states from
which ``D`` is reached in exactly ``b`` steps (``a``, ``b`` = 1 or 2). Both
count either input on every step.

Possible states
~~~~~~~~~~~~~~~

While the forward recursion of half-iteration ``h`` produces ``alpha_k``, the
possible set ``P_k`` is the AND, over the decided stages ``k - 2``, ``k - 1``,
``k + 1`` and ``k + 2`` that lie in the same segment as ``k``, of
``F_1(D_{k-1})``, ``F_2(D_{k-2})``, ``B_1(D_{k+1})`` and ``B_2(D_{k+2})``. A
stage that is not decided adds no term, and with no term ``P_k`` holds all
eight states. Stages ``k - 1`` and ``k - 2`` count as decided when they were
decided in an earlier half-iteration of the decoder or earlier in this one.
Stages ``k + 1`` and ``k + 2`` count only with decisions of earlier
half-iterations.

Known start state
~~~~~~~~~~~~~~~~~

Both constituent encoders start in state 0, so stage ``k = 0`` of either
decoder is known to be in state 0, as *Turbo Decoding with Early State
Decisions* (Section 4.1) also notes. In a half-iteration with decisions, stage 0
counts as a decided stage ``k - 1`` or ``k - 2`` with ``D_0 = 0`` in the
possible sets of stages 1 and 2 (engine 0, local stages 1 and 2). Their sets
are therefore:

* ``P_1 = F_1(0) & B_1(D_2) & B_2(D_3)``, with ``F_1(0) = {0, 4}``,
* ``P_2 = F_2(0) & B_1(D_3) & B_2(D_4)``, with ``F_2(0) = {0, 2, 4, 6}``.

The ``B`` terms are formed as in section "Possible states" and are left out
when their stage is not decided in an earlier half-iteration. Stage 1 is never
decided, so ``P_2`` has no ``F_1(D_1)`` term. The rule holds in every
half-iteration with decisions, the decoder's first included, whether or not
any other stage is decided. A half-iteration without decisions has no decided
stage at all, so every ``P_k`` holds all eight states.

Stage 0 is not decided in any other sense. ``D_0`` stays undecided in the
decoder's decided states, stage 0 is never accepted, its four bits in
decided-state word 0 are written as zero, its forward metrics are written and
read like those of any undecided stage, and it gives no decided bit. ``P_0``
is formed by the rule of section "Possible states" alone.

The rule has two effects, both only in engine 0:

* a candidate at stage 2 in an odd state (1, 3, 5 or 7) is rejected,
* at stage 1, and at stage 2 when it is not decided, the vector of section
  "Forward metrics used by the backward unit" holds every state outside
  ``P_1`` or ``P_2`` at ``min(alpha_k(s), -128)``. At stage 1 these are states 1, 2, 3, 5, 6 and 7
  at least, and at stage 2 the odd states at least. This changes the
  extrinsics of stages 1 and 2 (positions 1 and 2 for decoder 1, ``pi(1)``
  and ``pi(2)`` for decoder 2) in half-iterations with decisions even when no
  stage is decided.

Decision
~~~~~~~~

In a half-iteration with decisions, a stage ``k`` that is not yet decided and
has ``j >= 2`` becomes a candidate when exactly one state ``c`` has
``alpha_k(c) = 0`` and every other state has ``alpha_k(s) < -T``. The
candidate is accepted, ``D_k = c``, when ``c`` is in ``P_k``. The forward
recursion continues with the computed ``alpha``, decided or not.

Forward metrics used by the backward unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The extrinsic of stage ``k`` uses, in place of ``alpha_k``:

* for a decided stage (decided earlier or accepted in this half-iteration),
  the implied vector, 0 at ``D_k`` and -128 at the other seven states,
* for any other stage, ``alpha_k(s)`` for ``s`` in ``P_k`` and
  ``min(alpha_k(s), -128)`` for the other states.

The second rule holds impossible states at or below the floor without adding
anything to the forward recursion. The backward recursion is unchanged.

Decided bits
~~~~~~~~~~~~

When stages ``k`` and ``k + 1`` of one segment are both decided (decided
earlier or accepted in this half-iteration), input ``u_k`` is decided: ``u_k = D_{k+1}[2] ^ D_k[1] ^ D_k[0]``. Stage
``tW + W - 1`` never gives a decided bit, because stage ``(t + 1)W`` is never
decided.

A flagged extrinsic word (decided flag 1) holds the decided bit at full
magnitude (+127 for 0, -127 for 1) with the hard bit equal to the decided bit.
At stage ``k`` the decoder writes, in this order of precedence:

#. its own decided bit ``u_k``, when it has one: a flagged word of ``u_k``,
   hard decision ``u_k``,
#. otherwise, when the word it read is flagged, that word unchanged: hard
   decision equal to the hard bit read, changed flag 0,
#. otherwise the computed word of the extrinsic section with a decided flag
   of 0.

The changed flag is ``(hard decision != hard bit read)`` in every case, and 1
in the first half-iteration of the job. A flagged word read is used as
a-priori like any other (``La`` = ±127 in ``G``). It never prunes a branch or
masks a state, because it can contradict a state the reader decided earlier.
When the two decoders disagree, each writes its own bit in its own
half-iterations, so the word alternates and the job cannot become sign-stable.
With early state decision off no word is ever flagged.

Decided-state memory
~~~~~~~~~~~~~~~~~~~~

Engine ``t`` keeps the decided states of its own stages, for each decoder, in
16-bit words of four stages. Word ``i`` of decoder ``d`` is at address
``384 d + i`` and holds local stages ``4i`` to ``4i + 3``, stage ``j`` in bits
``4(j mod 4) + 3`` (decided flag) down to ``4(j mod 4)`` (state). A segment
uses ``ceil(W / 4)`` words per decoder. The four bits of an undecided stage,
and of a stage at or beyond W, are written as zero.

Each engine also keeps a used flag per word and decoder. The flags of a
decoder are cleared when its first half-iteration with decisions starts
(``h = 2S - 1`` for decoder 1, ``h = 2S`` for decoder 2) and by reset. A
half-iteration with decisions writes a word only when one of its stages was
accepted in that half-iteration, and sets the word's used flag. A later
half-iteration of the decoder (``h >= 2S + 1`` for decoder 1, ``h >= 2S + 2``
for decoder 2) reads every word whose used flag is set, once and ahead of the
stages that use it, and takes every other word as undecided. The first
half-iteration with decisions of a decoder therefore reads no word, and words
left by an earlier job or present after reset are never read. A half-iteration
before the decoder's first with decisions neither reads nor writes the memory.
A stage decided in an earlier half-iteration skips both the write and the read
of its forward metrics, and a stage accepted in this half-iteration skips both
as well.

Radix-4 decoding
----------------

This section defines the radix-4 mode of the reference model, in which each
constituent decoder runs on two radix-4 engines that take two trellis stages
per step. The engines of the block are radix-2. Everything that this section
does not restate follows the other sections of this note: the conventions,
modular metrics, ``maxs`` with the table ``T`` in log-MAP mode and plain
``max`` in max-log mode, branch metrics with the limit of 88, the extrinsic
and hard decision of each bit, the constituent decoders, the tail vector,
stopping and output.

Without early state decision the mode gives the same extrinsics, hard
decisions and changed flags as the radix-2 sections run with two segments of
``W = K / 2``. Only the stored backward metrics and the normalization terms
differ, because one term is subtracted per radix-4 step.

Segments, windows and steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The K stages of a decoder are split into two segments of ``W = K / 2``
stages, and engine ``t`` (0 or 1) owns stages ``tW`` to ``tW + W - 1``. K is a
multiple of 8, so W is a multiple of 4. Windows are cut as in section
"Segments and windows", ``NW = ceil(W / 32)`` windows of 32 stages with a
partial last one, so every window starts at an even stage and holds an even
number of stages. At K = 40 (W = 20) each segment is one window of 20 stages.

A radix-4 step ``k`` (``k`` even) covers stages ``k`` and ``k + 1``. The
forward recursion of engine ``t`` makes the steps ``k = tW, tW + 2, ...,
tW + W - 2`` and ends with ``alpha_{tW+W}``. The backward recursion runs each
window from its last step down to its first. Forward and backward metrics of
the recursions exist at even stages only.

Paths of a radix-4 step
~~~~~~~~~~~~~~~~~~~~~~~

Bit ``i`` of a state is written ``s[i] = (s >> i) & 1``, so ``s[2]`` is r1
and ``s[0]`` is r3. Four paths enter state ``s`` at stage ``k + 2``, numbered
``m = 0`` to 3:

* the path leaves ``p_m = 4*s[0] + m`` at stage ``k``,
* it passes through ``q = 2*(s & 3) + (m >> 1)`` at stage ``k + 1``,
* its inputs are ``u_k = s[1] ^ p_m[1] ^ p_m[0]`` and
  ``u_{k+1} = s[2] ^ p_m[2] ^ p_m[1]``.

Paths 0 and 1 share the state ``q`` at stage ``k + 1``, and so do paths 2
and 3. Within each such pair the first path leaves the state with ``r3 = 0``,
which is the order of section "Conventions". The table gives ``p_m``, ``q``
and the two inputs (``u_k`` first) of every path.

=======  ===========  ===========  ===========  ===========
``s``    ``m = 0``    ``m = 1``    ``m = 2``    ``m = 3``
=======  ===========  ===========  ===========  ===========
0        0, 0, 00     1, 0, 10     2, 1, 11     3, 1, 01
1        4, 2, 01     5, 2, 11     6, 3, 10     7, 3, 00
2        0, 4, 10     1, 4, 00     2, 5, 01     3, 5, 11
3        4, 6, 11     5, 6, 01     6, 7, 00     7, 7, 10
4        0, 0, 01     1, 0, 11     2, 1, 10     3, 1, 00
5        4, 2, 00     5, 2, 10     6, 3, 11     7, 3, 01
6        0, 4, 11     1, 4, 01     2, 5, 00     3, 5, 10
7        4, 6, 10     5, 6, 00     6, 7, 01     7, 7, 11
=======  ===========  ===========  ===========  ===========

The pair metric of a path is the sum of the radix-2 branch metrics of its two
stages, ``Gamma_k(p, u_k, u_{k+1}) = gamma_k(p, u_k) + gamma_{k+1}(q,
u_{k+1})``. It is exact and lies in [-238, 238].

Forward step
~~~~~~~~~~~~

For every state ``s`` at stage ``k + 2``, with ``v_m = alpha_k(p_m) +
Gamma_k(p_m, u_k, u_{k+1})`` for the inputs of path ``m``, all modulo 1,024:

* ``c(s) = maxs(maxs(v_0, v_1), maxs(v_2, v_3))``
* ``n_k = max8(c(0), ..., c(7))``, the tree of section "Modular metrics"
* ``alpha_{k+2}(s) = c(s) - n_k``

The inner ``maxs`` compare the two branches of stage ``k`` that enter
``q``, and the outer one compares the two branches of stage ``k + 1`` that
enter ``s``. Because ``maxs(x, y) + z = maxs(x + z, y + z)`` holds exactly
(the correction and the tie rule depend on the difference only),
``c(s)`` equals two radix-2 forward steps without the normalization between
them. From the same ``alpha_k``, ``alpha_{k+2}`` is therefore the vector that
two radix-2 steps give.

Backward step
~~~~~~~~~~~~~

The four paths that leave state ``p`` at stage ``k`` are numbered by their
inputs, ``w_{2a+b}`` for ``u_k = a`` and ``u_{k+1} = b``. Path ``(a, b)``
ends in ``4*(b ^ p[2] ^ p[1]) + 2*(a ^ p[1] ^ p[0]) + p[2]`` at stage
``k + 2``, and ``w_{2a+b} = beta_{k+2}(end state) + Gamma_k(p, a, b)``:

* ``beta_k(p) = maxs(maxs(w_0, w_1), maxs(w_2, w_3)) - n_k``

The inner ``maxs`` are the radix-2 backward comparisons of stage ``k + 1``
(input 0 first) and the outer one that of stage ``k``. The backward unit
subtracts the ``n_k`` of the forward step from stage ``k``, one term per
radix-4 step.

Bit LLRs of a pair
~~~~~~~~~~~~~~~~~~

The two bits of step ``k`` use the metrics of the odd stage ``k + 1``, each
formed by one radix-2 step outside the recursions:

* ``A_k`` is the stage-``k`` vector of the backward unit, ``alpha_k``
  without early state decision (section "Forward metrics with radix-4 steps"
  gives it with decisions),
* ``c1(s')`` is the radix-2 forward candidate of section "Forward
  recursion" on ``A_k``, and ``alpha_{k+1}(s') = c1(s') - max(c1(0), ...,
  c1(7))``, computed with exact signed comparisons like the extrinsic sums,
* ``beta_{k+1}(s)`` is the radix-2 backward candidate of section "Backward
  recursion" on ``beta_{k+2}``, modulo 1,024, with no term subtracted.

Stage ``k + 1`` then takes its extrinsic, hard decision and changed flag as in
section "Extrinsic and hard decision" from ``alpha_{k+1}`` and
``beta_{k+2}``, and stage ``k`` from ``A_k`` and ``beta_{k+1}``. The
backward metrics enter only relative to state 0, so ``beta_{k+1}`` needs no
normalization. ``alpha_{k+1}`` lies in [-503, 0] (section "Metric range with
radix-4 steps"). The extrinsic scaling of max-log mode, the saturation to
[-127, 127], the hard decision ``h = (G + Le < 0)`` and the words written are
those of the radix-2 sections, for each bit on its own.

Start vectors
~~~~~~~~~~~~~

"Previous" and "first" have the meaning of section "Segments and windows".
The boundary values below are stored exactly as the recursions produced them.

============================== ================================= ===============================
start vector                   first half-iteration of decoder   later half-iterations
============================== ================================= ===============================
``alpha_0``, engine 0          ``(0, -F, ..., -F)``, F = 128     same
``alpha_W``, engine 1          all zero                          previous ``alpha_W`` of engine 0
``beta`` after window w,       all zero                          previous ``beta_{tW + 32(w+1)}``
w < NW - 1                                                       of engine t
``beta_W``, engine 0           all zero                          previous ``beta_W`` of engine 1
``beta_K``, engine 1           tail vector                       tail vector
============================== ================================= ===============================

``alpha_W`` of engine 0 is the last vector of its forward recursion, and
``beta_W`` of engine 1 is the last vector of the backward recursion of its
first window. The tail vector is formed once per job and decoder by the
radix-2 rule of section "Tail vector" over the three tail stages. The start
vector of engine 0 is the one of the radix-2 sections, since F = 128.

Metric range with radix-4 steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The limits stay as in the radix-2 sections: channel values in [-31, 31],
a-priori values in [-127, 127] and ``G = sat(Ls + La, 88)``. We now show that
every modular comparison of the radix-4 steps stays below 512 with these
limits.

Every comparison of a radix-4 step is a radix-2 comparison, and so are those
of ``beta_{k+1}``. It therefore suffices to bound the difference of the two
branch candidates of a radix-2 step. We write ``L = 31`` for the parity
limit and ``D = 88 + L = 119`` for the largest difference of two branch
metrics of one stage.

* Forward. The two branches entering a state come from states that differ
  in r3 alone, and they differ in input and in parity, so their branch
  metrics differ by at most D. Traced back three stages, the metrics of the
  two states are ``maxs`` trees over the same eight states. The two paths
  from any one of these states differ in input and parity at the first
  stage (at most D), in parity alone at the second (at most L) and in input
  alone at the third (at most 88). ``maxs`` lies between ``max`` and
  ``max + 3``, so the three levels add at most 9. The compared difference is
  at most ``D + L + 88 + 9 + D = 366``, and 357 in max-log mode.
* Backward. The two branches leaving a state end in states that differ in r1
  alone. Followed ahead, their paths differ in parity alone, input alone and
  then both, which gives the same bound of 366.
* Normalization. ``max8`` compares any two states. Every state reaches every
  other in three stages, so their spread is at most ``3D + 9 = 366``.

Within three stages of a start vector, the start vector's own differences
replace the missing stages. A vector that a recursion produced (the received
``alpha_W``, a stored boundary ``beta``) carries the bound of the stages
behind it, and the all-zero vector has no spread. The tail vector differs by
at most 124 between states that differ in r1, which gives at most 243 at
stage K - 1. Engine 0's start vector differs by F between state 0 and every
other state. Its comparisons are then at most ``F + D`` at stage 0,
``F + 2*88 + L + 3`` at stage 1 and ``F + 2D + 6`` at stage 2, and the
spread at stage 2 is at most ``F + 2D + 6`` as well. The loops are exact when
``F + 2D + 6 <= 511``, that is ``F <= 505 - 2D = 267``. With F = 128 the
largest bound in the recursions is 372.

The odd-stage vector ``alpha_{k+1}`` is computed exactly, so it needs no
modular margin. ``A_k`` lies between ``alpha_k - F`` and ``alpha_k``, so
the spread of ``c1`` is at most that of the radix-2 metric of stage
``k + 1`` plus F. That is ``366 + 128 = 494`` away from engine 0's start and
``372 + 128 + 3 = 503`` within three stages of it, where ``maxs`` can add its
correction once more. The implied vector of a decided stage
has a spread of F, which gives at most ``F + D + 3 = 250``.

A channel value of -32 would raise every bound by at most 3. The
systematic limit stays at 88, so the branch metrics are those of the radix-2
sections.

Early state decision with radix-4 steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Early state decision is enabled, thresholded and started as in section
"Early state decision", and the rules there hold except where this section
states otherwise. Decided states ``D_k`` exist for even stages only.

Engine ``t`` decides only the even stages ``tW + 2`` to ``tW + W - 2``, its
decision stages. The first stage of a segment and every odd stage are never
decided, so decided states of the two segments are at least four stages
apart, and any two states four stages apart are joined by a path. At K = 40
the decision stages of a segment are its local stages 2, 4, ..., 18.

The possible set ``P_k`` of an even stage ``k`` is the AND of ``F_2(D_{k-2})``
and ``B_2(D_{k+2})`` over those of stages ``k - 2`` and ``k + 2`` that are
decision stages of the same engine and are decided. Stage ``k - 2`` counts
when it was decided in an earlier half-iteration of the decoder or accepted
earlier in this one, and stage ``k + 2`` only with decisions of earlier
half-iterations. A stage that is not decided adds no term, and with no term
``P_k`` holds all eight states. ``F_2`` and ``B_2`` are the two-step sets of
section "Stages and decided states", which here span one radix-4 step. In a
half-iteration with decisions, engine 0 also counts stage 0 as a decided
stage ``k - 2`` with ``D_0 = 0`` for ``P_2``, so the AND that forms ``P_2``
takes the term ``F_2(0) = {0, 2, 4, 6}`` and ``P_2`` holds no odd state. Stage 0 is not decided in any other sense. Odd
stages have no possible set, so the stage-1 rule of section "Known start
state" has no counterpart here.

A decision stage ``k`` that is not yet decided becomes a candidate by the test
of section "Decision" on ``alpha_k``, and it is accepted, ``D_k = c``, when
``c`` is in ``P_k``. An accepted state is therefore reachable in one radix-4
step from this pass's accepted decision of stage ``k - 2``, or from state 0
at stage 0 in engine 0. The forward recursion continues with the computed
``alpha``.

Forward metrics with radix-4 steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The vector ``A_k`` that the backward unit uses at an even stage ``k`` is:

* for a decided stage (decided earlier or accepted in this half-iteration),
  the implied vector, 0 at ``D_k`` and ``-F`` at the other seven states,
* for any other even stage, ``alpha_k(s)`` for ``s`` in ``P_k`` and
  ``min(alpha_k(s), -F)`` for the other states.

F is 128, the floor of the radix-2 sections. The odd-stage vector
``alpha_{k+1}`` is always formed from ``A_k`` as in section "Bit LLRs of a
pair" and is never held at the floor. F enters the recursions only through
engine 0's start vector, which bounds it by ``F <= 505 - 2D``. As an example
of the wrap, F = 384 with ``G = 88`` and parity 31 at stages 0 and 1 gives
state 0 the candidates 238, -265, -353 and -296, and the outer comparison
sees 238 - (-296) = 534.

A stage decided in an earlier half-iteration skips the write and the read of
its ``alpha`` vector, and a stage accepted in this half-iteration skips both
as well. Odd-stage vectors are never stored.

Decided pair bits
~~~~~~~~~~~~~~~~~

When even stages ``k`` and ``k + 2`` of one segment are both decided, both
inputs of step ``k`` are decided, because the four input pairs from a state
lead to four different states:

* ``u_k = D_{k+2}[1] ^ D_k[1] ^ D_k[0]``
* ``u_{k+1} = D_{k+2}[2] ^ D_k[2] ^ D_k[1]``

Each bit is written with the precedence of section "Decided bits", on its
own. The steps at local stages 0 and ``W - 2`` never give decided bits.

Decided-state memory with radix-4 steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Engine ``t`` keeps one 4-bit entry per even stage of its segment and decoder.
Entry ``e`` holds local stage ``2e``, with the decided flag in bit 3 and the
state in bits 2 to 0. Word ``i`` of decoder ``d`` is a 16-bit word at address
``384 d + i`` and holds entries ``4i`` to ``4i + 3``, entry ``e`` in bits
``4(e mod 4) + 3`` down to ``4(e mod 4)``. A segment uses ``ceil(W / 8)``
words per decoder, 384 at K = 6,144. Every entry that is not a decided
decision stage, entry 0 and every entry at or beyond ``W / 2`` included, is
written as zero.

The used flags, their clearing at the start of each decoder's first
half-iteration with decisions (``h = 2S - 1`` for decoder 1, ``h = 2S`` for
decoder 2) and by reset, the writes and the reads follow section
"Decided-state memory", with two additions:

* no word at or beyond ``ceil(W / 8)`` is read,
* an entry read outside the engine's decision stages (entry 0, and entries
  at or beyond ``W / 2``) is taken as undecided, whatever the word holds.

The possible set of stage ``tW + W - 2`` therefore never takes a ``B_2``
term, and a word left by an earlier job with a larger K is never used.

Stopping
--------

After half-iteration ``h`` the decoder has K hard decisions in natural order.
The CRC of length ``L`` (0 to 24) and polynomial ``P`` (the low ``L`` bits of
the generator, the ``D^L`` term implied) runs over the hard decisions of
positions F to K - 1 in increasing order, from a zero register:

* ``fb = bit ^ r[L-1]``, ``r = (r << 1) mod 2^L``, and ``r = r ^ P`` when
  ``fb`` is 1.

The block passes when ``r`` is zero at the end. With ``L = 0`` no CRC is
checked.

A half-iteration is unchanged when none of its K changed flags is set. A full
iteration ``i`` (half-iterations ``2i - 1`` and ``2i``) is stable when both its
half-iterations are unchanged. The stability counter counts consecutive stable
iterations and is cleared by an unstable one.

At the end of each half-iteration ``h`` the rules are tried in this order:

1. CRC: the job's CRC stop flag is set, ``L > 0`` and the decisions of ``h``
   pass.
2. Sign: ``h`` is even, the job's sign count is not zero, and the counter has
   reached it.
3. Limit: ``h`` equals twice the job's iteration limit.

The first rule that holds ends the job with that stop reason, and the
decisions of ``h`` are the output. The report gives ``h`` as half-iterations
used and, when ``L > 0``, whether the output passes the CRC. A job with both
stopping rules off runs exactly its limit.

Output
------

The decoded bits are the hard decisions of positions F to K - 1. Bit ``n``
(position ``F + n``) is placed in byte ``n / 8`` at bit ``n mod 8`` of the
output buffer, and the last byte is padded with zeros. Exactly
``ceil((K - F) / 8)`` bytes are written.

Rate recovery
-------------

Rate recovery inverts the sub-block interleaver and the bit selection of TS
36.212, Section 5.1.4.1, with the column permutation ``P`` loaded by firmware
(32 entries, reset to the standard table).

* ``D = K + 4``, ``R = ceil(D / 32)``, ``KPI = 32R``, ``ND = KPI - D``, and
  ``KW = 3 * KPI``.
* For streams 0 and 1, ``v_i[m] = y_i[P[m / R] + 32 (m mod R)]``. For stream
  2, ``v_2[m] = y_2[(P[m / R] + 32 (m mod R) + 1) mod KPI]``. Here
  ``y_i[ND + n] = d_i[n]`` and ``y_i[n]`` for ``n < ND`` is a null.
* Filler positions ``n < F`` of ``d0`` and ``d1`` are nulls as well.
* The circular buffer is ``w[m] = v_0[m]`` for ``m < KPI``,
  ``w[KPI + 2m] = v_1[m]`` and ``w[KPI + 2m + 1] = v_2[m]``.
* ``k0 = R * (2 * ceil(Ncb / (8R)) * rv + 2)``.

The circular buffer holds ``3 ND + 2F`` nulls in all. ``N`` is the number
of non-null positions below Ncb. It equals ``Ncb - 3 ND - 2F`` when Ncb is KW
and can be larger below it, because some nulls then lie beyond Ncb. ``N`` is
at least 5, since the K - F data bits and the four tails of ``d0`` are
always below Ncb.

The soft buffer holds one value ``s[q]`` for every position ``q`` below Ncb.
Before the first walk it holds ``s_0``:

* for a HARQ job, byte ``q`` of the soft-buffer input (SB_IN), read as a
  signed byte and saturated to [-31, 31] (-128 is read as -31),
* for a first transmission, zero,
* zero at every null position in either case, whatever SB_IN holds there.

A walk visits ``q = (k0 + j) mod Ncb`` for ``j = 0`` to ``Ncb - 1``. The job
makes ``WK = ceil(E / N)`` walks, numbered ``w = 1`` to ``WK``, so a job with
``E <= N`` makes exactly one. The received bytes are taken in transmission
order across the walks, so every non-null position visited takes the next
byte while any remain. In walk ``w``:

* a non-null position gets ``s_w[q] = sat(s_{w-1}[q] + x, 31)``, where ``x``
  is the byte taken, saturated to [-31, 31], or zero when no byte was left,
* a null position keeps zero.

The sum saturates walk by walk. A position that takes 31, 31 and -31 in three
walks ends at 0, not at 31. In the last walk the positions visited after the
last byte was taken keep their value from walk ``WK - 1`` (or ``s_0`` when
``WK = 1``). Every walk before the last takes a byte at each of its ``N``
non-null positions.

The decoder streams come from the soft buffer after the last walk:

* ``d_i[n]`` is ``s_WK`` at its circular-buffer position when that position
  is below Ncb, and zero beyond,
* filler positions get ``d0[n] = 31`` and ``d1[n] = 0``.

With SB_WRITE set, the soft-buffer output (SB_OUT) holds ``s_WK[q]`` at byte
``q`` for every ``q`` below Ncb when the job ends without error, nulls as
zero. Walks after the first combine with the values of the walk before, which
the block reads back from SB_OUT (see the interface note, section "Where
requests meet"). A job with SB_WRITE clear writes no soft buffer. Such a job
must have ``E <= Ncb - 3 ND - 2F``, so it always makes a single walk. A HARQ
job with SB_WRITE clear combines with SB_IN for the decoder only.

Encoder and rate matching
-------------------------

An encode job builds the block ``c`` of K bits from F filler zeros followed by
the K - F information bits ``b_n``, so ``c[n] = 0`` for ``n < F`` and
``c[F + n] = b_n``. The filler bits are encoded as zeros, as in TS 36.212,
Section 5.1.2.

Both constituent encoders start in state 0 and step as in section
"Conventions". Encoder 1 takes ``c[k]`` for ``k = 0`` to ``K - 1`` and gives
the parity ``z[k]``. Encoder 2 takes ``c[pi(k)]`` in the same order and gives
``z'[k]``. Each encoder then makes three tail steps with the input
``u = r2 ^ r3``, so ``a = 0``, and ends in state 0. A tail step gives the
systematic bit ``x = u`` and the parity ``z = r1 ^ r3``. Encoder 1 gives
``x_K, z_K, x_{K+1}, z_{K+1}, x_{K+2}, z_{K+2}`` and encoder 2 the primed
bits in the same order.

The three streams of K + 4 bits are, for ``k < K``, ``d0[k] = c[k]``,
``d1[k] = z[k]`` and ``d2[k] = z'[k]``, where ``d0[k]`` and ``d1[k]`` are
nulls for ``k < F`` and ``d2[k]`` never is. The twelve tail bits are placed as
in TS 36.212, Section 5.1.3.2.2:

========= ============== ============== ==============
``n``     ``d0[n]``      ``d1[n]``      ``d2[n]``
========= ============== ============== ==============
K         ``x_K``        ``z_K``        ``x_{K+1}``
K + 1     ``z_{K+1}``    ``x_{K+2}``    ``z_{K+2}``
K + 2     ``x'_K``       ``z'_K``       ``x'_{K+1}``
K + 3     ``z'_{K+1}``   ``x'_{K+2}``   ``z'_{K+2}``
========= ============== ============== ==============

This is the arrangement that the tail vector section reads back.

The streams fill the circular buffer ``w`` of section "Rate recovery", with
the same sub-block interleaver, column permutation, ``ND`` leading nulls and
filler nulls. The output bits ``e_0`` to ``e_{E-1}`` are collected by one walk
that visits ``q = (k0 + j) mod Ncb`` for ``j = 0, 1, 2, ...``, skips every null
position, and takes ``w[q]`` as the next output bit until E bits are taken.
Positions at or beyond Ncb are never sent, and neither are filler bits. When E
exceeds the number ``N`` of non-null positions below Ncb, the walk goes round
the buffer again and the bits repeat, so ``e_{n+N} = e_n``.

Parameter checks
----------------

A job is checked at dispatch, and a failing job touches no memory. The checks
of an encode job are listed in the interface note, section "Encode jobs". For
a decode job the parameter error (``STATUS_PARAM``) covers:

* early state decision enabled with a start iteration of 0,
* K not in the LTE table, F not below K, f1 not in 1 to K - 1, f2 not in 0 to
  K - 1,
* iteration limit outside 1 to 8, CRC length above 24, extrinsic scale outside
  1 to 16,
* Ncb outside KPI to KW, E of 0,
* E above ``Ncb - 3 ND - 2F`` with SB_WRITE clear, because further walks
  read back the soft-buffer output (E up to 32,767 is accepted with SB_WRITE
  set),
* an LLR or output address not a multiple of 8, a soft-buffer output address
  not a multiple of 8 with SB_WRITE set, or a soft-buffer input address not a
  multiple of 8 with HARQ set,
* a column-permutation table that is not a permutation of 0 to 31 when the
  job is dispatched.

A job that passes these checks and whose (f1, f2) is not a permutation ends
with ``STATUS_QPP``. For K in the LTE table the pair is a permutation exactly
when f1 is odd, f2 is even, and every odd prime factor of K divides f2 and not
f1.
