Condition-number estimator
==========================

hx_cond sits between QR and the context store. For every job it estimates
the condition number κ of the channel, picks the channel's K from it, and
scales the columns of R to the integer constellation grid. It works on the
Gram matrix G = HᴴH that QR supplies in detection order, without σ², so κ
is the channel's own and not that of the regularised matrix. The regularised
R from QR is what the tree uses, and it only passes through here to be
scaled.

We follow the mixed estimator of the thesis "Efficient detection algorithms
for Multiple-Input Multiple-Output (MIMO) systems" (chapter 5, section 5.1):
the power method for the largest eigenvalue, and the triangular-solve
estimator of section 5.1.2 for the norm of the inverse. Both run on the
complex form. The eigenvalues of the real form R1ᵀR1 are those of the
complex Gram matrix, each taken twice, so nothing is lost.

Ports
-----

=============  =====  ===============  ======================================
port           dir    type             meaning
=============  =====  ===============  ======================================
clk            in     logic
rst_ni         in     logic            asynchronous reset, active low
order_valid_i  in     logic            QR order offered
order_ready_o  out    logic            QR order taken when both are high
order_i        in     hx_qr_order_t    job, perm and gram, one per job in order
res_valid_i    in     logic            QR result offered
res_ready_o    out    logic            QR result taken when both are high
res_i          in     hx_qr_res_t      QR result, one per job in order
ctx_valid_o    out    logic            context offered
ctx_ready_i    in     logic            context taken when both are high
ctx_o          out    hx_ctx_t         context, one per job in order
=============  =====  ===============  ======================================

Every job arrives in two parts, its order and then its result. The order
opens the estimate stage and the estimate starts from it at once. The
result brings R, Q1^H and 1/σ², and is taken in the cycle its order is
taken or later, while the estimate stage holds that job. The job, perm and
gram fields of res_i repeat those of the order and are not used. The next
order is taken only after the current job has left the estimate stage, so
it never overwrites a job whose result is still to come. Jobs leave in the
order they arrive.

res_ready_o follows order_valid_i while the estimate stage is empty. A
result offered then belongs to the order offered with it, because QR offers
every result after its order and the previous job's result has been taken.

Outputs
-------

===========  ===============================================================
field        value
===========  ===============================================================
job          order_i.job
perm         order_i.perm
qh           res_i.qh
inv_sigma2   res_i.inv_sigma2
r            res_i.r with every column scaled (see Column scaling)
r_frac       the extra fraction bits of every scaled entry (Column scaling)
kappa        κ estimate, U8.8, 16'hFFFF when singular or out of range
chan_k       cfg.k_high when kappa > cfg.kappa_th, else cfg.k_low
singular     a Cholesky pivot was at or below the threshold
===========  ===============================================================

A rejected job (``hx_rejected(job.status)``) passes through without any
computation: r is copied unscaled, and r_frac, kappa, chan_k and singular
are zero.

Notation
--------

All quantities are integers. n is ``job.cfg.streams`` (1 to 8 for an
accepted job), and indices run over 0 to n−1 unless stated. ``a >>> s`` is
an arithmetic right shift, which rounds toward minus infinity, and
``a << s`` a left shift, both exact on unbounded integers.
``sh(a, s)`` is ``a << s`` for s ≥ 0 and ``a >>> −s`` for s < 0.
``satW(a)`` clamps a to the W-bit signed range. ``lead(a)`` is
⌊log2 a⌋ for a > 0 and 0 for a = 0. ``mag(a)`` is a for a ≥ 0 and −a−1
(the bitwise complement) for a < 0. A complex value c has parts c.re and
c.im, and each operation on it acts on both parts.

Normalisation.
  ``norm(c₀ … c_m)`` takes complex values and returns mantissas and one
  shared exponent: M is the bitwise OR of mag() over every part of every
  value, e = lead(M) − 16, and each mantissa is sh(c, −e). Every mantissa
  fits 18 bits signed and the largest has a magnitude of at least 2¹⁶
  (unless M = 0). For one positive real X, ``norm(X)`` gives m = sh(X, −e)
  in [2¹⁶, 2¹⁷) with e = lead(X) − 16.

