Tree search
===========

The tree is a chain of sixteen level engines (``hx_lvl``), each with its own K
controller (``hx_kctl``), wrapped in ``hx_tree``. Engine position e (0 at the
root end, 15 at the leaf end) works on one real level of one bundle member. A
bundle enters as a single root record, crosses every engine in order and
leaves the last engine as a list of up to 16 records, one per cycle. The
search is the distributed K-best of "A Low Complexity K-Best MIMO Detector
with Adaptive Self-Adjusting Mechanism" (sections III and IV), on the
real-valued model of the thesis "Efficient detection algorithms for
Multiple-Input Multiple-Output (MIMO) systems" (sections 2.1 and 3.3).

This chapter gives the arithmetic bit for bit, so that a model written from it
matches the RTL's records exactly, and then the timing that each engine keeps.

Geometry
--------

For a slot with n streams, L = 2n real levels make one member. A bundle holds
``members`` vectors (from ``hx_bnd_t``), member m on positions mL to mL+L-1.

=====================  ==============================================
quantity               value at engine position e
=====================  ==============================================
member                 m = floor(e / L)
real level             j = L - 1 - (e - mL), counted from the bottom
complex column         i = floor(j / 2)
part                   t = j mod 2 (0 real, 1 imaginary)
pass-through           e >= members * L
member's first engine  e = mL (the member's root level, j = L - 1)
=====================  ==============================================

The real matrix follows from the scaled complex R of the slot. For rows 2a+u
and columns 2b+t (u, t in {0, 1}) and a <= b:

=========  =============  =============
           t = 0          t = 1
=========  =============  =============
u = 0      Re r(a,b)      -Im r(a,b)
u = 1      Im r(a,b)      Re r(a,b)
=========  =============  =============

The diagonal entries r(b,b) are real, so the block on the diagonal is
r(b,b) times the identity and R(2b, 2b+1) = 0. Every entry is a signed Q6.11
value of 18 bits, taken from the context broadcast without change. Negating
-Im r(a,b) is done in 19 bits, so -(-2^17) = 2^17 is exact.

An engine takes from the BcRcol beat of its column i, for the slot being
loaded: R(j,j) = r(i,i), and R(l,j) for every l < j (the real column j below
the diagonal). The BcRcol payload for column b holds r(b,b) in bits [17:0] and
r(a,b) in bits [36a+53:36a+18], I in the low 18 bits and Q in the high 18
bits. From the BcDesc beat it takes the stream count, ``mod_det[i]``, the K
policy fields, ``chan_k``, LTV, HTV and ``sic_en``. A slot's copy is written
only while that slot is loaded.

Symbols
-------

A level with PAM size P (2, 4, 8, 16 or 32 for QPSK to 1024-QAM, from
``mod_det[i]``) has the symbol indices u = 0 to P-1 with values
s = 2u - (P-1). ``path[e]`` holds u.

Fixed point
-----------

The engine forms distances at the full precision of the record and the
context, so that no symbol spacing is lost at large constellations:

* level residual z, signed Q8.11 (20 bits), used as it is;
* diagonal rr = max(0, R(j,j)), from the signed Q6.11 entry, 17 bits.

For a symbol value s the distance is d(s) = z - rr * s, exact in units of
2^-11 (25 signed bits), and its increment is

* (d(s)^2 + 2^7) >> 8 when abs(d(s)) < 2^16,
* 2^24 - 1 otherwise.

The increment is an unsigned U10.14 value: d(s)^2 is in units of 2^-22, and
the shift rounds it half up to 2^-14. Both cases are min(2^24 - 1,
(d(s)^2 + 2^7) >> 8). A child's PED is min(parent PED + increment, 2^24 - 1),
so a PED saturates at 2^24 - 1 and never wraps. Because the rounding is
monotonic in abs(d(s)), a side's increments never fall as it moves away from the
first child.

A priori penalties
------------------

A bundle of a prior job (``prior`` set in its sideband) brings a weight w_t
and a sign bit g_t for each label bit t of every engine position's level, in
``hx_prior_t`` (see ``rotation.rst``). For a level of b = log2 P bits, the
label of index u is c = u xor (u >> 1), and its bit t (t = 0 the most
significant) is bit b − 1 − t of c. The level's penalty of symbol u is

    π(u) = min(2^24 − 1, Σ over t < b of w_t · [bit t of the label ≠ g_t])

so a bit whose label disagrees with the sign of its prior costs the prior's
magnitude. Zero weights give π = 0 for every symbol, and a bundle without the
option has zero weights everywhere. The engines do not rely on that. They take
π = 0 for a bundle whose ``prior`` bit is clear, whatever its weights, and
ignore the weights of bits t >= b and the entries of pass-through positions.

A child's PED is then min(2^24 − 1, parent PED + increment + π(u)), exact
before the saturation. It is called the full PED below where the difference
matters. Penalties are never negative, so a PED never falls along a path.

Saturation with priors
~~~~~~~~~~~~~~~~~~~~~~

The LLR generator turns a PED p into p·f/2^28 codes, f = ``inv_sigma2`` ·
``llr_scale`` (``llr.rst``), so the saturated PED 2^24 − 1 stands for f/16
codes of metric, which is 1024/σ² nats and 2048/σ² codes at the reset
``llr_scale``. Without priors only the channel distance can get there, at very
low SNR. A prior of a codes that a label contradicts adds a·2^28/f PED units,
so a candidate saturates once its channel metric and the priors it
contradicts reach f/16 codes together, and one prior saturates a child by
itself when a ≥ f/16. Penalties alone can never saturate a PED of a vector
whose B priors add up to less than f/16 codes. For 80 priors of 127 that
needs f above 162,560, which is 1/σ² above 4.96 at the reset scale (16 dB for
eight streams).

Once PEDs saturate, the tie rules of Survivors choose. A saturated contender
wins only when every contender is saturated, and then the lowest parent slot
wins and moves on to its next child. A level whose contenders are all
saturated therefore keeps the children of its lowest parent slot in rank
order, the down side first because the two side heads tie, and goes on to the
next slot only when those are used up. γ is then 0, so K_γ is
``k_gamma_low``. The survivors of one parent share every level above it, so a
list that saturated high in the tree holds one bit value at most positions.
Those LLRs are ±``llr_clip`` with the sign of the value in the list.

Where both bit values are in the list and both minima come from saturated
candidates, z of each is floor(((2^24 − 1)·f − W·sc)/2^24) (``llr.rst``), so
M1 − M0 depends only on the bias sums W0 and W1 of the two candidates. The
LLR then carries no channel information:

