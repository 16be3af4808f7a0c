Sorted MMSE QR
==============

hx_qr turns one channel into the sorted MMSE QR of the augmented matrix
[H; σI]: the detection order, the complex R with a real positive diagonal,
Q1^H (the first n rows of Q^H restricted to the H rows), the Gram matrix
H^H H in detection order and 1/σ². Jobs leave in the order they arrive.

Design
------

The unit has a port register, a Gram stage, a factor stage and an output
register with handshakes between them. The port register holds a channel
for one cycle only, while the Gram stage is idle, so three channels can be
in flight at once. The factor stage holds the ordering engine and the Givens
array, which take a channel together and release it together when its
result enters the output register.

* The port register (in hx_qr) copies chan_i whole in every cycle that
  chan_ready_o is high, and the Gram stage takes the channel from it in the
  next cycle. The inputs of the unit therefore drive only register inputs,
  and chan_valid_i drives two flops. chan_ready_o comes straight from a
  flop, which is set in the cycle after the Gram stage can take a channel
  with the port register empty and no channel taken. In the unit's layout
  every input arrives 1,000 ps into the 2,500 ps cycle and every output is
  required 1,000 ps before its end, which left too little time for the
  masking of H, for a load enable that fans out to every bit of it and for
  the ready logic of the Gram stage and the Givens array.
* The Gram stage (hx_qr_gram) accepts a channel, forms G = H^H H exactly,
  one antenna per cycle, and in parallel computes 1/σ² and σ with its own
  reciprocal square root (hx_qr_rsqrt).
* The ordering engine (hx_qr_factor) runs a pivoted Cholesky on
  A = G + σ²I. The pivot of step k is the remaining column with the smallest
  diagonal of the Schur complement. That diagonal is exactly the residual
  column norm of the sorted MMSE QR, so the pivot order is the sorted MMSE
  order. The engine hands each pivot to the Givens array as soon as it is
  chosen and runs ahead of it. Its own factor is used only for the order.
* The Givens array (hx_qr_givens) factors the augmented matrix [H; σI]
  itself with complex Givens rotations in the order it is given. Identity
  columns appended to the H rows go through the same rotations, so row k of
  Q1^H comes out with row k of R. The array rounds each row to its output
  format as it is written, and hx_qr_out puts the result in detection order
  into the output register.

Each step of the Givens array zeroes the pivot column below its first row
with a tree of rotations over the sixteen rows (eight pairs, then four, two
and one). Every rotation parameter of the step comes at once from the
partial norms of the pivot column over the tree's nodes, with one reciprocal
square root per node. The rotated outputs are formed from exact partial
inner products of the pivot column with each column, so a column needs one
rounding per tree level it crosses instead of four rotation rounds in
series. Only the next pivot column's rotation is on the critical chain. The
other columns follow it through the same pipeline, one per cycle.

Ports
-----

=============  ===  =============  ============================================
port           dir  type           meaning
=============  ===  =============  ============================================
clk            in   logic
rst_ni         in   logic          asynchronous reset, active low
chan_valid_i   in   logic          channel offered
chan_ready_o   out  logic          channel accepted when both are high
chan_i         in   hx_chan_t      job descriptor and H
order_valid_o  out  logic          order offered
order_ready_i  in   logic          order taken when both are high
order_o        out  hx_qr_order_t  job, perm and gram of the result
res_valid_o    out  logic          result offered
res_ready_i    in   logic          result taken when both are high
res_o          out  hx_qr_res_t    result
=============  ===  =============  ============================================

Every channel leaves through both output ports, first as its order and then
as its result. The order carries the job, perm and gram fields of the result
bit for bit, and is offered as soon as the detection order is final, well
before R and Q1^H are complete. The result still carries every field, so
the order is a copy of part of it. A channel's result is offered only in a
cycle after its order was first offered, and both ports deliver the
channels in the order they arrived.

