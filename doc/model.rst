Reference model
===============

The block has one transaction-level, bit-exact C++ model in ``dv/model/``,
written from the documents in ``doc/`` and from ``rtl/hx_pkg.sv``. It is the
expected-value source for the top-level testbench and for the unit benches.
NumPy and SciPy scripts in ``dv/scripts/`` give the floating-point references
that the model itself is checked against.

Structure
---------

``hx_model.h`` declares one C++ struct for every packed struct of ``hx_pkg``,
the unit functions and the ``hx::Detector`` class. The sources are split by
unit:

==================  ===========================================================
file                contents
==================  ===========================================================
hx_pack.cpp         bit-field helpers, pack and unpack of every struct
hx_front.cpp        header rules, σ² clamp, set register layout
hx_detector.cpp     ``Detector``: APB registers, input parsing, job flow
hx_qr.cpp           ``qr()``, sorted MMSE QR of ``qr.rst``: the order from
                    the pivoted Cholesky, R and Q1^H from the Givens array
hx_cond.cpp         ``cond()``, κ, channel K and column scaling of ``cond.rst``
hx_ctx.cpp          ``slot_desc()`` and the context broadcast beats
hx_rot.cpp          ``rotate()``, root record and bundle sideband
hx_prior.cpp        conversion of a priori LLRs into PED units, their
                    permutation into engine positions and the penalties of
                    ``rotation.rst`` and ``tree.rst``
hx_tree.cpp         ``r_columns()`` and ``tree()`` of ``tree.rst``
hx_llr.cpp          ``llr()``, ``hard_decisions()`` and ``hard_dec()`` of
                    ``llr.rst``
hx_qual.cpp         R at 16 fraction bits, LOG2, SNR, error, job sums and the
                    report of ``quality.rst``
hx_out.cpp          m_axis vector packets, status beats and report beats
==================  ===========================================================

Packed structs
~~~~~~~~~~~~~~

Verilator gives a packed struct port of more than 64 bits as a little-endian
array of 32-bit words (``VlWide``), and a narrower one as a plain integer.
``pack()`` returns the words, first declared member most significant, and
``unpack()`` reads them back. ``to_u64()`` and ``from_u64()`` convert for
the narrow structs. Each struct is described once, field by field, and the
same description sizes, packs and unpacks it, so the three cannot drift
apart. Equality of two structs is equality of their packed words.

Unit functions
~~~~~~~~~~~~~~

The functions follow the unit boundaries of ``units.rst``, so a unit bench
can feed the model the same item it feeds the RTL:

.. code-block:: c++

    QrRes qr(const Channel&);
    Ctx cond(const QrRes&);
    SlotDesc slot_desc(const Ctx&);
    RColumns r_columns(const SlotDesc&, const RMat&);
    Record rotate(const Ctx&, const SlotDesc&, const std::vector<Vec>& members,
                  uint8_t slot, uint8_t first_index, bool job_end, Bundle&);
    std::vector<Record> tree(const SlotDesc&, const RColumns&, const Record& root,
                             const Bundle&, TreeStats* = nullptr, int search_k = 0);
    std::vector<LlrVec> llr(const SlotDesc&, const std::vector<Record>&, const Bundle&);

The quality report is split the same way as hx_qual, so a unit bench can
compare each step:

.. code-block:: c++

    HardDec hard_dec(const SlotDesc&, const std::vector<Record>&, const Bundle&);
    RqMat rq_matrix(const RMat&, const RMatFrac&);
    QualSlot qual_slot(const SlotDesc&, const RqMat&);
    MemberError member_error(const SlotDesc&, const RqMat&, const Record& root,
                             const HardDec&, int member);
    void qual_add_bundle(const SlotDesc&, const RqMat&, const Record& root,
                         const HardDec&, QualSums&);
    Report qual_report(const SlotDesc&, const QualSlot&, const QualSums&, uint8_t tag);
    OutBeat report_beat(const Report&, uint8_t tag);

``hard_dec()`` gives the path of each member's least-z candidate, the lower
record index winning a tie, as hx_llr hands it on. ``qual_slot()`` forms the
SNR codes by original stream and the EVM offset O_d by detection column.
``member_error()`` returns E, e and w of every detection row, from the root
record's residuals (ŷ). Every step uses 64-bit integers only. The LOG2 table
T is typed into ``hx_qual.cpp``. It was evaluated from its formula in double
precision, and no entry lies within 0.001 of a rounding boundary, so the
evaluation cannot change it. ``qual_test`` checks it against the formula.