* L_APP is sc·(W0 − W1)/2^28 within one code, the difference of the two
  candidates' ‖s‖² in unit energy times the scale in codes a nat. Its
  magnitude is at most sc/16 times the spread of ‖s‖² over the vector's
  constellation, plus one code (46 codes at 8x8 1024-QAM and the reset
  scale), and its sign favours the bit value whose candidate has the larger
  energy;
* the extrinsic LLR is sat127 of the same difference less L_A, which is −L_A
  within that bound. The detector hands the decoder its own prior with the
  sign inverted.

Where only one minimum is saturated, the saturated metric is no more than the
exact one, so the LLR understates the evidence for the unsaturated value. The
hard decision is the candidate of least z in every case.

``make prior-saturation`` (``dv/scripts/prior_saturation.py``) counts this in
the model at fixed K = 10 and the reset scale, on the channels, symbols and
noise of the first of the eight chunks of ``make ber`` at each of its points
(2,000 vectors a point), and at lower SNR in steps of 2 dB down to −10 dB. It
runs three kinds of priors: those of ``make ber`` (mutual information 0.5),
and magnitude 127 with and against every bit sent.

===========  =====================  ======================  ===============================
shape        priors                 points of ``make ber``  vectors with a saturated
                                                            candidate, below them
===========  =====================  ======================  ===============================
8x8 16-QAM   mutual information     none of 26,000 vectors  0.2% at −8 dB, 4.4% at −10 dB
             0.5
8x8 16-QAM   127 with the bits      none                    0.05% at 2 dB, 98% at 0 dB
8x8 16-QAM   127 against the bits   none                    0.4% at 4 dB, 53% at 2 dB, all
                                                            from −2 dB down
4x4 256-QAM  mutual information     none of 34,000 vectors  1.0% at −10 dB only
             0.5
4x4 256-QAM  127 with the bits      none                    1.4% at 2 dB, 40% at 0 dB
4x4 256-QAM  127 against the bits   none                    3.0% at 4 dB, 53% at 2 dB, all
                                                            from −2 dB down
===========  =====================  ======================  ===============================

No LLR with both minima saturated was above 3 codes in abs(L_APP), or in
abs(LLR + L_A) for the extrinsic output, far inside the bound, because the
candidates of such a list differ only on the last levels. The top-level test
``prior_saturate`` drives this corner at 1x2 16-QAM, 4x4 256-QAM and 8x8
1024-QAM and compares it with the model (``verification.rst``).

First child
-----------

The first child of a parent is the nearest symbol, clipped to the PAM range,
with a tie on a midpoint going to the lower symbol:

    u0 = number of k in 0 .. P-2 with z > rr * (2k - P + 2)

and s0 = 2 u0 - (P-1), compared at full precision. With rr = 0 every
midpoint is 0, so u0 is P-1 for z > 0 and 0 otherwise.

Enumeration order
-----------------

Each parent lists its children in zigzag order. The first child comes first.
After that there are two sides, up (s0+2, s0+4, ... up to P-1) and down
(s0-2, s0-4, ... down to -(P-1)), each in that order. The next child is the
head of the side whose (full) PED is lower, and the down side on equal PEDs.
When a side is used up, the other one continues alone. The rank of a child is
its place in this list, starting from 0. The first child and the order along
each side depend on the channel distance alone, and the choice between the
two heads on the full PED.

While PEDs are below saturation, rr > 0 and the bundle has no priors, rank
order is the same as ordering by PED and then by lower symbol value. Among
saturated children of one parent it is not, and rank order applies.

Survivors
---------

Each parent slot (the index of the parent record in the bundle, 0 to
K_in − 1) holds one contender, its first child at the start. The minimum
finder picks K_out times. Each pick takes the contender of least (PED,
parent slot), which becomes the next survivor and leaves the engine in that
order, and the winning slot's contender moves on to its next child in
enumeration order (none when its children are used up).

Without priors the two sides of a parent are monotonic in PED, so the
survivors are the first K_out children of the level in the order of the key
(PED, parent slot, rank), and they leave in ascending PED. With priors a
parent's later child can cost less than the one that just won, so survivors
need not leave in ascending PED, and the K_out survivors are the least of
the children visited, not of all children. In both modes every survivor is
the least contender at its pick, K_out and the K + 3 timing below are the
same, and PEDs never fall along a path. With every weight zero the search is
that of a bundle without priors, bit for bit.

Residuals
---------

A live record leaving engine e with symbol value s carries, for every deeper
level l < j of its member (position e + j - l):

    res'[e + j - l] = sat20(res[e + j - l] - R(l,j) * s)

The product is exact and sat20 clips to -2^19 .. 2^19 - 1. Positions 0 to e
of ``res`` are zero, because no later engine reads them, and every other
position is copied from the parent record. The position of the member's next
level (e + 1) is the value that the enumerator carries, and the deeper ones
follow two cycles later (see Timing).

K control
---------

The K controller sets K_out, the number of survivors, once for every bundle
that an engine detects. Let C = K_in * P, the number of children.

===========  ========================================================
policy       requested K
===========  ========================================================
fixed        ``k_fixed``
channel      ``chan_k``
γ            max(2, K_γ)
min          min(``chan_k``, max(2, K_γ))
===========  ========================================================

K_γ is ``k_gamma_low`` when PED(second) <= PED(first) + LTV,
``k_gamma_mid`` when it is above that but at most PED(first) + HTV, and
``k_gamma_high`` otherwise. PED(first) and PED(second) are the PEDs of the
level's first two survivors, and the sums are exact in 25 bits. With priors
the second survivor's PED can be below the first's. γ = PED(second) −
PED(first) then counts as zero, which the comparisons above already give
(K_γ = ``k_gamma_low``). K_γ cannot go
below 2, because two survivors have left by the time it is known. A requested
K of 0 is taken as 1, and one above 16 as 16. Then K_out = min(requested K,
C). The cap is what stops a QPSK root from asking for ten children of a
single parent.

SIC applies when ``sic_en`` is set, K_in >= 2 and more than half of the
level's first children have the best first child's symbol (2 * count > K_in).
The best first child is the one first in (PED, parent slot), by full PED in
a bundle with priors. A member's first
engine has one parent, so SIC never applies there. Under SIC the survivors are
the K_in first children, K_out = K_in, and they still leave in key order. No
sibling is ever enumerated.

Records
-------

Records of one bundle leave an engine on consecutive cycles. An engine that
detects a bundle emits N = max(K_out, Q) records, where Q is the number of
passengers (below). Record index x = 0 .. N-1 is made of:

* the survivor part, when x < K_out: ``live`` set, ``ped`` the survivor's
  PED, ``path`` positions mL to e-1 and every position above e from the
  parent, ``path[e]`` the survivor's u, and ``res`` as in Residuals;