The order waits in a register of its own, so a consumer that is slow to
take it does not stop the factor stage. The order of the next channel is
captured only when that register is free, and the factor stage releases a
channel only after its order was captured. A consumer that takes every
order no later than the matching result (as hx_cond does) keeps this wait
to one cycle at most, which happens only when it takes the previous
channel's order and result in the same cycle.

chan_ready_o is low during reset and in the first two cycles after it. It
is a register output, so it never depends on chan_valid_i or chan_i of the
same cycle. order_o
and res_o are held stable while their valid is high and their ready is low.
A reset drops every channel in flight, its order and its result.

The unit expects 1 ≤ n ≤ 8 and n ≤ m ≤ 8 on every job that is not rejected,
as the front end guarantees, and an assertion checks it.

Results
-------

With n = job.cfg.streams and m = job.cfg.antennas:

===========  ====================================================================
field        content
===========  ====================================================================
job          copied from the channel
perm[i]      original stream of detection column i for i < n, zero above
r            R in detection order, Q6.11, diagonal real and positive
gram         H^H H in detection order, Q15.16, without σ²
qh[i][a]     Q1^H, row i < n and antenna a < m, Q1.14, zero elsewhere
inv_sigma2   1/σ², U14.10
===========  ====================================================================

A rejected job (hx_rejected(job.status)) is passed through both ports in
order with every field other than job set to zero. Nothing is computed for
it.

Arithmetic
----------

Every quantity below is an integer code. We use these helpers, all on
unbounded signed integers:

* ``rnd(x, s)`` for s > 0 is ``(x + 2^(s−1)) >> s`` with an arithmetic
  shift, that is, round half up.
* ``sat(x, w)`` clamps x to [−2^(w−1), 2^(w−1) − 1].
* ``satu(x, w)`` clamps x to [0, 2^w − 1].
* For a complex x, ``x.re`` and ``x.im`` are the parts, and rounding or
  saturation of a complex value applies to each part on its own.

Every sum is formed exactly and rounded once, so the order of the terms
never matters. Multiplication of two complex values is the usual
``(a.re·b.re − a.im·b.im, a.re·b.im + a.im·b.re)``, and ``conj(a)·b`` is
``(a.re·b.re + a.im·b.im, a.re·b.im − a.im·b.re)``, each part exact.

Inputs
~~~~~~

* ``h[c][a]`` is chan.h[c][a] (Q4.11, 2^−11 units) for c < n and a < m, and
  zero for every other column and antenna whatever the input holds.
* ``s2 = max(job.sigma2, 16)`` (U6.18, 2^−18 units). The front end already
  clamps σ², so the maximum is only a guard.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

``rsqrt(d)`` takes an integer 1 ≤ d < 2^62 and returns a mantissa y (U1.20)
and an even shift e with 1/√d ≈ y · 2^−20 · 2^(−e/2).

.. code-block:: text

    b   = floor(log2(d))                      // 0 .. 61
    e   = b − (b mod 2)                       // even
    mn  = (e <= 22) ? d << (22 − e) : d >> (e − 22)   // U2.22, 2^22 <= mn < 2^24, truncated
    i   = (mn >> 14) − 256                    // 0 .. 767
    s   = SEED[i]                             // U1.16
    c   = CUBE[i]                             // U1.24
    dd  = 3 · s · 2^30 − mn · c               // 2^−46 units, equals 2y
    y   = rnd(dd, 27)                         // U1.20

The tables are constants:

.. code-block:: text

    SEED[i] = floor(2^16 / sqrt((i + 256.5) / 256) + 0.5)
    CUBE[i] = rnd(SEED[i]^3, 24)

SEED is evaluated in IEEE double precision. The generator checks that no
entry lies within 10^−6 of a rounding tie (the closest is 0.0017 away). It is the seed at the middle of each interval of width 1/256 of the
normalised argument in [1, 4), and dd is one Newton step
y = y0 (3 − x y0²) / 2 with y0³ taken from CUBE. The generator
``dv/scripts/gen_qr_tables.py`` writes both tables into
``rtl/hx_qr_tables.sv``.