``tree()`` returns the records out of the last engine in order, with the
passenger fields of every member. ``TreeStats`` adds up the visited nodes,
K decisions and chosen K as ``stat_o`` would over the bundle. For the tests
it also counts the survivors, those at 2^24 − 1, those that their penalty
took there, and the levels whose survivors were chosen among ties at
2^24 − 1. ``llr()`` takes an optional ``LlrStats``, which counts the members
with a saturated candidate and the positions with one or both minima
saturated (Saturation with priors in ``tree.rst``). ``Detector`` adds both up
over the jobs it detects (``tree_stats()``, ``llr_stats()``). No count
changes a result.

A priori LLRs
~~~~~~~~~~~~~

The prior option is split the same way as the units that carry it:

.. code-block:: c++

    PriorFactor prior_factor(uint32_t inv_sigma2, uint8_t llr_scale);
    uint32_t prior_weight(const PriorFactor&, int magnitude);
    Prior prior_levels(const SlotDesc&, const std::vector<Vec>& members);
    BundleLa bundle_la(const SlotDesc&, const std::vector<Vec>& members);
    uint32_t prior_penalty(const PriorLevel&, int bits, int u);
    int llr_bytes(const SlotDesc&);
    std::array<int, kMaxStreams> llr_offsets(const SlotDesc&);
    std::vector<Record> tree(const SlotDesc&, const RColumns&, const Record& root,
                             const Bundle&, const Prior&, TreeStats* = nullptr,
                             int search_k = 0);
    std::vector<LlrVec> llr(const SlotDesc&, const std::vector<Record>&, const Bundle&,
                            const BundleLa&, LlrStats* = nullptr);

``prior_factor()`` forms e, fn and r of the slot from f = ``inv_sigma2`` ·
``llr_scale``, with ``zero`` set for f = 0. The model takes r as the exact
floor of 2^31 / fn, which is what the seed table and Newton step of the
rotation unit must produce. ``prior_weight()`` converts one magnitude of 0 to
127 into PED units with the rounding and saturation of ``rotation.rst``.

``prior_levels()`` gives the ``hx_prior_t`` of a bundle from its members'
raw values (``Vec::la``, in output order), as rotation hands it to the tree.
Engine position e = mL + L − 1 − (2i + a) takes the weights and sign bits of
the b_i bits of axis a of detection column i, and every other field is zero.
``bundle_la()`` gives the raw values as the LLR generator's FIFO holds them,
member m's position k at index m·B + k. Both return zeros for a slot without
the prior option. ``llr_bytes()`` and ``llr_offsets()`` are B and off_i of
``llr.rst``.

``prior_penalty()`` is π(u) of ``tree.rst`` for one level. The prior-mode
``tree()`` adds π to every child PED of a bundle whose sideband has
``prior`` set and ignores the priors otherwise. The first child and each
side's order stay on the channel distance, the next child of a parent is the
side head of lower full PED, and the survivors are taken as the minimum
finder takes them, each pick the contender of least (PED, parent slot). The
K decision and SIC use the full PEDs of the first two survivors and of the
first children. With every weight zero the function returns the records and
statistics of the search without priors.

The four-argument ``llr()`` is the LLR generator of a slot with ``prior``
set. With ``extrinsic`` also set, a bit with both values in the list returns
D = M1 − M0 − 16·L_A rounded and saturated once, and a bit with one value
the clip value. Without ``extrinsic``, or for a slot without ``prior``, it
returns the a posteriori LLRs of the three-argument ``llr()``.

``search_k`` exists for the model checks only. When it is above zero, every
engine keeps that many survivors (at most ``kMaxSearchK`` = 256, and never
more than the children it has) in place of its K decision, and SIC is not
applied. This lets a 2x2 16-QAM search keep all 256 leaves, which the block
cannot do because its K is capped at 16. ``Detector`` always passes zero, so
the register path keeps the cap.

Detector
~~~~~~~~