* the survivor part, when x >= K_out: ``live``, ``ped``, ``res`` and
  ``path`` positions mL upward all zero;
* the passenger part, when x < Q: ``pass_live``, ``pass_ped`` and ``path``
  positions below mL from passenger x;
* the passenger part, when x >= Q: all zero.

Inside a member, every incoming record is a passenger, passenger x being the
incoming record x, and the parents are the incoming records with ``live``
set, which are the first K_in of them.

A member's first engine restarts the search. Its single parent has PED 0 and
the ``res`` and ``path`` of incoming record 0, and K_in = 1. Every incoming
record x becomes passenger x. For m > 0 the previous member is folded into the
passengers: bit m-1 of ``pass_live`` takes the record's ``live`` and
``pass_ped[m-1]`` its ``ped``. For m = 0 the passenger fields are taken as
they arrive, and Q = 1 for the root record.

A pass-through engine sends every incoming record on in order, unchanged but
for ``res`` positions 0 to e, which are zero. N is the incoming count.

Out of the last engine, record x holds candidate x of every member: the last
member's candidate when ``live`` is set, and member m's when bit m of
``pass_live`` is set, with its PED in ``pass_ped[m]`` and its symbols in
``path[mL]`` to ``path[mL+L-1]``. ``leaf_first_o`` and ``leaf_last_o`` mark
the bundle's first and final records. The ``res`` field of a leaf record is
zero, because no later level needs it.

Statistics
----------

``stat_o`` is valid every cycle. ``nodes`` counts, over all engines, the
first children written into a parent bank and the siblings that a win
enumerates. A win enumerates a sibling when SIC does not apply and the winning
parent has a child left. ``decisions`` counts the K decisions made in the
cycle and ``k_sum`` adds their K_out. A decision is made at a bundle's second
win when the requested K depends on γ (the γ policy, and the min policy with
``chan_k`` above 2, both without SIC), and at its first win otherwise.
Pass-through engines make none.

The counts of a bundle reach ``stat_o`` as its engines decide, so they are
spread over the time from the root being taken to the final leaf record, and
are not added when the job is received. A CTRL.CNT_CLR written in that time
clears the decisions made before it and keeps those made after it.

Timing
------

Between engines, a record's ``res`` positions above e+1 arrive two cycles after
the rest of the record, which is when the receiving engine writes its parent
bank. Cycle counts below are from the cycle in which a record is at an
engine's input.

=========================================  ===============================
event                                      cycle
=========================================  ===============================
first-child slicer                         arrival
square                                     arrival + 1
add parent PED, load bank and comparators  arrival + 2
first win, last parent arrived at a        a + 3 at the earliest
record of a win at w leaves                w + 1
deeper residuals of that record            w + 3
root accepted at r, first survivor leaves  r + 5
=========================================  ===============================

At 8x8 this gives K + 3 cycles per level from one engine's first record to
the next engine's first record when no engine waits.

An engine has two parent banks. One loads a bundle while the other emits, so
at fixed K the engine takes a new bundle every N cycles with no gap. An
engine starts a bundle only when the bank that the bundle will load into at
the next engine is free by the time its first record is written there, three
cycles after the start. The next engine reports that time as a count of
cycles (0 to 7, where 7 also means unknown), and the engine starts when it is
3 or less. A bundle then leaves without a stall. The last engine starts a
bundle only in a cycle with ``leaf_room_i`` high. ``hx_tree`` registers the
root record before the first engine, so the root reaches that engine in the
cycle after it is accepted, as a record reaches any engine in the cycle after
the previous one started it. The root is therefore accepted when the first
engine's count is 3 or less. The count resets to 7, so the root port is closed
during reset and in the first cycle after it.

The count is formed one cycle before it is read, in ``hx_lvl_free``. It is 7
while the bank is loading, is full or emits a bundle whose K_out was not
registered a cycle earlier, the number of emission cycles left while it emits
a decided bundle, and 0 when the bank is idle. Because a record that the previous engine chooses
in the cycle the count is formed arrives before the count is read, each engine
tells the next one, a cycle ahead, that a record is coming. An engine starts a
bundle only after the final record of the one before, so the receiving engine
takes an announced record as the final record of its bundle and counts for the
other bank. A bundle of one record (every root, and any list cut to one
survivor) then moves the next bundle to the other bank before the count is
formed.

The announcement also carries the record's slot (``out_next_slot_o``), which
the previous engine holds with the bundle it emits. The receiving engine keeps
it in a register and reads the first-child slicer's slot parameters (the
multiples of rr, P and the member geometry) from that register in the arrival
cycle, so no path from an input port passes the slot table. This holds at a
bundle boundary too, where the first record of the next bundle, of another
slot, arrives in the cycle after the last record of the one before. ``hx_tree``
announces each root in the cycle it accepts it, with the slot from the root
port.

At 8x8 with fixed K = 10 the chain takes a root every 10 cycles and the first
leaf record leaves 200 cycles after its root is taken (5 + 15 x 13). With 4x4
bundles of two members it delivers two vectors every 10 cycles.

A slot's parameters are written into the slot table two cycles after its
BcRcol beat (the real column is formed in one cycle and the multiples of rr in
the next), so a root of the slot may be taken from the third cycle after the
slot's last broadcast beat. The first engine reads the table for a root in the
cycle after the root is taken, so the rule leaves a cycle to spare. The context
store pushes the job into its dispatch FIFO in the cycle before that beat
(the last beat carries the fraction bits that only the quality unit uses),
and rotation then takes the job, pops its first vector and forms the root
before offering it.
``hx_tree`` asserts the rule on every root it takes.

Engines
-------

The first-child pipeline slices every live parent in one cycle and, in
parallel, subtracts every odd multiple of rr, giving the distance to each of
the 32 points of the grid of odd values. The multiples of rr are kept per
slot. The slicer compares the residual with the 31 midpoints of that grid and
forces the midpoints below the constellation true and those above it false,
from the slot's P. The edge of the resulting thermometer code is then the
grid index of s0, already clamped to the constellation, as a one-hot vector.
That vector selects d(s0), d(s0 ± 2) and d(s0 ± 4) from the subtractor bank,
shifted by one grid point for each, and a distance beyond the grid is zero.
The existence of the four side symbols is read from the forced comparisons at
the constellation's first two and last two midpoints. Because the
constellation is centred on the grid, s0 (the grid index less 16 - P/2,
modulo P) takes only an inversion of bits and a mask, so no adder follows
the comparisons. ``hx_lvl_fc`` asserts that P is a PAM size of 2 to 32 and that
the grid index is one-hot for every parent. The next stage squares the five
distances in 16 bits, each with the rounding bias 2^7 added in the
multiplier. The third adds the parent PED and loads the slot's first child,
its two side heads and its row of the comparison matrix. The squares of
s0 ± 4 let the side that gives the lookahead contender step on in the same
cycle without a second addition of squares.