Gram matrix
~~~~~~~~~~~

For i ≤ j < 8:

.. code-block:: text

    g[i][j] = Σ_a conj(h[i][a]) · h[j][a]     // exact, 2^−22 units

The diagonal is real (its imaginary part is zero). The lower triangle is
``g[j][i] = conj(g[i][j])``.

The factor stage starts from A (2^−18 units), for i ≤ j < n:

.. code-block:: text

    A[i][j] = rnd(g[i][j], 4) + (i == j ? s2 : 0)

Entries with i or j at or above n are never read. Reading ``A[i][j]`` with
i > j means ``conj(A[j][i])``, negating the imaginary part of the stored
value.

Pivoted Cholesky
~~~~~~~~~~~~~~~~

``rem`` is the set of columns not yet chosen, initially {0 .. n−1}. For
k = 0 .. n−1:

.. code-block:: text

    p      = the j in rem with the smallest A[j][j] (signed compare);
             on equal values the lowest j
    perm[k] = p
    rem    = rem − {p}
    d      = max(A[p][p].re, s2)
    (y, e) = rsqrt(d)
    sh     = 13 + e/2
    rr[k][p] = sat(rnd(d · y, sh), 24)                 // r_kk, 2^−16 units
    for j in rem:
        rr[k][j] = sat(rnd(A[p][j] · y, sh), 24)        // complex, per part
    for i, j in rem with i <= j:
        A[i][j] = sat(A[i][j] − rnd(conj(rr[k][i]) · rr[k][j], 14), 32)

Only perm leaves the engine. ``rr[k][j]`` is indexed by original column. ``A[p][j]`` for j < p is the
conjugate of the stored ``A[j][p]``, as above. On the diagonal the update is
``sat(A[j][j].re − rnd(rr.re² + rr.im², 14), 32)`` and the imaginary part
stays zero. The saturation keeps the result defined when rounding has made
the Schur complement indefinite, which takes a full-scale, nearly singular
channel.

Givens array
~~~~~~~~~~~~

The array works on W[s][c], sixteen row slots s = 0 .. 15 by sixteen
columns c, each entry complex in 2^−16 units. Columns 0 to 7 are the H
columns by original stream index, and column 8 + a is the identity column of
antenna a. With σ from the Gram stage (below), the array starts as:

.. code-block:: text

    W[a][c]     = h[c][a] · 2^5        for a < m, c < n
    W[m + c][c] = (sig, 0)             for c < n
    W[a][8 + a] = (2^16, 0)            for a < m
    every other entry zero

The tree over the slots has fifteen nodes. Leaf j (j = 0 .. 7) covers slots
2j and 2j + 1, node j of level 2 covers 4j to 4j + 3, node j of level 3
covers 8j to 8j + 7 and the root covers all sixteen. Every node v has a
lower half L and an upper half R (for a leaf, the slots 2j and 2j + 1).
first(v) is the lowest slot of v.

Step k (k = 0 .. n − 1) takes pivot column p = perm[k] and a[s] = W[s][p].
For every node v:

.. code-block:: text

    N[v] = Σ_{s in v} (a[s].re² + a[s].im²)                 // exact, 2^−32
    if N[v] > 0:
        (y[v], e[v]) = rsqrt(N[v]) ; mn[v] = the mn of that rsqrt
        pn[v] = sat(rnd(sat(rnd(N[v], e[v]/2), 26) · y[v], 20), 24)
        pm[v] = rnd(mn[v] · y[v], 24)
    else:
        pn[v] = 0 ; pm[v] = 0

pn[v] is the norm of the pivot column over v in 2^−16 units, and pm[v] is
the same norm as a mantissa, √N[v] ≈ pm[v] · 2^(e[v]/2 − 18). For N[v] > 0,
2^18 ≤ pm[v] ≤ 2^19, and pm[v] = 2^19 for 32 values of mn near 2^24.
Only the root's pn is used, as the diagonal of R. For every node v above the
leaves, with children L and R:

.. code-block:: text

    if N[v] > 0:
        cs[v] = satu(rnd(pm[L] · y[v], 22 + (e[v] − e[L])/2), 17)   // U1.16
        sn[v] = satu(rnd(pm[R] · y[v], 22 + (e[v] − e[R])/2), 17)
    else:
        cs[v] = 2^16 ; sn[v] = 0

A child with N = 0 has pm = 0 and gives a zero coefficient. e[v] is never
below the e of its children, so the shift is at least 22. The coefficients
come from the mantissas, not from the rounded norms pn, because a node whose
pivot entries have almost cancelled has a norm of a few units of 2^−16, and
a coefficient formed from it would make the rotation far from unitary.

Every column c that is not a pivot of steps 0 .. k (the H columns still to
come and all eight identity columns) is rotated. With b[s] = W[s][c], each
part of a complex value on its own:

.. code-block:: text

    P[v]   = Σ_{s in v} conj(a[s]) · b[s]                     // exact, 2^−32
    acc[v] = (N[v] > 0) ? sat(rnd(sat(rnd(P[v], e[v]/2), 26) · y[v], 20), 24)
                        : b[first(v)]

    leaf v over slots 2j, 2j + 1:
        X[v]  = a[2j] · b[2j + 1] − a[2j + 1] · b[2j]         // exact, 2^−32
        z[v]  = (N[v] > 0) ? sat(rnd(sat(rnd(X[v], e[v]/2), 26) · y[v], 20), 24)
                           : b[2j + 1]
    node v above the leaves:
        z[v]  = sat(rnd(cs[v] · acc[R] − sn[v] · acc[L], 16), 24)

``rnd(x, 0)`` is x. The products with y[v] multiply each part of a complex
value by y[v]. The outputs of the step are:

.. code-block:: text

    out[0]         = acc[root]
    out[first(R)]  = z[v]        for every node v

which gives each slot exactly one value (slot 2j + 1 from leaf j, slot 2,
6, 10, 14 from level 2, slots 4 and 12 from level 3 and slot 8 from the
root). Row k of the result is then:

.. code-block:: text

    rr[k][p]     = (pn[root], 0)
    rr[k][c]     = out[0]        for every rotated H column c
    qq[k][a]     = out[0]        of column 8 + a
    W[s][c]      = out[s + 1]    for s = 0 .. 14, and W[15][c] = 0, for
                                 every rotated column c

The pivot column is not rotated. It is finished and never read again.

These are the rotations G = (1/pn)[[conj α, conj β], [−β, α]] of each leaf
(α and β the pivot entries of its two slots) and
G = (1/pn[v])[[pn[L], pn[R]], [−pn[R], pn[L]]] of each node above, applied
from the leaves to the root. The accumulated row of a node is its partial
inner product divided by its partial norm, which is what the rotations below
it leave in its first slot. A node whose pivot entries are all zero passes
its rows through unchanged.

1/σ² and σ
~~~~~~~~~~

.. code-block:: text

    (y, e)     = rsqrt(s2)
    inv_sigma2 = satu(rnd(y · y, 12 + e), 24)          // U14.10
    sig        = sat(rnd(s2 · y, 13 + e/2), 24)        // σ, 2^−16

Output fields
~~~~~~~~~~~~~

For k < n and k < l < n, with p = perm:

.. code-block:: text

    r.diag[k]              = satu(rnd(rr[k][p[k]].re, 5), 17)    // Q6.11
    r.off[off(k, l)]       = sat(rnd(rr[k][p[l]], 5), 18)        // per part
    qh[k][a]               = sat(rnd(qq[k][a], 2), 16)           // per part, Q1.14
    gram.diag[k]           = sat(rnd(g[p[k]][p[k]].re, 6), 32)   // Q15.16
    gram.off[off(k, l)]    = sat(rnd(G(p[k], p[l]), 6), 32)      // per part