``Detector`` takes completed APB accesses (``apb_write``, ``apb_read``,
returning prdata and pslverr) and accepted s_axis beats (``in_beat``, eight
words and TLAST), and queues the m_axis beats it expects. ``pop_out()``
marks the head beat accepted. For a status beat this releases the set
reference and updates the counters, the error log and the interrupt
sources, as the done pulse does. ``irq()`` gives the interrupt line.

A job whose set has the report option and whose status is OK, TRUNCATED or
OVERLONG gets its report beat right behind its status beat. STATUS counts
such a job in flight until its report beat is popped, while the set release,
counters, error log and DONE stay with the status beat. Report beats count
neither as vector packets nor as status beats. The sums cover the vectors the
job delivered, so a truncated job reports over those it received and an
overlong job over the declared count.

A job of a set with the prior option takes ⌈B/32⌉ prior beats after each
vector beat and keeps the bytes below B in ``Vec::la``, with −128 read as
−127. A TLAST on a vector beat or on a prior beat before the vector's last
one ends the job as TRUNCATED with ``Eoj::prior_cut`` set, which the status
beat carries in bit 13, and the vector is detected with the values that did
not arrive left at zero. The last prior beat is the end of the vector, so a
TLAST there or a beat after the declared count follows the rules of a
vector beat without priors.

A job is detected when its packet ends, with full bundles of B members and
the last bundle part-filled. The results of a vector do not depend on its
bundle, so the model does not copy the closing rule of ``rotation.rst``,
which depends on timing. Visited nodes, K decisions and the K sum are also
independent of bundling, but the model adds them when the job is detected.
The node and K counters are therefore compared only after traffic has
drained.

Events of one cycle meet in the order input beat, APB access, output beat.
That order gives every outcome of the requests-that-meet table in
``interface.rst`` except CNT_CLR against an increment, for which the bench
calls ``next_cycle()`` once a clock.

Command-line driver
~~~~~~~~~~~~~~~~~~~

``dv/model/test/hx_model_cli.cpp`` reads jobs as integers on stdin and prints
the QR result, κ, channel K and, for every vector, the hard decision and the
LLRs. The Python checks use it through ``dv/scripts/hx_cli.py``. A job line
that starts with ``wide W`` in place of ``job`` runs the tree with
``search_k`` = W. One that starts with ``qual`` sets the report option and
prints the same lines as ``job``, then ``report s0 .. s7 e0 .. e7``, the SNR
and EVM codes in decimal by original stream. The decision indices of the
vector lines are always those of ``hard_dec()``, so they are the decisions
that the EVM is taken on. ``hx_cli.parse()`` keeps the report line as
``report``, a pair of the SNR and EVM code lists.

``prior E`` in front of ``job``, ``wide W`` or ``qual`` sets the prior option,
and the extrinsic option when E is 1. The vectors are then followed by B
a priori LLR codes each, in output order, and −128 is read as −127 as the
front end reads it. The driver prints ``rtree`` after the context line, with
f and the tree's real R by real level, and after each vector line ``yhat``
(the rotated vector by real level), ``post`` (the a posteriori LLRs) and
``ext`` (the extrinsic LLRs), both from the same tree search. The vector line
carries the LLRs that the options select. ``hx_cli.job_text()`` takes the
priors as ``la`` with ``extrinsic``, and ``hx_cli.parse()`` keeps the new
lines as ``f``, ``rr``, ``yhat``, ``post`` and ``ext``.

``stats`` in front of all of these adds a ``stats`` line after the job's
last line, with the job's saturation counts of ``TreeStats`` and
``LlrStats``. ``make prior-saturation`` reads it.

Called as ``hx_model_cli case FILE``, it replays a case file through
``Detector`` and prints the expected m_axis beats, described below.

Directed case files
-------------------

``dv/tests/cases/`` holds stimulus files for the top-level testbench. They are
written by ``gen_cases.py`` in the same folder, and each says so in its first
line. Run ``python3 dv/tests/cases/gen_cases.py`` to rewrite them. A case file
is plain text with one APB write or one s_axis beat a line, in hex. Lines that
start with ``#`` are comments.

==========================  ======================================================
line                        meaning
==========================  ======================================================
``W aaa dddddddd``          APB write of pwdata ``d`` to paddr ``a``, pstrb 4'b1111
``I l <64 hex digits>``     s_axis beat, TLAST = ``l``, tdata most significant
                            digit first