The parent's next-level residual (``in_res_i``) reaches the third stage late
in its cycle, so the square stage also registers the products R(j-1,j) · s of
the first child and of each of the four side symbols. The third stage then
forms each next-level residual of the slot's start values with one
subtraction from the parent's, as a carry select of two halves (the high half
is formed for both carries out of the low 12 bits). The values are those that
stepping by 2 R(j-1,j) from the first child gives.

The two side heads share the parent PED, so the third stage chooses the side
that gives the lookahead contender from their increments and not from their
PEDs, which keeps the PED adders off that choice. The up head is taken when it
exists and either

* the down head does not exist, or
* the up head's PED does not saturate (its distance is below 2^16 and its
  increment below 2^24 - 1 minus the parent PED), and the down head's distance
  has reached 2^16 or its increment is larger than the up head's.

This is the same choice as the comparison of PEDs in Enumeration order, and
``hx_lvl_fc`` asserts that the two agree.

Each slot holds a current contender and the next one, so one slot can win in
consecutive cycles. Each side holds its head's PED, symbol, next-level
residual and the exact square of its head's distance with its first
difference. Along a side the exact square follows

    D(s + 2g) = D(s) + F,   F(next) = F + 8 rr^2

in units of 2^-22, where g is +1 up and -1 down, and the first differences
start at D(s0+2) - D(s0) + 8 rr^2 and D(s0-2) - D(s0) + 8 rr^2. The
increment is taken from D by the rounding shift above, so it needs no
multiplier. A side whose D reaches 2^32 stays saturated, because abs(d) never
falls along a side. Each side also keeps its head's PED, which a step forms
from the slot's parent PED and the new square. The next-level residual steps
by -2 R(j-1,j) g, kept unsaturated in 25 bits and clipped when the record
leaves.

The minimum finder is a K x K matrix of registered comparisons. A slot wins
when it is below every other slot, and only the winner's row and column are
compared again, against its next contender. The survivor's deeper residuals
are read from the parent bank in the cycle after the win and updated by
shift-and-add in the two cycles that follow.

Engine 0 loads only the root record, the single parent of its bundle, so each
of its banks has one slot (``BankSlots`` in ``hx_lvl``) against 16 at every
other position. That slot wins without a comparison matrix, and the bank keeps
no first-child histogram, because SIC needs at least two parents. Its parent
and passenger arrays hold one word a bank for the same reason.

Each bank's contender and matrix registers, and the register that holds the
winning survivor, run on clocks that the K controller gates through the
clock-gate wrapper. A bank's clock runs only in cycles that load a parent into
it or take a survivor from it, so it stops when the engine is idle, during
pass-through bundles and once the bank's survivors have left. Every register
behind these gates also has a load enable of its own, which is high only in
cycles in which its gate is enabled (a load or a win of the bank, a win for
the survivor register), so the registers keep their values while
``test_en_i`` holds the gates open. The first-child pipeline, the parent and
passenger arrays, the residual update and the handshake counters stay on the
free-running clock.

Penalties in the engine
-----------------------

We add the penalties where they cost no stage. The table gives the cycle in
which each value is registered, counted from the arrival a of a bundle's first
record, the arrival p of each parent, or a win w.

==========================================  ======  ============================
value                                       cycle   formed from
==========================================  ======  ============================
level weights (``hx_lvl_prior``)            a       ``in_pri_i[Position]``
penalty table of the loading bank           a + 1   level weights
π of u0 - 3 to u0 + 3, beside the squares   p + 1   level weights, slicer's u0
first child and side heads, full PEDs       p + 2   one add of the parent PED
a side's next head and its ahead sum        w       table at the head's u ± 2
==========================================  ======  ============================

* On the arrival of a bundle's first record, the engine's own entry of
  ``in_pri_i`` is turned around for the level's bit count b, so that weight k
  belongs to bit k of the label counted from its least significant bit, and
  registered. A bundle without ``prior`` registers zero weights. The sums of
  weights 0 and 1 and of weights 2 and 3 are registered beside them, so that
  a table entry adds three terms, not five (full-size synthesis missed by
  86.5 ps on the five-term sum).
* In the cycle after, the registered weights fill the penalty table of the
  bank the bundle loads. It has 32 entries of 24 bits, each min(2^24 - 1, the
  sum of the weights of the disagreeing bits). The table is written then and not on
  arrival, because the bank may still emit its previous bundle in the arrival
  cycle and the one after, and it is first read for a win after its first
  load at a + 2. Each bank has its own table.
* The square stage forms π of the seven symbols u0 - 3 to u0 + 3 from the
  registered weights, beside the multipliers. It registers, for the first
  child and the four side symbols, the biased square plus π · 2^8, and for
  u0 ± 2 and u0 ± 3 the step 8 rr^2 plus π · 2^8. Because π has no bits
  below 2^8, the rounding shift of the first sum is the increment plus π.
  The third stage therefore keeps its one addition of the parent PED, and
  chooses the side that gives the lookahead contender from those sums as it
  did from the increments.
* Each side head keeps, beside its exact square D and its first difference
  F, the sum A = F + π(next) · 2^8 (``ahead``), where next is the symbol the
  side steps to. A step forms the new head's PED as the parent PED plus
  (D + A) >> 8, saturated, which is one addition after the one of D and A,
  as before. Its new A is F + 8 rr^2 + π · 2^8 of the symbol after that,
  read from the bank's table at the old head's u ± 2.

The table read and the A adder run beside the choice between the winner's two
heads, which compares their registered full PEDs as it did without priors, so
no adder follows that choice. A saturated D or F keeps A saturated, and a side
whose D is saturated keeps its PED at 2^24 - 1.

An engine passes on the entries of ``in_pri_i`` above its own position.
The priors between engines are valid with a bundle's first record only, the
record with ``out_first_o`` set, and every engine takes them in the cycle
that record arrives. The engine keeps the entries per bank from that
arrival, and ``out_pri_o`` shows the entries of the bank that is leaving,
with zeros at positions up to ``Position``. With every later record of the
bundle it shows the same bank, which the next bundle for that bank may
already have overwritten from the bundle's third record on, so no receiver
reads it there.

Three bundles can be alive in an engine at once, one leaving, one waiting in
the other bank, and one arriving for the bank that is still leaving, because
the arriving one's first record comes up to two cycles before that bank's
last record leaves. The stored entries of the leaving bank must therefore
last until its first record has left. They do, because the previous engine
starts a bundle toward a bank only when the count of ``hx_lvl_free`` is 3 or
less, and the count is 7 while the bank is full. The count for the leaving
bank can fall in the cycle s in which that bank starts emitting at the
earliest, and is read at s + 1, so the next bundle's first record arrives at
s + 2. The first record has left at s + 1, when the next engine stores the
entries. ``hx_tree`` takes a root on the same count, so engine 0 keeps the
rule too. ``hx_lvl_prior`` asserts that a bank is never written while its
entries wait for their first record (``a_store_kept``).