Reciprocal square root.
  ``rsqrt(X, eX)`` takes an integer X > 0 and an exponent eX and returns
  y (U1.17) and q such that (X·2^eX)^(−1/2) ≈ y·2^(−17−q):

  #. L = lead(X). s = L − 17 when L − 17 + eX is even, else s = L − 16.
  #. Xn = sh(X, −s), which lies in [2¹⁶, 2¹⁸), and q = (18 + s + eX)/2.
  #. y0 = SEED[Xn >>> 12], the index lying in 16 to 63.
  #. t1 = (y0·y0) >>> 17, t2 = (Xn·t1) >>> 18, t3 = 3·2¹⁷ − t2.
  #. y = min((y0·t3) >>> 18, 2¹⁸ − 1).

  SEED[i] = round(2¹⁷ / √((i + 0.5)/64)) for i = 16 to 63, rounded to the
  nearest integer in double precision. It is one Newton step from a 6-bit
  seed, good to about 2⁻¹¹.

Gram normalisation
------------------

G holds 32-bit signed Q15.16 entries. Entries with a row or column at or
above n are taken as zero.

#. dmax = max(0, G_ii over i < n). dmax = 0 marks the job singular.
#. gs = lead(dmax) − 16.
#. A_ij = sat18(sh(G_ij, −gs)) for i ≤ j < n, both parts, and A_ii has no
   imaginary part. A_ji = conj(A_ij).

The largest diagonal entry of A lies in [2¹⁶, 2¹⁷). κ is scale-free, so gs
is not used again. The power method and the Cholesky factorisation each
start from their own copy of A.

Power method
------------

The vector v has n complex 18-bit entries. v⁽⁰⁾_i = 2¹⁶ + 0j.

For t = 1 to 10:

#. z_i = Σ_j A_ij·v⁽ᵗ⁻¹⁾_j, exact (40 bits are enough).
#. (v⁽ᵗ⁾, e_t) = norm(z_0 … z_{n−1}).

Then, exactly:

- Ar = Σ_i (v⁽⁹⁾_i.re·v⁽¹⁰⁾_i.re + v⁽⁹⁾_i.im·v⁽¹⁰⁾_i.im),
- Cr = Σ_i (v⁽⁹⁾_i.re² + v⁽⁹⁾_i.im²).

The Rayleigh quotient at v⁽⁹⁾ gives λmax ≈ Ar·2^(e₁₀−16)/Cr in the units of
A·2⁻¹⁶.

Cholesky factorisation and forward solve
----------------------------------------

The factorisation is right-looking and works in place on A. R0 is upper
triangular with 18-bit Q1.16 entries and a positive real diagonal, and
R0ᴴR0 ≈ A·2⁻¹⁶. The forward solve R0ᴴx = b runs in the same steps with
complex accumulators s_j, 48 bits with 24 fraction bits, which start at
zero.

For k = 0 to n−1:

#. D = a_kk. D ≤ 2 (a pivot at or below 2⁻¹⁵ of the normalised scale)
   marks the job singular, and the estimate stops.
#. (p_k, q_k) = rsqrt(D, −16).
#. r_kk = (D·p_k) >>> (17 + q_k), and for j > k,
   r_kj = sat18((a_kj·p_k) >>> (17 + q_k)).
#. For k < i ≤ j: a_ij = sat18(a_ij − (conj(r_ki)·r_kj >>> 16)), where the
   complex product is exact and then shifted. The diagonal stays real.
#. b_k = +1 when s_k.re ≤ 0, else −1. w = sat48(b_k·2²⁴ − s_k).
#. (m_w, e_w) = norm(w). x_k has mantissa mx_k = (m_w·p_k) >>> 18 and
   exponent ex_k = e_w + 1 − q_k, so x_k = mx_k·2^ex_k in units of 2⁻²⁴.