==========================  ======================================================

Lines are applied in file order. The files write and commit every set they use
before the first beat, so the expected output does not depend on when the
beats are accepted. The testbench can drive the beats back to back or with
gaps and backpressure.

The driver prints one line for every context formed and every m_axis beat, in
the order the model produces them.

==========================================  =====================================
line                                        meaning
==========================================  =====================================
``K kkkk c s``                              context of a detected job, before its
                                            beats: κ code, channel K, singular
                                            flag
``O l uuuu kkkk <32 hex digits>``           m_axis beat: TLAST, tuser, tkeep,
                                            tdata most significant digit first
==========================================  =====================================

``make model-cases`` writes the output of every case file to
``build/model/cases/<case>.out``.

=========================  ==========================================================
case                       stimulus
=========================  ==========================================================
bias_1x1_16qam             1x1 16-QAM, h = 1, σ² = 0.1, vectors (2.1 + 1.0j)/√10 and
                           (−2.1 − 2.1j)/√10
pass_through_8x8_6x8       one 8x8 16-QAM vector, then one 6x8 16-QAM vector, fixed
                           K = 10, so the six-stream bundle passes engines 12 to 15
                           behind the 8x8 bundle
kappa_zero_column          8x8 QPSK, seven orthogonal columns of energy 8 (Hadamard
                           columns) and one zero column, σ² = 1, channel K policy,
                           four vectors
backlog_1x2_then_8x8       eight jobs of 64 1x2 1024-QAM vectors, then an 8x8 16-QAM
                           job of 16 vectors, fixed K = 10
backlog_full_1x2_then_8x8  the same with 48 jobs of 1x2 vectors, so the raw vector
                           buffer fills before the 8x8 header when the beats are
                           driven back to back
=========================  ==========================================================

``gen_cases.py --check`` runs inside ``make model-check``. It regenerates each
file and compares it with the committed one, replays it through the driver,
and checks that every job ends with an OK status beat after all its vectors.
It also checks the two expectations that the model alone can settle:

* In bias_1x1_16qam the LLR signs, in the order I sign, I amplitude, Q sign,
  Q amplitude, are − + − − for the first vector and + + + + for the second.
  The amplitude bit of the outer levels is 0, so a positive amplitude LLR
  favours the outer level. On the I axis of the first vector the regularised
  metric without the correction is 0.131 at the inner level and 0.171 at the
  outer one, so the case fails if the correction is missing.
* In kappa_zero_column the job's context has κ = 16'hFFFF, the singular flag
  set and channel K equal to K_high (12).

Checks
------

``make model-check`` is part of the default test run and takes about half a
minute from a clean build. Every step runs, and the target fails if any step fails.

========================  ======================================================
step                      what it checks
========================  ======================================================
pack_selftest             pack and unpack round trips of every struct and its
                          width against ``$bits``
pack_probe                the packed words driven into a Verilator module that
                          reads named fields of every ``hx_pkg`` struct
detector_test             reset values, register access rules, staging and
                          commit, refusal, every status code and its
                          precedence, truncated and overlong jobs, counters,
                          CNT_CLR, error log and interrupts, CTRL.IN_EN,
                          output packing, noise-free detection at every stream
                          count and modulation, and the prior input rules
                          below
qual_test                 the extra fraction bits of R against the scaling
                          product, the broadcast's eighteenth beat,
                          ``hard_dec()`` against ``hard_decisions()``, SHAPE
                          bit 17, LOG2 at hand-worked points and its table,
                          the hand-worked 1x1 16-QAM case of ``quality.rst``
                          (least-z decision (+3, +1) where record 0 is
                          (+1, +1)), D ≤ 0 and saturated codes, zero codes of
                          streams at and above n, a noiseless vector, the
                          codes against double precision from the same
                          integers on 600 random jobs, and the report beat,
                          STATUS and counters in ``Detector``
tree_test                 bundles against single vectors, K cap, SIC lists,
                          PED saturation, zero columns, LLR signs against the
                          hard decision, ascending PEDs out of the tree,
                          hand-computed distances and first children, a hard
                          decision between two negative metrics, every leaf
                          of 2x2 16-QAM kept at ``search_k`` = 256
prior_test                conversion, penalties, prior-mode search and
                          extrinsic LLRs, as listed below