The cost at position 1 is about 7,900 registers: 3,500 for the passed
priors (two banks of 14 entries), 2,432 for the ``ahead`` sums of the 64
side heads, 1,536 for the two tables and 447 for the weights and the sums of
the square stage. The tables and the stored priors run on gated clocks that
tick only when they are written. Their registers also load only on their
gate's enable, so that a bank keeps its bundle's table and priors while
``test_en_i`` holds the gates open. Each table is split over eight clock gates
of four entries, and each stored entry of each bank has a gate of its own
(125 registers), so that no gate drives a branch of the clock tree far
deeper than the others. With one gate for each bank of stored priors, that
branch set the depth of the whole tree at position 1 (see the sign-off
notes).

Parent and passenger arrays
---------------------------

Each engine keeps its parents in one array and its passengers in another, both
behind the register-file wrapper (``hx_rf_1r1w``), with the two banks side by
side and the bank as the top address bit. At positions 1 to 15 a bank has 16
words, one for each record index, so the arrays have 32 words. An incoming
record is written at its record index in stage 2, into the passenger array
always and into the parent array when it is a parent or belongs to a
pass-through bundle.

Engine 0 takes only the root record, so each of its banks has one word
(``BankWords`` in ``hx_lvl``) and its arrays have two words, addressed by the
bank alone. Every record that engine 0 emits reads the bank's word, because
every survivor has the root as its parent, and records after the first carry
no passenger. ``hx_lvl`` asserts that engine 0 receives bundles of one record.

The two arrival stages carry the record without its residuals. The residual
of position e goes to the slicer on arrival, and the deeper ones arrive on
``in_res_i`` in stage 2.

Each word holds only the fields that its engine position reads, and the rest
reads as zero:

* The parent word at position e holds ``live``, ``ped``, the whole ``path``
  and the residuals of positions e+1 to 15, which is 405 - 20e bits. The
  residual of position e comes with the record itself, and no later engine
  reads those of earlier positions.
* The passenger word holds ``pass_live``, ``pass_ped`` and path positions 0 to
  e-1, which is 200 + 5e bits, because a passenger's path is read only below
  its member's first engine.

Under ``HX_ASAP7_MACROS`` the arrays of positions 1 to 15 map to
fakeregfile_32x46 macros, tiled across the width in 46-bit columns. The parent
arrays of positions 14 and 15 (32 x 125 and 32 x 105) are below the wrapper's
flop limit of 4,096 bits, so the engine sets the wrapper's ``ForceMacro`` to
keep them on macros, which take less area than flops. The arrays of engine 0
(2 x 405 and 2 x 200) stay in flops. A macro holds 32 words, so its parent
array would still take nine macros for two words.

========  ===========  ======  ==============  ======
position  parent bits  macros  passenger bits  macros
========  ===========  ======  ==============  ======
0         405          0       200             0
1         385          9       205             5
2         365          8       210             5
3         345          8       215             5
4         325          8       220             5
5         305          7       225             5
6         285          7       230             5
7         265          6       235             6
8         245          6       240             6
9         225          5       245             6
10        205          5       250             6
11        185          5       255             6
12        165          4       260             6
13        145          4       265             6
14        125          3       270             6
15        105          3       275             6
total                  88                      84
========  ===========  ======  ==============  ======

The sixteen engines hold 172 fakeregfile_32x46 macros. With a 425-bit parent
word at every position they held 249, of which ``make synth`` kept 197 on
release 1.0. Synthesis can remove only a macro none of whose bits is read,
and the sized words also pack the fields that are read into fewer macros.

The read data of these macros is defined only in the cycle after a read, and
never for a read of the word being written in the same cycle. The engine
keeps to both rules in either build:

* Every emission cycle reads the passenger array at the record index. The
  parent array is read at the winner's slot in a cycle with a win, and at the
  record index in every emission cycle of a pass-through bundle. Engine 0 reads
  its one word instead.
* The record is formed in the next cycle from that read alone. Parent fields
  are taken only for a live or pass-through record, and a passenger-only
  record has zeros there. The residual update takes the parent's residuals
  into its own register in that cycle, so no read data is held.
* A bank emits only from the cycle after its final record was written, and
  the previous engine starts a bundle toward it only once the count says its
  emission will have ended, so a bank is never written while it is read.

``hx_lvl`` asserts the first two rules (``a_parent_read_before_use``,
``a_pass_read_before_use``) and that a bank is never written while it emits,
and the wrapper asserts that no address is read and written in one cycle.
Between records, with ``out_valid_o`` low, the record ports carry undefined
data under the macro guard, and the flop build holds the last record there.
The next engine and the LLR generator read a record only with its valid.

Engine ports
------------

Engines connect by the ports below (``hx_lvl``, parameter ``Position``). The
types of the engine and its parts are in ``rtl/hx_lvl_pkg.sv``.

================  ====  ==========  ===========================================
port              dir   type        meaning
================  ====  ==========  ===========================================
in_valid_i        in    logic       a record from the previous engine
in_first_i        in    logic       first record of a bundle
in_last_i         in    logic       final record of a bundle
in_rec_i          in    hx_rec_t    the record; ``res[Position]`` is read
in_bnd_i          in    hx_bnd_t    bundle sideband
in_pri_i          in    hx_prior_t  converted priors of the bundle, valid with
                                    its first record; entry ``Position`` is
                                    read
in_res_i          in    hx_resv_t   ``res`` of the record two cycles earlier
in_next_valid_i   in    logic       a record arrives in the next cycle
in_next_slot_i    in    hx_slot_t   the slot of that record
in_free_o         out   hx_free_t   cycles until the next bundle's bank is
                                    free, 7 when unknown
out_*             out               the same signals toward the next engine;
                                    ``out_pri_o`` is valid with the first
                                    record and zero at positions up to
                                    ``Position``
out_free_i        in    hx_free_t   the next engine's count
stat_nodes_o      out   2 bits      child PEDs computed in the previous cycle
stat_decision_o   out   logic       a K decision in the previous cycle
stat_k_o          out   hx_cnt_t    its K_out
================  ====  ==========  ===========================================

Tree ports
----------

The engines register their statistics and the tree registers their sum, so
``stat_o`` reports the events of two cycles earlier.