#. For j > k: s_j = sat48(s_j + sat48(sh(conj(r_kj)·mx_k, ex_k − 16))).
#. qx_k = mx_k.re² + mx_k.im².

The choice of b_k makes the magnitude of x_k the larger of its two
candidates, and a tie (s_k.re = 0) takes +1.

A pivot is never below λmin, and the largest diagonal entry is at least 1
on the normalised scale, so a job marked singular has κ of at least √2¹⁵
(about 181). The threshold therefore moves only channels that are already
near the top of the code range. A zero column keeps its pivot at exactly
zero through the factorisation.

Backward solve
--------------

R0·y = x is solved from the bottom row up with complex 48-bit accumulators
t_i = sat48(sh(mx_i, ex_i)), in the same units.

For i = n−1 down to 0:

#. (m_t, e_t) = norm(t_i). my_i = (m_t·p_i) >>> 18, ey_i = e_t + 1 − q_i.
#. For j < i: t_j = sat48(t_j − sat48(sh(r_ji·my_i, ey_i − 16))).
#. qy_i = my_i.re² + my_i.im².

κ
-

The squared norms are block sums. With Ex the largest ex_k,
Nx = Σ_k (qx_k >>> 2(Ex − ex_k)), and likewise Ny and Ey from qy and ey.
Then λmin ≈ (Nx·4^Ex)/(Ny·4^Ey) and κ² = λmax/λmin.

#. (mA, eA) = norm(Ar), (mC, eC) = norm(Cr), (mX, eX) = norm(Nx),
   (mY, eY) = norm(Ny).
#. P = (mA·mY) >>> 16, Q = (mC·mX) >>> 16, both in [2¹⁶, 2¹⁸).
#. E0 = eA + eY − eC − eX + e₁₀ − 16 + 2·(Ey − Ex).
#. (y, q) = rsqrt(P·Q, −E0).
#. kappa = min(16'hFFFF, sh(P·y, −9 − q)).

This is κ = P·(P·Q·2^(−E0))^(−1/2) = √(P/Q·2^E0) in U8.8. kappa is
16'hFFFF when the job is singular, or when Ar ≤ 0, Cr = 0, Nx = 0 or
Ny = 0.

Column scaling
--------------

The tree slices on the odd-integer grid, so column b of R (detection order)
is multiplied by 1/√Es of its modulation, mod_det[b] =
``job.cfg.mod[perm[b]]``. Every entry r(a, b) with a ≤ b, the diagonal
included, becomes sat18((r(a, b)·C + 2¹⁵) >>> 16), which rounds half up.
All eight columns are scaled.

The quality unit needs the scaled R more finely than the tree does. The four
bits below the kept ones, x = bits [15:12] of r(a, b)·C + 2¹⁵, go into the
entry's field of ``r_frac`` (laid out as ``r``), whether or not the entry
saturated. ``doc/quality.rst`` gives how the two are combined.

========  ======  =====  ==========
mod code  Es      C      C / 2¹⁶
========  ======  =====  ==========
0         2       46341  0.70711
1         10      20724  0.31623
2         42      10112  0.15430
3         170     5026   0.07669
4         682     2510   0.03830
5 to 7    682     2510   0.03830
========  ======  =====  ==========

Pipeline
--------

The estimator holds two jobs, one in the estimate stage and one in the
finishing stage, and each stage takes one job at a time. Every pipeline
stage holds one multiplier of at most 18x19 bits, or two adds.

- A job's order is taken when the estimate stage is empty. Two cycles find
  dmax and gs, and a third writes A into the power unit and the Cholesky
  unit, which start together. The job's result is taken in the same cycle
  or later, and the column scaling then runs over its R, one column a cycle, on 15
  multipliers, beside the two units or after them.
