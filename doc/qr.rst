Sorted MMSE QR
==============

hx_qr turns one channel into the sorted MMSE QR of the augmented matrix
[H; σI]: the detection order, the complex R with a real positive diagonal,
Q1^H (the first n rows of Q^H restricted to the H rows), the Gram matrix
H^H H in detection order and 1/σ². Jobs leave in the order they arrive.

Design
------

The unit is two pipeline stages with a handshake between them, so two
channels are in flight at once.

* The Gram stage (hx_qr_gram) accepts a channel, forms G = H^H H exactly,
  one antenna per cycle, and in parallel computes 1/σ² with its own
  reciprocal square root (hx_qr_rsqrt).
* The factor stage (hx_qr_factor) runs a pivoted Cholesky on A = G + σ²I.
  The pivot of step k is the remaining column with the smallest diagonal of
  the Schur complement, which is the residual column norm of the sorted MMSE
  QR, so the pivot order is the sorted MMSE order. Row k of R is the pivot
  row of the Schur complement times 1/r_kk. Row k of Q1^H follows from the
  substitution q_k = (h_pk − Σ_{l<k} q_l r_{l,pk}) / r_kk, which runs one
  step behind the pivot chain on its own multipliers (hx_qr_qcol). hx_qr_out
  puts the result in detection order and rounds it into the output register.

R of [H; σI]P and the Cholesky factor of P^T (H^H H + σ²I) P are the same
matrix when the diagonal is positive, and the Givens sequence that zeroes
pivot column k below the diagonal leaves exactly this row in row k. We do not
apply the rotations explicitly. Counting one multiply or two adds per stage,
a rotation step with parameters formed from the partial norms of the pivot
column (squares, suffix sums, reciprocal roots, rotation of the next pivot
column) needs about 18 cycles on the critical chain, about 144 cycles for 8x8
before the Gram matrix and the output register, which leaves no margin
against 160. The Cholesky step below takes 14 cycles.

The precision cost is that the Schur update works on squared magnitudes, so
at full-scale, nearly singular channels the error of late pivots can grow.
The accuracy figures below do not cover such channels.

Ports
-----

============  ===  ===========  ===============================================
port          dir  type         meaning
============  ===  ===========  ===============================================
clk           in   logic
rst_ni        in   logic        asynchronous reset, active low
chan_valid_i  in   logic        channel offered
chan_ready_o  out  logic        channel accepted when both are high
chan_i        in   hx_chan_t    job descriptor and H
res_valid_o   out  logic        result offered
res_ready_i   in   logic        result taken when both are high
res_o         out  hx_qr_res_t  result
============  ===  ===========  ===============================================

chan_ready_o is low during reset and in the first cycle after it. res_o is
held stable while res_valid_o is high and res_ready_i is low. A reset drops
every channel in flight and its result.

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

A rejected job (hx_rejected(job.status)) is passed through in order with
every field other than job set to zero. Nothing is computed for it.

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

``rsqrt(d)`` takes an integer 1 ≤ d < 2^31 and returns a mantissa y (U1.20)
and an even shift e with 1/√d ≈ y · 2^−20 · 2^(−e/2).

.. code-block:: text

    b   = floor(log2(d))                      // 0 .. 30
    e   = b − (b mod 2)                       // even
    mn  = (e <= 22) ? d << (22 − e) : d >> (e − 22)   // U2.22, 2^22 <= mn < 2^24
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
    ys[k] = y ; es[k] = e                               // kept for Q

``rr[k][j]`` is indexed by original column. ``A[p][j]`` for j < p is the
conjugate of the stored ``A[j][p]``, as above. On the diagonal the update is
``sat(A[j][j].re − rnd(rr.re² + rr.im², 14), 32)`` and the imaginary part
stays zero. The saturation keeps the result defined when rounding has made
the Schur complement indefinite, which takes a full-scale, nearly singular
channel.

Q1^H
~~~~

Column k of Q1 (antennas a < 8) in 2^−16 units, for k = 0 .. n−1 in order:

.. code-block:: text

    acc[a] = h[perm[k]][a] · 2^21 − Σ_{l<k} q[l][a] · rr[l][perm[k]]   // exact, 2^−32
    v[a]   = sat(rnd(acc[a], 16), 24)
    q[k][a] = sat(rnd(v[a] · ys[k], 11 + es[k]/2), 18)

The products q · rr are plain complex products (no conjugate).

1/σ²
~~~~

.. code-block:: text

    (y, e)     = rsqrt(s2)
    inv_sigma2 = satu(rnd(y · y, 12 + e), 24)          // U14.10

Output fields
~~~~~~~~~~~~~

For k < n and k < l < n, with p = perm:

.. code-block:: text

    r.diag[k]              = satu(rnd(rr[k][p[k]], 5), 17)       // Q6.11
    r.off[off(k, l)]       = sat(rnd(rr[k][p[l]], 5), 18)        // per part
    qh[k][a]               = (sat(rnd(q[k][a].re, 2), 16),
                              sat(rnd(−q[k][a].im, 2), 16))       // conj, Q1.14
    gram.diag[k]           = sat(rnd(g[p[k]][p[k]].re, 6), 32)   // Q15.16
    gram.off[off(k, l)]    = sat(rnd(G(p[k], p[l]), 6), 32)      // per part

where ``off`` is hx_off_index and ``G(i, j)`` is g[i][j] for i < j and
conj(g[j][i]) for i > j, conjugated before rounding. Every other field of r,
gram, qh and perm is zero. Note that r.diag is never negative, so its
saturation is to the positive range of the 18-bit field.