=============  ====  ==========  ============================================
port           dir   type        meaning
=============  ====  ==========  ============================================
clk            in    logic
rst_ni         in    logic       asynchronous reset, active low
test_en_i      in    logic       clock-gate test enable, low in operation
bcast_i        in    hx_bcast_t  context broadcast
root_valid_i   in    logic       root record of a bundle
root_ready_o   out   logic
root_rec_i     in    hx_rec_t
root_bnd_i     in    hx_bnd_t
root_pri_i     in    hx_prior_t  converted priors, held with the root
leaf_valid_o   out   logic       record of the last engine
leaf_first_o   out   logic       first record of a bundle
leaf_last_o    out   logic       final record of a bundle
leaf_rec_o     out   hx_rec_t
leaf_bnd_o     out   hx_bnd_t
leaf_room_i    in    logic       a bundle may start
stat_o         out   hx_stat_t   nodes and K decisions of the cycle
=============  ====  ==========  ============================================

Verification
------------

The testbench in ``dv/unit/lvl`` (``make test-lvl``) runs the chain against
the model's ``tree`` function and a second reference, ``tree_ref.cpp``, written
from this document, which must agree with it. It also runs single engines at
positions 1, 6 and 15 against ``tree_ref``, with the producer following the
start rule and a random count from the next engine. Runs use random slots
(every stream count, modulation and K policy, K from 1 to 16, SIC on and off),
R with exact ties, a zero rr and full-scale values, noise that saturates PEDs,
part-filled bundles, a slot loaded again halfway through each run while
bundles of the other slots are in flight, and ``leaf_room_i`` low up to 70%
of cycles. Each run
prints how many SIC levels, γ levels, capped levels, tied survivors,
passenger-only records, pass-through levels, rr = 0 levels and saturated
survivors it saw, and fails when one of them is zero. Further runs reset the
chain and the engines in mid-traffic, check that nothing leaves during or
after the reset and go on with new slots from the first cycle after it, and
check the 200-cycle latency and the 10-cycle bundle interval at 8x8 and with
4x4 bundles at fixed K = 10. The chain runs add up ``stat_o`` over the run and
compare the sums with the totals of the model's ``TreeStats``, and the single
engines compare their statistics ports with ``tree_ref``. The engine at
position 15 also gets the SIC case of parents at PED 1.0 and 1.1 whose first
children come to 3.0 and 1.2, which must leave as 1.2 and then 3.0.

One more run of the chain and of each single engine (``+kclamp``) gives 60%
of the K fields of every slot a value of 0 or of 17 to 31, which the K
controller must take as 1 and 16. It fails unless bundles under the fixed or
channel policy without SIC asked for both. The front end rejects a set with
such a K field, so no top-level test reaches the clamp. A copy of the RTL
that clamps 0 to 2, and another that clamps large values to 15, pass the
random runs of the chain and of the engine at position 6 and fail this one.

Further runs hold ``test_en_i`` high from the first cycle (``+test_en``), so
every clock gate of the engines is open. Each single engine runs with priors
on every bundle, and the chain runs a random run and the 8x8 contract run
with priors on every bundle, and a reset run. They check the same records and
the same contract as the runs with ``test_en_i`` low. The engines assert on
the free-running clock that the tables, the stored priors and the survivor
register hold their values in every cycle in which their gate's enable is low,
so the check covers the runs with ``test_en_i`` high as well.

``make test-lvl-macro`` builds the same testbench under ``HX_ASAP7_MACROS``
with the macro models of ``dv/macros``, which return random bits for a read
that the macro leaves undefined. It runs the chain on seed 1, one reset run
and the 8x8 contract run, and the engine at position 6 on seed 1. ``make
test`` runs it beside ``test-lvl``.

A line-coverage build of the chain, run on the three random seeds, one reset
run and the 4x4 contract run, reached every line of the tree's RTL in at
least one engine. Counted per engine instance, 496 of 530 lines (93%) were
reached in every instance that has them. The rest are lines that some
positions never use (pass-through, member restart, bundles of more than one
record at the first engine) and the bank's idle branch, which its gated clock
never reaches.

The chain testbench was also built with the simulator, and its random run and
the 8x8 contract run pass there as well. With the priors, the simulator's
build of the chain passes the random run of seed 1, the K sweep and the 8x8
contract run with and without priors. The coverage build was made before the
priors were added and has not been repeated.

Half of the bundles of the random and reset runs carry priors. Their weights
are drawn in one of four ways per bundle: random (with signs that agree with
the symbol sent 70% of the time, at a random scale of up to 2^22), strong
(2^22 to 2^24 - 1, and 2^24 - 1 itself for 30% of the bits), zero, and
contradicting (2^16 to 2^23 against every bit of the symbol sent). Unused
weight entries carry random values, and 30% of the bundles without priors
bring random weights, which must be ignored. The chain compares every record
of a prior bundle with the model's prior-mode ``tree``, and checks that the
model agrees with the prior mode of ``tree_ref`` and with a prior reference in
``tb_lvl.cpp`` written from this document, and that it gives the search
without priors for zero weights. The single engines compare with the
reference in ``tb_lvl.cpp``, check that ``tree_ref`` agrees with it, and
check ``out_pri_o`` with the first record of every bundle. Their producer
drives ``in_pri_i`` with the bundle's priors only with its first record, and
with the complement of those in every other cycle. Each random run also prints how many prior levels, levels whose
survivors leave out of PED order, γ decisions with the second survivor below
the first, saturated penalties, side choices that a penalty turned, prior
levels under SIC and with a γ decision, zero-weight bundles and contradicting
bundles it saw, and fails when one of them is zero or when no prior level of
some stream count was seen. A further chain run gives every slot a fixed K
from 1 to 16 by its tag, with SIC off, 4 to 8 streams and priors on every
bundle, and fails unless prior levels kept every K_out from 1 to 16. The
contract runs carry no priors, and both are repeated with priors on every
bundle, which give the same 200-cycle latency, no gap and the same cycle
count.

The engines assert that survivors of bundles without priors leave in PED
order, that every survivor is the least contender of its pick (the lower slot
on equal PEDs) in both modes, that a PED never falls along a path, that live
records come first and number K_out, that a bundle has max(K_out, Q) records,
that emission never stops inside a bundle, that a bank is never written while
it is full or emitting, and that the first win comes three cycles after the
last parent when the engine and the next one are free. They also assert that every record was announced in the cycle before it
arrived, with its own slot. The tree asserts that a root is never taken for a
slot whose parameters are not ready (see Timing), which every unit and
top-level test checks.

Synthesis
---------