where ``off`` is hx_off_index and ``G(i, j)`` is g[i][j] for i < j and
conj(g[j][i]) for i > j, conjugated before rounding. Every other field of r,
gram, qh and perm is zero. Note that r.diag is never negative, so its
saturation is to the positive range of the 18-bit field.

Timing
------

For 8x8 the result must be complete within 160 cycles of the channel
handshake and a new channel must be accepted every 160 cycles. For four
streams or fewer a new channel must be accepted every 80 cycles. The unit
testbench measures both with no backpressure.

The port register takes a channel in cycle 0. The Gram stage takes it in
cycle 1 and offers it to the factor stage from cycle 11. The ordering engine
chooses pivot k in cycle 2 + 14k after the factor stage takes the channel,
and the Givens array reads the first pivot column in that cycle and hands it
to the parameter unit in the next.

A step of the Givens array counts its cycles t from the cycle the parameter
unit takes the pivot column a_k. Column j of the step (j = 0, 1, ...) moves
through the rotation pipeline (hx_qr_grot) as follows:

=========  ======  ==========================================================
t          stage   work
=========  ======  ==========================================================
3 + j              selected and read from W
4 + j      M1      partial products of conj(a)·b and of the leaf cross products
5 + j      M2      exact products
6 + j              low 22 bits of the leaf and level-2 sums
7 + j              leaf and level-2 sums, low bits of level-3 and root sums
8 + j              high bits of the level-3 and root sums
9 + j      R1      shift by e[v]/2, with e from the parameter unit at t = 9
10 + j     R2      rounding and saturation to 26 bits, y[v] read from its bank
11 + j     Y1      partial products with y[v]
12 + j     Y2      acc and leaf z, rounded and saturated to 24 bits
13 + j     C1      partial products with cs and sn, which arrive at t = 13
14 + j     C2      z of the upper nodes, written back to W with out[0] as
                   the row of R or Q1^H
=========  ======  ==========================================================

The sums P and X take the three stages from t = 6 to t = 8, and every node
is complete at t = 9 as R1 expects. Each sum is kept as a sum word and a
carry word, modulo 2^53, until its high bits are resolved, and its low 22
bits are resolved one stage earlier than its high 31 bits:

* At t = 6, two rows of full adders compress the four products of each leaf
  part into two words, and two more rows compress the two leaves under each
  level-2 node. The low 22 bits of every leaf and level-2 sum are resolved,
  with their carry out.
* At t = 7, the high bits of the leaf and level-2 sums are resolved with
  that carry. The low bits of each level-3 sum are added from its two
  level-2 nodes and those of the root from all four, while their high words
  are compressed with the carries of the level-2 nodes. The low sum of the
  root can carry up to 3, and both of its carry bits are kept beside it.
* At t = 8, the high bits of the level-3 and root sums are resolved, those
  of the root with both of its carry bits.

No stage holds a carry chain longer than 31 bits. Synthesis builds every
carry chain only as fast as the clock requires, so any stage that holds a
full-width sum is left with little margin. Four-word sums of the products
in the leaf stage missed the clock by 8 ps in synthesis of the whole
detector. Two-word sums in the leaf stage, with four-word sums in the two
stages after it, came out no better in synthesis of hx_qr_grot alone.
The root's upper carry bit once entered the compression of its high words
at t = 7, after the four-way sum of the low bits, and synthesis of the whole
detector on commit 473f987 missed the clock by 34.7 ps from
``pair_p_split_q`` into ``root_p_split_q`` on that path. The bit is now kept
and added at t = 8.

The parameter unit forms the partial products of the squared parts of a_k
at t = 1. At t = 2 it sums the squares over every leaf and, straight from
the same squares, over every level-2 node. The level-3 norms follow at
t = 3 and the root norm at t = 4, each as one sum of two norms. We keep the
level-2 sums in the leaf stage because that stage has time to spare, while
a four-input sum of leaf norms in the level-3 stage missed the clock in
synthesis of the whole detector. The reciprocal square roots take five
cycles, so y and e of the root arrive at t = 9, and those of the other
nodes are held one cycle to arrive with them.