Timing
------

The Gram stage takes one cycle per antenna for all eight antennas, whatever
m is, and holds its result until the factor stage takes it. It accepts a
channel only while the factor stage is idle, holds its output, or has reached
cycle 7 of its last pivot step. A channel therefore never waits in the Gram
stage for the factor stage, and the latency below holds under back-to-back
traffic.

The factor stage runs one pivot step every 14 cycles. Every product wider
than 16x16 is split into four partial products of at most 17x17 bits in one
stage and summed in the next (hx_qr_mul).

========  ==================================================================
cycle     work
========  ==================================================================
0         pairwise and quad minima of the remaining diagonals
1         final minimum, pivot p, d and the pivot row A[p][·] selected
2–6       reciprocal square root of d (normalise, seed table, two stages
          of the mn · CUBE product, Newton subtraction)
7–8       A[p][j] · y products
9         rounding shift and saturation, row k of R written
10        outer products of the diagonal and of off-diagonal entries
          0 to 13 (hx_off_index order) start
11        outer products of off-diagonal entries 14 to 27 start on the same
          multipliers
12        Schur differences of the diagonal and the first pass, each formed
          in one sum as (A · 2^14 − t + 2^13 − 1) >> 14, which equals
          A − rnd(t, 14)
13        saturation and write of the first pass, differences of the second
          pass
0         saturation and write of the second pass (cycle 0 of the next step,
          which reads only the diagonal)
========  ==================================================================

Column k of Q1 starts on cycle 2 of step k. It forms one term q[l] ·
rr[l][p] per cycle for seven cycles (terms with l ≥ k are skipped), combines
its real and imaginary products a cycle later and accumulates it the cycle
after, then rounds, scales by y and rounds again, and is written on cycle 2
of the next step, in time for its own term there. The accumulator is held as
a sum word and a carry word, so each term costs one full-adder level, and
the two are added once, in front of the rounding. The result is registered
in the cycle after the last column is written, when the output register is
empty or being read, and the factor stage takes its next channel from the
cycle after that.

With no backpressure the unit testbench measures, from the cycle of the
chan_valid_i and chan_ready_o handshake to the first cycle of res_valid_o:

=======  ==========  ==============  ========================
streams  latency     interval        requirement
=======  ==========  ==============  ========================
1        30          19              interval 80
2        44          33              interval 80
3        58          47              interval 80
4        72          61              interval 80
5        86          75              interval 160
6        100         89              interval 160
7        114         103             interval 160
8        128         117             latency and interval 160
=======  ==========  ==============  ========================

That is 16 + 14n cycles of latency and 5 + 14n cycles between channels, for
every antenna count.

Accuracy
--------

The testbench compares R and Q1^H with a double-precision sorted MMSE QR
(modified Gram-Schmidt with least-norm pivoting) of the same quantised
inputs. Two sets of channels are measured, both with n from 1 to 8 and m
from n to 8 and unit average entry power:

* the accuracy set, Rayleigh channels and Kronecker channels with
  exponential correlation ρ from 0.3 to 0.9 at both ends, with σ²
  log-uniform in [2^−8, 1], held to the limits below;
* the low-noise set, Rayleigh channels with σ² log-uniform in
  [2^−14, 2^−8], measured only.

We ran the testbench with seeds 1 to 10 (3,390 channels in the accuracy set
and 720 in the low-noise set). The largest errors over all ten runs were:

==========================  ============  ============  =====================
quantity                    accuracy set  low-noise     limit (accuracy set)
==========================  ============  ============  =====================
max abs error of R          0.000655      0.000436      2^−9 (4 LSB)
max abs error of Q1^H       0.000594      0.000674      2^−10 (16 LSB)
max abs entry of HP − Q1 R  0.000535      0.000558      2^−8
==========================  ============  ============  =====================

Output rounding alone gives up to 0.000345 on a complex R entry (half an
LSB of Q6.11 on each part).

Full-scale, rank-one, zero-column and minimum-σ² channels are checked bit for
bit only. Their floating-point error was not measured.

Limitations
-----------

* Synthesis of hx_qr alone at the slow corner (ASAP7 RVT, 2500 ps, the
  block's port constraints) estimates the clock met with 7 ps of slack, on
  the Q1 accumulation. It gives 434,799 cells, 51,055 of them registers,
  and an area of 54,324 µm². The structural check of synthesis (latches,
  combinational loops, undriven and multiply driven nets) passes. Place and
  route has not been run.
* The unit holds 140 two-stage multipliers (72 in the Schur outer products
  of hx_qr_schur, 17 on the pivot row, 48 in the Q1 columns and three in the
  reciprocal square roots) and 144 16x16 products in the Gram array.

Verification
------------

``make test-qr`` builds the unit testbench in ``dv/unit/qr`` with Verilator
and compares every result field bit for bit with the reference model's QR in
``dv/model``. The testbench's own implementation of this chapter is compared
with the model on the same channels. The channels are random Rayleigh and
correlated channels for every n from 1 to 8 and m from n to 8, a zero
column, σ² at the minimum code and at zero, full-scale and rank-one inputs,
and rejected jobs in between, with random backpressure on both sides. The
testbench also checks the ordering against a floating-point sorted
MMSE QR on channels whose two least residual norms differ by more than 5% at
every step, measures latency and interval, and resets the unit with channels
in flight before offering a channel in the first cycle after the reset.