``make pnr-hx_lvl`` synthesizes one engine (position 0, the parameter's
default) under ``HX_ASAP7_MACROS`` at the slow corner with a 2,500 ps clock
and 1,000 ps of input and output delay on every port. On commit e16e230 it
gave 102,571 cells, of them 22,140 registers and 15 fakeregfile_32x46 macros,
and 15,883 µm² (1,236 µm² of it in the macros). It met the clock by an
estimate of the layout with 48 ps to spare, on a path from the bundle's slot
at the input through the slot table to the slicer. The layout of the same run
routed with no DRC and met hold at both corners, but missed setup at the slow
corner by 50.6 ps on that path, behind the hold buffers of the unit's inputs.
The sign-off notes give its figures. Full-size synthesis (``make synth``) of
release 1.0 estimated -15 ps on a path in engine 0 from ``u_fc.square_q`` to a
bank's ``down_q``, through the PED adders and the PED comparison that chose
the lookahead side.

The slicer now reads the slot table from the announced slot, and the lookahead
side is chosen from the increments (see Timing and Engines). ``make
paths-hx_lvl`` synthesizes the engine as ``make pnr-hx_lvl`` does and writes
the paths behind the estimate into ``build/paths/hx_lvl/``. The order in which
synthesis draws its cells moves the estimate's slack by some tens of
picoseconds from one build to another, so the table gives the default build
and two further draws (``PATHS_SEED`` 1 and 2) of each commit.

=======  =======  ======  =================  ==================================
commit   cells    µm²     slack (ps),        latest path of the default build
                          default, 1, 2
=======  =======  ======  =================  ==================================
845eddf  102,571  15,883  48, 44, 8          ``in_bnd_i`` to ``u_fc.near_q``
265331d  101,283  15,777  12, 47, 33         comparison matrix (``before_q``) to
                                             a side register (``up_q``)
a994c17  97,689   15,661  12, 26, 10         ``in_rec_i`` to ``u_fc.near_q``
b2d80a6  49,889   8,198   55, 3, 23          ``in_rec_i`` to ``u_fc.near_q``
8d18178  55,059   7,888   7, 16, 35          ``in_rec_i`` to ``u_fc.near_q``
=======  =======  ======  =================  ==================================