- The column scaling has three stages. The read stage copies column b out
  of the held R, the multiply stage scales it and the round stage writes it
  back, so the last column is written nine cycles after the first is read.
  The grid constants C of the eight columns are looked up through perm when
  the order is taken and held in a register of eight entries, which moves
  down one entry for every column multiplied. Neither operand of a scaling
  multiplier passes through a select.
- The power unit forms z one row a cycle for n > 4, and one pair of rows a
  cycle for n ≤ 4, on 32 multipliers. A row takes a multiply stage and two
  adder stages, the OR of the magnitudes is collected as rows are written,
  and one cycle finds the exponent and shifts the whole vector. An
  iteration therefore takes n + 3 cycles, or ⌈n/2⌉ + 3, and the Rayleigh
  sums take three more after the tenth.
- The Cholesky unit takes eight cycles a pivot: the reciprocal square root
  (four stages), the row of R0 (two), and the trailing row k+1 (two). The
  other trailing rows are issued one a cycle behind row k+1, so they are
  written before the next step reads them. The forward solve of step k
  runs in the same eight cycles on eight complex lanes. The backward solve
  then takes four cycles a row on the same lanes.
- When the result has been taken, both units and the column scaling have
  finished and the output register is free, the job moves to the finishing
  pipeline (14 cycles), which forms the block sums, the normalisations, the
  final reciprocal square root, kappa and chan_k. ctx_o is driven from the
  output register until it is taken.

A rejected job skips both units and the column scaling, and leaves once its
result has been taken. order_ready_o and res_ready_o are low while rst_ni is
low and in the first cycle after it rises.

Verification
------------

The testbench in ``dv/unit/cond`` drives order_i and res_i from C++ and
compares every context with the model (``hx::cond``) bit for bit. It also
carries its own reading of this document and fails when the two references
disagree. The run covers:

- every stream count with a zero column, with a square channel and as a
  rejected job;
- kappa_th at, one below and one above the estimate;
- results of the model's QR, correlated and with zero columns;
- a random mix of Rayleigh, correlated, zero-column, twin-column, scaled
  and arbitrary Gram matrices, with random gaps before each order and
  random ctx_ready_i;
- results offered 1 cycle, 1 to 40 cycles or 120 to 300 cycles after
  their order was first offered, each part held until it is taken, and
  results taken in the cycle of their order (the run fails if none is);
- a reset with jobs inside, with traffic offered from the first cycle after
  it, and the handshakes checked low during reset;
- latency and interval at 8, 4 and 2 streams, and the accuracy run against
  the SVD of each channel.

Flops start from random values, and the assertions of every module are on.

Results
-------

Measured by the unit testbench (``make test-cond``) with no backpressure.
Latency runs from the cycle order_i is taken to the cycle ctx_o is first
offered, with the result offered in the next cycle, and the interval is the
largest spacing of back-to-back jobs. Both budgets are 160 cycles at 8x8,
and the interval budget is 80 cycles for four streams or fewer. The result
latency runs from the cycle res_i is taken, with the result offered as many
cycles after the order as hx_qr offers it at eight antennas.

=======  ===============  ========================  ==============  ================
streams  latency, cycles  order to result, cycles   result latency  interval, cycles
=======  ===============  ========================  ==============  ================
8        133              39                        94              119
4        73               27                        46              59
2        63               23                        40              49
=======  ===============  ========================  ==============  ================

Against the SVD of the quantised channel, the estimate was within a factor
of two on 500 of 500 random 8x8 Rayleigh channels in ``make test-cond``
(seed 1), and on 9,979 of 10,000 in ``make kappa-rtl`` (seed 2). The
estimate is low rather than high, because the Rayleigh quotient lies below
λmax and the solve gives an upper bound of λmin. Over the 10,000 channels
the ratio of the estimate to the SVD value was 0.765 at the 5th
percentile, 0.948 at the median and 0.988 at the 95th.

``make pnr-hx_cond`` synthesized the unit to 221,688 cells on commit
773992b, whose estimator sources are those of release 1.0, and its layout met
setup and hold at both corners (``doc/signoff.rst``).