tree_ref_check            the prior-mode ``tree()`` against the second tree
                          reference of ``dv/unit/lvl``, as listed below
model_check.py            the double-precision K-best at full K against
                          exhaustive ML, model decisions at full K (through
                          ``search_k``) against exhaustive ML on 2x2 QPSK and
                          16-QAM, QR order and accuracy against
                          double-precision sorted MMSE QR on Rayleigh and
                          Kronecker-correlated channels, κ on 1,000 8x8
                          channels
prior_check.py            prior jobs at full K against exhaustive max-log,
                          and all-zero priors with either output against
                          the same jobs without the prior option (below)
gen_cases.py --check      the directed case files, as described above
========================  ======================================================

The prior option is checked in three programs.

* ``prior_test`` checks ``prior_factor()`` at f = 0 (from either operand),
  f = 1, f = 2^12, f = 2^24 and f = 2^32 − 1, and at both ends and 40 random
  points of every octave e = 0 to 31, with r·fn ≤ 2^31 < (r + 1)·fn. For
  every magnitude of every such f the weight must lie within half a PED unit
  plus 2^−14 of a·2^28/f, compared exactly in integers, and a saturated
  weight must have an exact value that reaches 2^24 − 1 within that bound.
  It checks penalties by hand and against a direct count of disagreeing
  label bits, and the permutation of a two-stream slot with a swapped
  permutation and mixed modulations.
* ``prior_test`` also runs the search. 6,144 random prior bundles (every
  stream count, equal and mixed modulations, the four K policies, SIC on and
  off, K from 1 to 16) with zero weights must give the records and
  statistics of the same bundles without priors. On 4,000 bundles with
  random weights, each leaf's PED is recomputed level by level from the
  root and must never fall and must end at the record's PED. On 3,000
  one-stream bundles at fixed K, where the parents of the second engine are
  known, each survivor must be the least contender at its pick. Two cases
  are worked by hand. In the first, a second survivor below the first gives
  K_γ = ``k_gamma_low`` with LTV = HTV = 0. In the second, SIC decided on
  full PEDs does not apply where channel PEDs alone would apply it.
* ``prior_test`` checks the extrinsic output on hand-built lists. These
  cover both values, bit 0 only and bit 1 only, channel evidence of +90
  codes with L_A = +100 (output +90, not 27), single saturation at both
  ends, and rounding at every half code. On 500 random bundles, a zero L_A
  must return L_APP, extrinsic and a posteriori values must differ by L_A
  within one code, and L_APP must agree in sign with the hard decision.
* ``detector_test`` sends prior jobs of 8 x 1024-QAM (three prior beats),
  2 x QPSK (one) and a mixed four-stream shape of B = 34 (two) with TLAST on
  every vector and prior beat of three vectors, and one and three beats
  after the last prior beat. It checks the status code, bit 13, the
  delivered count and that a cut vector equals the same vector sent with
  the missing priors zero. Jobs with every prior zero must leave the beats
  of the same job without the option, with and without the extrinsic option
  (288 jobs over every stream count, modulation, K policy and SIC setting).
  −128 must act as −127, and non-zero bytes at and beyond B must change
  nothing.
* ``tree_ref_check`` runs the model's prior-mode ``tree()`` and
  ``lvlref::tree()`` on 6,144 random prior bundles and about 3,000 more with
  zero weights or with the option off in the sideband, and compares the
  records, nodes, decisions and K sum. It runs the reference engine by
  engine on one bundle in eight and checks that no live record falls below
  its parent's PED. It fails if any of SIC, γ, capped, tied, falling,
  penalized, rr = 0 or saturated cases did not occur. ``make
  build/model/tree_ref_check`` builds it alone.

``make model-check-k16`` runs ``model_check.py --only ml-k16`` on its own. It
sends the same 2x2 QPSK and 16-QAM inputs as the full-K check through the
block's own K decision at fixed K = 16, under the same pass rule. It is a
separate target because 16 survivors cannot hold all 256 leaves of 2x2
16-QAM, so its misses belong to the search that the block implements. Both
targets are in the unit test list of ``make test``.

The reference check and both ML comparisons draw their inputs from one
generator in a fixed order, so the inputs depend only on the seed
(``--seed``, default 2026) and not on which checks run. The QR and κ checks
each have a generator of their own.