On 265331d no path from ``in_bnd_i`` is among the latest, and the latest path
from an input port runs from ``in_rec_i`` (the parent's level residual) to
``u_fc.near_q``, with 28.6 ps to spare in the default build and as the latest
path of all in the build of seed 2. The layout of e16e230 put about 230 ps of
hold buffers at that register's inputs for the short paths from ``in_rec_i``,
so a layout may still miss setup there.

On a994c17 the slicer clamps in its comparisons and selects the distances by
the one-hot grid index, so that path holds one subtractor of the bank and a
select of 32 behind the port. Synthesis keeps no margin of its own and spends
the time that this frees on smaller cells (3,500 to 3,900 fewer than on 610d90d,
whose builds of seeds 1 and 2 gave 101,234 and 101,107 cells). The estimate's
slack from ``in_rec_i`` to ``u_fc.near_q`` was therefore 12, 26 and 27 ps in
the three builds against 36 and 7 ps in seeds 1 and 2 of 610d90d, and the
path is still the latest of the default build.

The layout of fae2ba6, which holds both changes, meets setup at the slicer
register with 52.7 ps to spare from ``in_rec_i`` and 63.4 ps from
``in_bnd_i``. It misses setup by 23.9 ps on another input path, from
``in_res_i`` to a side register of a parent bank, behind 703 ps of hold
buffers (see the sign-off notes). Full-size synthesis of 6640b23 no longer
has an engine path as its latest, and misses the clock on a path of the
condition-number unit.

On b2d80a6 engine 0 has one slot a bank and synthesizes to 9,624 registers
(22,103 with 16 slots) and keeps its 14 fakeregfile_32x46 macros. Its latest
register-to-register path, from the output control register to the product
register of the residual update, has 61 ps to spare in the default build.
Position 1 is now the largest engine. Synthesized with the same settings and
``Position`` at 1, it gives 95,834 cells, of them 21,805 registers and 14
macros, and 15,404 µm² (position 2 gives 95,665 cells and 13 macros), so the
unit layout of position 0 no longer stands for the largest engine.

On 8d18178 the arrays of engine 0 hold two words each in flops. The engine
synthesizes to 11,439 registers and no macros, against 9,624 registers and
14 macros of 1,154 µm² on b2d80a6. The further 1,815 registers are the two
words and the read register of each array (605 bits a word for both arrays
together), and the area falls by 310 µm². The estimate's slack moves within
the spread between draws, and the builds of seeds 1 and 2 have the path from
``u_fc.square_q`` to a bank's ``down_q`` as their latest. With ``ForceMacro``
left set at position 0 the parent array took nine macros for its two words,
and the default build gave 10,224 registers and 8,021 µm². Synthesized for
area under the macro guard, positions 1 and 15 give the same netlist, byte for
byte, as on b2d80a6.

The macros' read data arrives about 170 ps later in the cycle than a flop's.
It feeds only the record ports, through one select, and the base register of
the residual update, so no stage behind the arrays was re-timed and the
engine keeps its cycle counts. An earlier synthesis of position 8 with both
arrays in flops gave 143,645 cells, of them 43,335 registers, and 21,720 µm²,
and met the clock with 46 ps to spare.

With the priors, position 1 was synthesized by ``make paths-hx_lvl
PNR_PARAMS=Position=1`` on the commit before them and on b9917ee, each in the
default build and the builds of seeds 1 and 2. Position 0 was not run.

=======  =======  =========  ======  =================  ===========================
commit   cells    registers  µm²     slack (ps),        latest path of the default
                                     default, 1, 2      build
=======  =======  =========  ======  =================  ===========================
17fd76d  97,182   21,810     15,517  3, 25, 11          ``in_rec_i`` to
                                                        ``u_fc.near_q``
b9917ee  128,916  31,398     20,722  23, 40, 49         ``in_rec_i`` to
                                                        ``u_fc.near_q``
=======  =======  =========  ======  =================  ===========================

The priors add 9,588 registers and 5,205 µm² (34%) at position 1, most of it
in the passed priors, the ``ahead`` sums and the tables (see Penalties in the
engine). The slicer path from ``in_rec_i`` stays the latest in all three
builds. Next come the new paths of the square stage, from ``u_fc.sym0_q`` and
the registered weights through the penalty sum to ``u_fc.total_q``, with 25,
53 and 54 ps to spare in the three builds, and the table's write from the
weights with 36 ps in the default build. No path into a bank's side registers
is among the eight latest paths of any of the three builds. With ideal clocks,
the latest path from the comparison matrix to a ``down_q`` or ``up_q``
register of the default build had -265 and -212 ps before the priors and -65
and -123 ps with them, and that from ``u_fc.square_q`` to a ``down_q``
register -66 and -8 ps. Those figures leave out the clock gates' delay, which
the estimate counts. No layout of the engine with priors was run.

Without the prior output register, and with the clock gates of the stored
priors and the tables split, positions 0 and 1 were synthesized by ``make
paths-hx_lvl PNR_PARAMS=Position=N`` on f6fe64b (before) and 9559601 (after),
each in the default build and the builds of seeds 1 and 2. The synthesis step
of ``make pnr-hx_lvl`` gave the same cell counts for the default builds.

========  =======  =======  =========  ======  =================  ========================
position  commit   cells    registers  µm²     slack (ps),        latest path of the
                                               default, 1, 2      default build
========  =======  =======  =========  ======  =================  ========================
1         f6fe64b  129,289  31,448     20,725  78, 57, 36         ``in_rec_i`` to
                                                                  ``u_fc.near_q``
1         9559601  125,383  29,699     20,185  52, 35, 25         ``in_rec_i`` to
                                                                  ``u_fc.near_q``
0         f6fe64b  76,335   19,177     11,728  29, 43, −20        ``u_fc.ped_f2_q`` to a
                                                                  bank's ``down_q``
0         9559601  73,093   17,303     11,142  20, 31, 15         ``in_rec_i`` to
                                                                  ``u_fc.near_q``
========  =======  =======  =========  ======  =================  ========================

The registers fall by 1,749 at position 1 and 1,874 at position 0, which is
the output register of 125 bits a passed entry less the bank select that
takes its place. Over the sixteen engines that is 125 · (15 − e) registers at
position e, 15,000 in all, less 15 selects. The cells fall by 3,906 and
3,242 and the area by 541 and 586 µm². None of the latest paths runs through
the priors. The slack at position 1 is lower in all three draws, by 11 to 26
ps, on the slicer path from ``in_rec_i`` and in the build of seed 2 on the
square stage's path from ``u_prior.level_q`` to ``u_fc.total_q``, neither of
which the change touches. The latest path to ``out_pri_o`` now starts at the
bank select and its fan-out of 1,750 selects, and reaches the port at 1,092
ps of the cycle in the default build at position 1, with 306 ps to spare.

The synthesized engine at position 1 has 47 clock gates: the two bank gates
of the K controller with 7,838 registers each, the gate of the winning
survivor with 54, sixteen table gates with 96 and 28 gates of stored priors
with 125. At position 0 the bank gates drive 463 registers each and there are
30 gates of stored priors. Before the change the stored priors had one gate
of 1,750 registers per bank at position 1 (1,875 at position 0), the output
register another, and each table one of 768.

With the products of the first child and its side symbols registered apart
(06b7529), positions 0 and 1 were synthesized by ``make paths-hx_lvl
PNR_PARAMS=Position=0`` and ``1`` on that commit and on f6fe64b before it,
each in the default build and the builds of seeds 1 and 2. Cells, registers,
area and the latest path are those of the default build.

========  =======  =======  =========  ======  ===============  ======================
position  commit   cells    registers  µm²     slack (ps),      latest path of the
                                               default, 1, 2    default build
========  =======  =======  =========  ======  ===============  ======================
0         f6fe64b  76,335   19,177     11,728  29, 43, -20      ``u_fc.ped_f2_q`` to a
                                                                bank's ``down_q``
0         06b7529  78,129   19,259     11,897  33, 9, 32        ``in_rec_i`` to
                                                                ``u_fc.near_q``
1         f6fe64b  129,289  31,448     20,725  78, 57, 36       ``in_rec_i`` to
                                                                ``u_fc.near_q``
1         06b7529  130,360  31,530     20,919  52, 31, 42       ``u_fc.sym0_q`` to
                                                                ``u_fc.total_q``
========  =======  =======  =========  ======  ===============  ======================

The build of seed 2 of f6fe64b at position 0 misses on the path from
``out_free_i`` to ``out_next_valid_o``. No path from ``in_res_i`` is among the
four latest from an input port in any of these builds. ``report_checks``
gives them, with ideal clocks, as follows (ps, default, 1, 2).

========  =======  =================  =================  ===================
position  commit   to a ``nxt_q``     to an ``up_q``     to a ``down_q``
========  =======  =================  =================  ===================
0         f6fe64b  145, 111, 104      131, 95, 72        128, 91, 84
0         06b7529  164, 153, 207      155, 87, 193       100, 123, 133
1         f6fe64b  177, 139, 180      101, 136, 147      147, 131, 148
1         06b7529  232, 207, 210      213, 155, 208      192, 233, 188
========  =======  =================  =================  ===================

The slicer is the same on both commits. The estimate's slack from
``in_rec_i`` to ``u_fc.near_q`` was 49, 49 and 24 ps at position 0 on
f6fe64b and 33, 9 and 32 ps on 06b7529, and 78, 57 and 38 ps at position 1
against 63, 31 and 42 ps. Synthesis spends the time that a change frees on
smaller cells, so the estimate of these paths follows the draw and the rest
of the engine rather than the logic on them.

With load enables on the registers behind the clock gates (663b82d), positions
0 and 1 were synthesized by ``make paths-hx_lvl PNR_PARAMS=Position=N`` on that
commit and on ad52d88 before it, each in the default build and the builds of
seeds 1 and 2. Cells, registers, area and the latest path are those of the
default build.

========  =======  =======  =========  ======  ===============  ======================
position  commit   cells    registers  µm²     slack (ps),      latest path of the
                                               default, 1, 2    default build
========  =======  =======  =========  ======  ===============  ======================
0         ad52d88  74,570   17,385     11,327  53, 22, 9        ``in_rec_i`` to
                                                                ``u_fc.near_q``
0         663b82d  83,937   17,385     12,057  7, 47, 8         ``in_rec_i`` to
                                                                ``u_fc.near_q``
1         ad52d88  125,579  29,781     20,266  56, 28, 31       ``in_rec_i`` to
                                                                ``u_fc.near_q``
1         663b82d  136,900  29,781     21,087  7, 21, 68        ``u_prior.level_q`` to
                                                                ``u_fc.total_q``
========  =======  =======  =========  ======  ===============  ======================

The enables put a select in front of each of the 5,340 gated registers at
position 0 and the 5,090 at position 1 (stored priors, tables and survivor
register). With their buffers they add 9,367 and 11,321 cells and 729 and
821 µm² (6% and 4%), and the register count stays the same. The slack moves
within the spread between draws, and none of the latest paths runs through
the changed registers. With ideal clocks, ``report_checks`` at position 1
gives the table write from ``u_prior.level_q`` 105 ps to spare against 130 ps
before, and the paths into the stored priors and the survivor register more
than 900 ps. No layout of 663b82d was run.