The next step starts in the cycle after its pivot column is written back,
straight from the pipeline output, so a step takes 15 cycles when the next
pivot is column 0. The next pivot goes first whenever the ordering engine
has chosen it. Otherwise the remaining H columns go first in index order,
then the identity columns of antennas a < m, and the next pivot is moved
forward as soon as it is chosen. The ordering engine is only one step ahead
at the start, so the first two or three steps often take up to six cycles
more. A column is selected only after its previous write-back, and a step
with fifteen columns whose first column was the next pivot opens one cycle
late. The parameters of two steps are kept in two banks by step parity,
because the last columns of a step are still in R1 to C1 when the
parameters of the next step arrive.

The order enters the order register in the cycle after the ordering engine
chooses its last pivot, cycle 3 + 14(n − 1) after the factor stage takes
the channel, and order_valid_o rises in the next cycle. A channel without
pivot steps (rejected) enters the order register in the cycle the factor
stage takes it. The result enters the output register in the cycle after
the last write-back of the last step. chan_ready_o rises again once the
last column of the last step is one stage into the pipeline, so that the
next channel reaches the factor stage as it becomes free.

We ran ``make test-qr QR_SEEDS="1 2 3 4 5 6 7 8 9 10"``. The largest latency
(channel handshake to the first cycle of res_valid_o), the largest order
latency (channel handshake to the first cycle of order_valid_o) and the
largest interval over the ten runs were:

=====  ==============  ============  ===============
shape  latency/cycles  order/cycles  interval/cycles
=====  ==============  ============  ===============
1x1    30              15            19
1x8    37              15            26
2x2    46              29            35
2x8    52              29            41
3x3    63              43            52
3x8    68              43            57
4x4    81              57            70
4x8    85              57            74
5x5    100             71            89
5x8    103             71            92
6x6    119             85            108
6x8    120             85            109
7x7    135             99            124
7x8    136             99            125
8x8    153             113           142
=====  ==============  ============  ===============

Accuracy
--------

The testbench compares R and Q1^H with a double-precision sorted MMSE QR
(modified Gram-Schmidt with least-norm pivoting) of the same quantised
inputs. Three sets of channels are measured, all with n from 1 to 8 and m
from n to 8:

* the accuracy set, Rayleigh channels of unit average entry power and
  Kronecker channels with exponential correlation ρ from 0.3 to 0.9 at both
  ends, with σ² log-uniform in [2^−8, 1], held to the limits below;
* the low-noise set, Rayleigh channels with σ² log-uniform in
  [2^−14, 2^−8], measured only;
* the directed set, the zero-column, minimum-σ², block-zero and
  dependent-column channels of the testbench (see Verification) whose
  fixed-point order equals the floating-point order, measured only.

We ran ``make test-qr QR_SEEDS="1 2 3 4 5 6 7 8 9 10"``, which measured
3,381 channels in the accuracy set, 720 in the low-noise set and 2,158 in
the directed set. The largest errors over all ten runs were:

==========================  ============  ==========  ========  =====================
quantity                    accuracy set  low-noise   directed  limit (accuracy set)
==========================  ============  ==========  ========  =====================
max abs error of R          0.000404      0.000369    0.000752  2^−9 (4 LSB)
max abs error of Q1^H       0.000208      0.000253    0.000341  2^−10 (16 LSB)
max abs entry of HP − Q1 R  0.000600      0.000605    0.000566  2^−8
==========================  ============  ==========  ========  =====================

Output rounding alone gives up to 0.000345 on a complex R entry (half an
LSB of Q6.11 on each part).

No channel of any of the three sets went over the limits of the accuracy
set in these runs. This includes the dependent-column channels, in which a
later pivot column cancels to a residue of a few LSB over some tree nodes.

Full-scale and rank-one channels are checked bit for bit only. Their
floating-point error was not measured.