An ML decision counts as equal when the model picks the ML symbol vector, or
one whose ML metric ‖y − Hs‖² exceeds the minimum by at most 0.25σ². The
LLR metric resolves σ²/32 at the reset LLR scale, and the tree rounds each
PED increment to 2^-14, so exact ties below that cannot be resolved. For a
decision beyond the tolerance the check also reports whether the
double-precision K-best at the same K made it, which marks a miss of the
search and not of the arithmetic.

``make prior-check`` runs ``prior_check.py`` whole. On 2x2 QPSK and 1x2
16-QAM at ``search_k`` = 16, where the list holds all 16 candidates, it sends
prior jobs at every even SNR from 0 to 20 dB, twelve channels of 16 vectors
for each of two kinds of priors: random codes over the whole input range,
and strong codes of magnitude 112 to 128 with a random sign. Every second job
has the extrinsic option. The L_APP and extrinsic LLRs of every vector must
lie within the bound of the LLR chapter (Accuracy with priors) of an exact
max-log computation over all candidates, evaluated with that vector's f and
priors. The exact metric is taken from the model's own rotated vector and
real R, so QR and rotation rounding are not compared. The check also fails
when a candidate comes within 1/16 of PED or metric saturation, where the
bound does not hold, when the vector line does not carry the LLRs that the
extrinsic option selects, or when a hard decision is not least in the exact
metric within the same bound. Last, jobs whose priors are all zero, with
either option, must give the LLRs and decisions of the same jobs without the
prior option at fixed K = 10. Each part has a generator of its own, on the
seed 2026 by default. ``make model-check`` runs the same script whole, in
about four seconds.

We hold R to 2^-9 and HP − Q1 R to 2^-8, the limits of ``qr.rst``, and
Q1^H to 2^-11, tighter than its 2^-10. Only channels where no two pivot
candidates lie within 2% of each other are compared.

``make kappa`` runs the κ estimate over 10,000 random 8x8 Rayleigh channels
against the SVD value. ``make ber`` measures uncoded BER of the fixed-point
model and of a double-precision K-best with the same K over Rayleigh channels,
1,000 channels of 16 vectors at each SNR point, in about three minutes. The double-precision
detector uses the same sorted MMSE QR, exact K-best with the same tie rule,
and the same bias correction over the final list. At full K it equals
exhaustive ML. SNR is n/σ² with unit-energy symbols.

``make ber`` then gives the iterative gain on the same channels, symbols and
noise. Each transmitted bit gets an a priori LLR from the consistent Gaussian
model, mean +μ for bit 0 and −μ for bit 1 with variance 2μ, in nats, where
μ = σ_A²/2 and J(σ_A) = 0.5 (σ_A = 2.04, μ = 2.09). The LLRs are converted to
codes at the reset LLR scale of 2.0 codes a nat, rounded and saturated to
±127, and drawn from a generator of their own, so the figures without priors
do not change. The model runs the jobs with the prior option at fixed K = 10,
and the double-precision search of ``hx_float.kbest_prior()`` runs the tree's
prior-mode rules on the same priors: the first child is the nearest symbol,
each side is visited outward, the next child is the side head of lesser
metric, and K times the least contender survives. Its metric is
‖ŷ − Rs‖²/σ² from the double-precision sorted MMSE QR plus, for every bit
whose label disagrees with the sign of its prior, the prior's magnitude in
nats. The decision is the least metric less the MMSE bias. With zero priors
it made the decisions of the exact K-best on the 1,920 vectors of 8x8 16-QAM
and 4x4 256-QAM on which we compared them. The prior BER must cross 10^-2 at
a lower SNR than the model without priors, and within 0.5 dB of the
double-precision search. With two workers (``BER_WORKERS=2``) the whole run
took 7 minutes, and 13 on a busier machine. ``--no-prior`` leaves the prior
figures out.

Measured results
----------------

============================================  ===============  ==============  ===============
figure                                        target           measured        make target
============================================  ===============  ==============  ===============
κ within a factor of two of SVD, 10,000 8x8   95%              99.76%          ``kappa``
κ, 1,000 8x8 correlated (ρ = 0.7)             (none)           98.8%           ``kappa``
2x2 QPSK full K (16) against ML, 3,200        equal            0 beyond        ``model-check``
vectors                                                        0.25σ², 1 near
                                                               tie