Limitations
-----------

* The synthesis step of ``make pnr-hx_qr`` (ASAP7 RVT slow corner, 2500 ps,
  the per-unit port constraints and the platform's don't-use list) on
  commit 00d2ede gave 884,510 cells, 109,049 of them registers, and an area
  of 124,580 µm², and estimated the clock met with 49 ps of slack, on the
  Schur update of the ordering engine. The structural check of synthesis
  (latches, combinational loops, undriven and multiply driven nets) passes
  on the whole detector. No layout of the unit has been run to the end, as
  ``doc/signoff.rst`` records.
* Synthesis of hx_qr with the same settings (``make paths-hx_qr``) on
  commit 9479587 gave 890,232 cells, 111,380 of them registers, and
  estimated the clock met with 53 ps of slack, on the Gram stage. Synthesis
  of hx_qr_grot alone (``make paths-hx_qr_grot`` with ``PATHS_SEED`` 0, 1
  and 2) put none of the sum stages from t = 6 to t = 8 among its four
  latest paths between registers, which had 92 ps of slack or more. Timed
  with ideal clocks and without wires, these stages kept at least 269 ps
  (t = 6), 475 ps (t = 7) and 236 ps (t = 8) in all three runs.
* The rotation pipeline holds 202 two-stage multipliers: 128 of 24x24 bits
  for the exact products, 46 for the products with y and 28 for the
  products with cs and sn. The parameter unit holds 76 (32 squares, 15
  reciprocal square roots, 14 mantissa products, one norm product
  and 14 coefficient products).
  The ordering engine holds 89 (72 in the Schur outer products, 16 on the
  pivot row and one reciprocal square root), the Gram stage three, and the
  Gram array 144 16x16 products.
* W, the parameter banks, the port register and the rows of the result are
  flops, 12,288 bits for W alone and 2,257 for the port register.

Verification
------------

``make test-qr`` builds the unit testbench in ``dv/unit/qr`` with Verilator
and compares every result field bit for bit with the reference model's QR in
``dv/model``. The testbench's own implementation of this chapter
(``qr_ref.cpp``) is compared with the model on the same channels, and any
difference fails the run. The testbench takes orders with the same random
backpressure as results, compares the job, perm and gram of every order with
the model's result bit for bit, and fails when a result is offered before
its order. The channels are:

* Rayleigh and correlated channels for every n from 1 to 8 and m from n to
  8, so the slots past m + n are empty whenever m + n < 16;
* a zero column, σ² at the minimum code and at zero, full-scale and
  rank-one inputs;
* block-zero channels, in which every column has an aligned run of 1, 2, 4
  or 8 antennas zeroed or kept alone, with σ² at the minimum code on half of
  them, so that a pivot column is zero over whole leaves, level-2 nodes or
  halves of the tree;
* dependent-column channels, in which one column is another times 1, j, −1
  or −j, or a random multiple of it plus noise of 10^−4 to 10^−2 on each
  part, so that a later pivot column cancels to a few LSB;
* rejected jobs in between, with random backpressure on both sides.

The testbench also checks the ordering against the floating-point sorted
MMSE QR on accuracy-set and low-noise channels whose two least residual
norms differ by more than 5% at every step, holds the accuracy set to the
limits above, and resets the unit with channels in flight before offering a
channel in the first cycle after the reset. It measures latency (channel
handshake to the first cycle of res_valid_o) and interval with no
backpressure on eight channels of each shape, and fails on an 8x8 latency
above 160 cycles, an interval above 160 cycles, or an interval above 80
cycles for n ≤ 4. An assertion failure or a time-out also fails the run.

With seeds 1 to 10, ``make test-qr`` passed every run. It compared 7,310
results and 7,319 orders with the model and found no mismatch, and the
testbench's own implementation agreed with the model on every result. The
order matched floating point on all 3,103 channels checked. More orders than
results are checked because the reset in mid-traffic drops results whose
orders were already taken. The latency and interval it
measured are given under Timing.