2x2 16-QAM full K (256) against ML, 3,200     equal            0 beyond        ``model-check``
vectors                                                        0.25σ², worst
                                                               0.021σ², 10
                                                               near ties
2x2 QPSK fixed K = 16 against ML, same        equal            0 beyond        ``model-check-k16``
inputs                                                         0.25σ², 1 near
                                                               tie
2x2 16-QAM fixed K = 16 against ML, same      equal            1 beyond        ``model-check-k16``
inputs                                                         0.25σ², worst
                                                               0.29σ², 14
                                                               near ties
QR R, worst error against floating point      2^-9             3.7e-4          ``model-check``
QR Q1^H, worst error against floating point   2^-11            1.4e-4          ``model-check``
QR, worst entry of HP − Q1 R                  2^-8             5.7e-4          ``model-check``
8x8 16-QAM, K = 10, gap at BER 10^-2          0.5 dB           0.00 dB         ``ber``
4x4 256-QAM, K = 10, gap at BER 10^-2         0.5 dB           0.03 dB         ``ber``
8x8 16-QAM, K = 10, I_A = 0.5, gain at BER    above 0          2.50 dB         ``ber``
10^-2 over no priors                                           (15.15 dB)
8x8 16-QAM, K = 10, I_A = 0.5, gap to double  0.5 dB           0.00 dB         ``ber``
precision at BER 10^-2
4x4 256-QAM, K = 10, I_A = 0.5, gain at BER   above 0          4.25 dB         ``ber``
10^-2 over no priors                                           (27.87 dB)
4x4 256-QAM, K = 10, I_A = 0.5, gap to        0.5 dB           0.03 dB         ``ber``
double precision at BER 10^-2
prior jobs at full K against exhaustive       bound of the     0.564 codes,    ``prior-check``,
max-log, 2x2 QPSK and 1x2 16-QAM, 0 to 20     LLR chapter,     least margin    ``model-check``
dB, 8,448 vectors                             at most 1 code   0.023 codes
all-zero priors against no prior option,      equal            equal           ``prior-check``,
384 vectors each output                                                        ``model-check``
noise-free vectors, every shape, 300          all correct      all correct     ``model-check``
============================================  ===============  ==============  ===============

Failing check
-------------

``make model-check-k16`` fails. At fixed K = 16 the 2x2 16-QAM comparison with
exhaustive ML misses on one vector of 3,200, whose decision is 0.29σ² above
the ML metric. The double-precision K-best at K = 16 makes the same decision
on the same quantized input, and at full K the model stays within 0.021σ² of
the ML metric on every input, so the miss belongs to the K = 16 search and not
to the fixed-point arithmetic. The check stays as it is and fails. With
``--seed`` 1, 2 and 3 the same check passes, with a worst decision 0.13σ²
above the ML metric, and the full-K check passes within 0.033σ².

Open points
-----------

These are places where the documents leave a choice, with the choice the
model makes.

* STATUS counts a job in flight from its header, rejected or not, until its
  status beat is accepted, or its report beat for a job that takes a report.
  BUSY is set while a job is in flight or a packet has started.
* The BcRfrac beat carries index 0.
* T[127] is 1021, the value of its formula in ``quality.rst``.
* The detection slot in ``hx_bnd_t`` is taken in turn over accepted jobs,
  modulo 8. It changes no output.
* The extrinsic LLR is rounded half away from zero, as L_APP is. For
  D = M1 − M0 − 16·L_A it is min(127, (D + 8) >> 4) for D ≥ 0 and
  −min(127, (−D + 8) >> 4) for D < 0. The arithmetic shift of (D + 8) would
  round half upward and give 0 where L_APP gives −1 (D = −8 with L_A = 0),
  so a job with all priors zero would not leave the beats of the same job
  without the option.
* r is 2^15 when fn = 0xFFFF (f = 2^32 − 1, or 65,535 from
  ``inv_sigma2`` = 257 and ``llr_scale`` = 255), so its range is
  2^15 ≤ r ≤ 2^16.
* The hard decision of a prior job, and so the EVM of its report, is the
  candidate of least z, whose z includes the penalties. With the extrinsic
  option the LLR signs need not encode it.
