LLR generator and output formatter
==================================

hx_llr turns the last engine's candidate lists into one vector of 8-bit
max-log LLRs per bundle member, and hands every member's hard decision to
the quality unit. For a job with a priori LLRs it returns a posteriori or
extrinsic LLRs. hx_out packs the vectors into m_axis packets, adds one
status beat per job, the quality report beat of a report job, and reports
finished jobs. The arithmetic and the ordering rules below are exact to the
bit and the cycle where a cycle is given.

Design
------

hx_llr works on the records as they arrive, one a cycle, and never stores a
list. The leaf record and its sideband are registered at the input with no
logic in front, because the last engine drives them from its output register
across the whole tree. The slot's entry (see Slot fields) is read in the same
cycle and registered beside them. Four pipeline stages follow:

#. symbol decode: the bit labels of every candidate in the record, placed in
   output order, the per-member bias sum W and the products PED·f;
#. metric: the scaled, bias-corrected metric z of every member's candidate;
#. minima: for every output bit, the running minimum of z over the
   candidates whose bit is 0 and over those whose bit is 1;
#. LLR: the difference of the two minima, rounded and saturated, or the clip
   value, written into one of two bundle buffers. For a bundle with the
   extrinsic option the same stage subtracts the bundle's a priori LLRs
   (hx_llr_extrinsic).

The minima registers are indexed by output position, 80 of them, so the
permutation is undone on single label bits in stage 1 and never on LLR bytes.
Stage 3 starts a new list on a bundle's first record, so bundles can follow
each other with no gap. The bundle buffers, the emitter that reads them in
order and offers one vector a cycle, and the room offered to the last engine
are kept in hx_llr_emit. Beside stage 3, hx_llr_hard keeps the path of every
member's best candidate so far and hands the bundle's hard decisions on when
the final record has passed. The a priori LLRs of prior bundles wait in the
L_A FIFO (hx_llr_prior) from the root handshake until stage 4 uses them.

hx_out holds the vectors in a FIFO of four entries (``VecDepth``). The head
vector is sent straight from the FIFO, 16 LLRs a beat, and popped when its
last beat is loaded into the output register. Status beats come from the
end-of-job queue of the front end and report beats from the report queue of
the quality unit. Every m_axis output is a register.

Ports
-----

hx_llr:

============  ===  =============  ================================================
port          dir  type           meaning
============  ===  =============  ================================================
clk           in   logic
rst_ni        in   logic          asynchronous reset, active low
bcast_i       in   hx_bcast_t     context broadcast, BcDesc beats are used
leaf_valid_i  in   logic          a record of the last engine
leaf_first_i  in   logic          first record of a bundle
leaf_last_i   in   logic          final record of a bundle
leaf_rec_i    in   hx_rec_t
leaf_bnd_i    in   hx_bnd_t       bundle sideband, constant across the bundle
leaf_room_o   out  logic          a bundle may start in the next cycle
llr_valid_o   out  logic          an LLR vector is offered
llr_ready_i   in   logic          the vector is taken when both are high
llr_o         out  hx_llr_vec_t
out_room_i    in   logic          hx_out can take a vector
hard_valid_o  out  logic          a finished bundle's hard decisions, one cycle
hard_o        out  hx_hard_t
qual_room_i   in   logic          hx_qual can take one more report bundle
la_push_i     in   logic          the tree takes the root of a prior bundle
la_i          in   hx_la_t        that bundle's raw a priori LLRs
la_room_o     out  logic          the L_A FIFO has a free entry
============  ===  =============  ================================================

hx_out:

==============  ===  =============  ===============================================
port            dir  type           meaning
==============  ===  =============  ===============================================
clk             in   logic
rst_ni          in   logic          asynchronous reset, active low
eoj_valid_i     in   logic          head of the end-of-job queue
eoj_ready_o     out  logic          the record is popped when both are high
eoj_i           in   hx_eoj_t
llr_valid_i     in   logic
llr_ready_o     out  logic
llr_i           in   hx_llr_vec_t
out_room_o      out  logic          the vector FIFO is not full
m_axis_*        out                 see ``interface.rst``
done_o          out  hx_done_t      status beat accepted this cycle
vec_evt_o       out  logic          last beat of a vector packet accepted
report_valid_i  in   logic          head of the report queue
report_ready_o  out  logic          the report is popped when both are high
report_i        in   hx_report_t
report_evt_o    out  logic          report beat accepted this cycle
==============  ===  =============  ===============================================

While rst_ni is low, and in the first cycle after it rises, leaf_room_o,
la_room_o, hard_valid_o, llr_valid_o, llr_ready_o, eoj_ready_o,
report_ready_o and m_axis_tvalid are low.

Slot fields
-----------

On every ``bcast_i`` beat with ``valid`` set and kind BcDesc, hx_llr takes
the hx_slot_desc_t in the low bits of the payload and keeps, for the beat's
slot, n = ``streams``, ``mod_det``, ``perm``, ``inv_sigma2``, ``llr_scale``,
``llr_clip``, ``report``, ``prior`` and ``extrinsic``. Other beats are ignored. The derived fields
below are ready two cycles after the BcDesc beat, so a bundle of the slot
must not reach hx_llr earlier than that (the broadcast's other 17 beats give
far more).

With b_i = ``mod_det[i]`` + 1 the bits per axis of detection column i, for
i < n:

==========  ========================================================  =======
field       value                                                     width
==========  ========================================================  =======
f           ``inv_sigma2`` · ``llr_scale``                             32
B           Σ over i < n of 2·b_i, the LLRs per vector                 7
off_i       Σ over i' < n with perm[i'] < perm[i] of 2·b_i'            7
==========  ========================================================  =======

σ² itself is not used. The bias σ²·‖s‖² of the regularised metric, divided
by σ² for the LLR, is ‖s‖², so the correction is made directly in LLR units
(see Metric).

Candidates
----------

A bundle holds M = ``leaf_bnd_i.members`` vectors and arrives as records
x = 0 .. N−1 on consecutive cycles, with ``leaf_first_i`` on record 0 and
``leaf_last_i`` on record N−1. N = 1 is allowed. Let L = 2n. In record x,
member m has a candidate when ``live`` is set for m = M−1, and when bit m of
``pass_live`` is set for m < M−1. Its PED p is ``ped`` for m = M−1 and
``pass_ped[m]`` otherwise.

The PAM index of the candidate of member m on axis a (0 for I, 1 for Q) of
detection column i is u = ``path[e]`` with e = mL + L − 1 − (2i + a). The
axis has P = 2^b_i levels, and the odd-integer symbol is s = 2u − (P − 1).
The tree never sends an index at or above P. hx_llr takes u modulo P (its
low b_i bits) for both the metric and the label.

Metric
------

Every candidate gets one metric z, in units of 1/16 LLR code. With the slot's
``llr_scale`` code sc:

.. code-block:: text

    w(mod, u) = s² · E[mod]            E = 8388608, 1677722, 399458, 98690, 24600
    W         = Σ over i < n, a in {0, 1} of w(mod_det[i], u(i, a))
    z         = min(2^20 − 1, floor((p · f − W · sc) / 2^24))

E[mod] is round(2^24 / Es) for Es = 2, 10, 42, 170, 682 (QPSK to 1024-QAM),
so W/2^24 is ‖s_unit‖² and W·sc/2^28 is the bias in LLR codes. p·f/2^28 is
PED/σ² scaled to LLR codes in the same way. Every product is exact: p·f fits
56 bits and W·sc fits 37. The division is a floor (an arithmetic shift of
the signed difference).

z is signed and has no lower clamp. PED − σ²·‖s‖² is ‖y − Hs‖² less a
constant of the received vector, so the best candidates legitimately get a
negative z, and a floor at zero would make them tie. The least z is
floor(−W·sc/2^24), which is above −2^13 for every legal ``mod_det`` and
``llr_scale``, so z fits a signed 21-bit value.

Bit labels
----------

The label of index u on an axis of b bits is g = u xor (u >> 1). Its bit t,
for t = 0 .. b−1, is bit b−1−t of g, so t = 0 is the most significant.

The LLR vector of a member holds B values. Original stream o of the member
is detection column i with perm[i] = o, and its values start at position
off_i: positions off_i + t for t < b_i carry the I bits t, and positions
off_i + b_i + t carry the Q bits t. The candidate's label at position k is
written c_k below.

LLRs
----

For every member and every position k < B, over that member's candidates in
the bundle:

* M0 is the least z among candidates with c_k = 0, and M1 the least z among
  those with c_k = 1, comparing z as signed numbers.

The LLR at position k is then:

=====================  =====================================================
candidates             LLR
=====================  =====================================================
both values, M1 ≥ M0   min(127, (M1 − M0 + 8) >> 4)
both values, M1 < M0   −min(127, (M0 − M1 + 8) >> 4)
only c_k = 0           +``llr_clip``
only c_k = 1           −``llr_clip``
none                   0
=====================  =====================================================

The hard decision is the candidate of least signed z, the lower record
index winning a tie. Because it holds the least z of its own bit value, no LLR
has the sign opposite to its bit: a positive LLR means bit 0. An LLR can be
zero when M0 and M1 differ by less than half a code. A member with no
candidate at all does not arise from the tree, which always sends record 0
with every member present, and an assertion checks this.

A priori LLRs and extrinsic output
----------------------------------

The PEDs of a prior bundle include the prior penalties (see ``tree.rst``),
so z is the a posteriori metric and the LLRs above are the max-log a
posteriori LLRs L_APP. The least-z candidate, the hard decision, agrees in
sign with L_APP at every position. hx_llr forms L_APP for every bundle,
whatever its options, and an assertion (``a_app_sign``) checks for every
bundle that no position has a positive L_APP where the hard decision has bit
1, or a negative one where it has bit 0. It follows hx_llr_hard's own choice
of record, not a second copy of the rule.

For every bundle of a slot with ``prior`` set, hx_llr takes the bundle's raw
a priori LLRs from the L_A FIFO, L_A of member m at position k being entry
m·B + k. The FIFO is pushed by ``la_push_i`` with ``la_i``, in the cycle the
tree takes the bundle's root, so its entries are in bundle order. It holds
64 bundles, as many as the quality unit's ŷ FIFO, and ``la_room_o`` is high
while it has a free entry. Bundles of other slots neither push nor pop.

With ``extrinsic`` also set, position k of member m gives:

=====================  =====================================================
candidates             LLR
=====================  =====================================================
both values, D ≥ 0     min(127, (D + 8) >> 4)
both values, D < 0     −min(127, (−D + 8) >> 4)
only c_k = 0           +``llr_clip``
only c_k = 1           −``llr_clip``
none                   0
=====================  =====================================================

Here D = M1 − M0 − 16·L_A, exact in 23 signed bits. Its magnitude is
rounded half away from zero, as L_APP is, so a bundle whose priors are all
zero gives L_APP at every position. The value is saturated once, from the
unsaturated difference, so a bit whose prior is large still returns its
channel evidence. Its sign may differ from the hard decision.
Without ``extrinsic``, or for a slot without ``prior``, the LLRs are those of
the table above, and the extrinsic bit alone changes nothing.

L_A FIFO
~~~~~~~~

hx_llr_prior keeps the entries in a register file of 64 words of 640 bits
(one hx_la_t) behind the wrapper hx_rf_1r1w, which the macro build maps to
ten fakeregfile_64x64 tiles. Its control state is a six-bit write pointer,
a six-bit read pointer and a seven-bit count. ``la_room_o`` is a register.
It is high in a cycle when the FIFO held fewer than 64 entries at the end
of the previous cycle, counting that cycle's push and pop.

The entry of a bundle is popped when its final record is in stage 1, in
cycle T + 2 for a final record on the leaf inputs in cycle T. The pop reads
the register file and frees the entry in that cycle, so a full FIFO raises
``la_room_o`` in cycle T + 3. The read data is defined only in cycle T + 3,
where it is registered, and stage 4 takes L_A from that register in cycle
T + 4, the cycle in which the bundle's minima are complete. The next
bundle's entry reaches the register no earlier than T + 5, so bundles that
follow each other with no gap each see their own entry.

A pop never meets a push of the same word, because the two pointers are
equal only when the FIFO is empty or full. Assertions check that the FIFO
is never pushed while full or while ``la_room_o`` is low, and never popped
while empty. A bundle's entry must therefore be pushed no later than the
cycle of its first record, and the tree pushes it many cycles earlier.
hx_llr pops on the slot's ``prior`` bit and asserts that
``leaf_bnd_i.prior`` equals it.

Where the chapters above leave a case open, we took these readings:

* Entries m·B + k at and above members·B are never used. Rotation sends
  zeros there, but any value gives the same LLRs.
* L_A is used as it arrives in ``la_i``. The front end has already read the
  code −128 as −127, and a −128 would simply enter the formula.

Timing
~~~~~~

The extrinsic operand adds no pipeline stage. The subtraction of 16·L_A, the
rounding of the magnitude and the saturation run beside the a posteriori rounding in stage 4, and the
option selects one of the two at each position. The first vector of a
bundle is still offered in the fifth cycle after its final record and the
hard decisions come at T + 4, so hx_llr adds nothing to the 8x8 latency of
223 cycles measured on version 1.1. ``leaf_room_o`` does not depend on the
FIFO.

Synthesized alone at 2.5 ns (``make paths-hx_llr``), hx_llr meets the clock
by the layout estimate with 40 ps to spare, against 28 ps for version 1.1
in the same run. Its latest path is still the stage 1 product p·f. Timed
with ideal clocks, the latest path into the bundle buffers starts at the
minima and runs through the a posteriori rounding, with about 200 ps more
slack than the stage 1 paths, and the paths from the L_A register have more
than 600 ps.

Hard decisions
--------------

For every bundle, ``hard_valid_o`` is high for one cycle, four cycles after
the cycle in which the bundle's final record was on the leaf inputs (T + 4
for a final record in cycle T). In that cycle ``hard_o`` holds:

================================================  ==============================
field                                             value
================================================  ==============================
slot, tag, first_index, members, levels, job_end  the same fields of
                                                  ``leaf_bnd_i``
report                                            ``report`` of the slot's
                                                  hx_slot_desc_t
path[e] for mL ≤ e < mL + L and m < M             ``path[e]`` of the record that
                                                  holds member m's hard decision
path[e] for e ≥ M·L                               zero
================================================  ==============================

The record that holds member m's hard decision is the one with member m's
candidate of least z, the lower record index winning a tie (see LLRs). The
indices are copied as the records carry them, so the quality unit takes them
modulo the PAM size as hx_llr does. There is no handshake, so the quality unit
must take ``hard_o`` in that cycle. hard_valid_o is high for every bundle,
whether or not its job takes a report.

T + 4 is the earliest cycle possible. Stage 2 registers the final record's
metric for cycle T + 3, and hx_llr_hard compares it with the best metric so
far in that cycle, so the decisions are registered at the same edge as the
LLR minima.

Vectors
-------

hx_llr offers M vectors per bundle, member 0 first:

==========  ==================================================================
field       value
==========  ==================================================================
tag         ``leaf_bnd_i.tag``
index       ``first_index`` + m, modulo 64
job_end     ``leaf_bnd_i.job_end`` on member M−1, zero on the others
bytes       B
llr[k]      the LLR at position k for k < B, zero for k ≥ B
==========  ==================================================================

Flow and timing
---------------

A bundle holds one of the two bundle buffers from its first record until its
last vector has been taken. ``leaf_room_o`` is high in a cycle when
``out_room_i`` and ``qual_room_i`` are high and fewer than two bundles hold
a buffer, counting a bundle whose first record is at the input in that cycle
and not counting a bundle whose last vector is taken in that cycle. The
buffer can be offered that early because a new bundle writes it no earlier
than five cycles after its first record. The last engine decides to start a
bundle one cycle before its first record, so a first record may arrive only
in a cycle after one with ``leaf_room_o`` high. An assertion checks this. No
record is ever refused.

The first vector of a bundle is offered in the fifth cycle after the cycle
of its final record, and the others follow one a cycle while
``llr_ready_i`` is high. At K = 10, bundles of 8x8, 4x4 and 2x2 vectors
every ten cycles pass with no stall. A bundle of eight 1x2 vectors holds its
buffer until the eighth vector is taken, so at that rate the tree waits
about one cycle a bundle.

Output formatter
----------------

hx_out takes a vector whenever its FIFO is not full, and ``out_room_o``
shows the same condition. No room is reserved in the FIFO for a bundle,
because a started bundle already owns a bundle buffer in hx_llr and its
vectors wait there. A vector taken in cycle t is on m_axis in cycle t + 2
when the packet ahead of it has left the output register.

A vector leaves as ⌈bytes/16⌉ beats. Byte k of beat j is ``llr[16j + k]``,
``m_axis_tkeep`` is all ones except on the last beat, where it has one bit
per remaining LLR from bit 0, and ``m_axis_tlast`` marks the last beat.
``m_axis_tuser`` is {1'b0, 1'b0, index, tag}. Data bytes without keep are
zero. The status beat is laid out as in ``interface.rst``, with
``m_axis_tuser`` = {1'b0, 1'b1, 6'd0, tag}. The report beat has byte k of
``m_axis_tdata`` equal to ``report_i.snr[k]`` and byte 8 + k equal to
``report_i.evm[k]``, all of ``m_axis_tkeep`` and ``m_axis_tlast`` set, and
``m_axis_tuser`` = {1'b1, 1'b0, 6'd0, tag}.

hx_out counts the vector packets it has started for the head job. The status
beat of that job is due when ``eoj_valid_i`` is high, no packet is open and
the count equals ``eoj_i.delivered``. Between packets hx_out chooses the next
beat as follows:

#. right after the status beat of a job whose ``eoj_i.report`` is set, that
   job's report beat, which pops the report;
#. otherwise, when the status beat is due and either ``eoj_i.report`` is low
   or ``report_valid_i`` is high, the status beat, which also pops the record
   and clears the count;
#. otherwise, when the status beat is not due, the FIFO holds a vector and no
   vector with ``job_end`` has been started since the last status beat, that
   vector's packet;
#. otherwise nothing.

A job with no delivered vectors therefore gets its status beat as soon as
its record is at the head (and, for a report job, its report), and a vector
of the next job never passes the status beat of the current one. The report
beat is loaded in the cycle the status beat is accepted, so the two leave
back to back when ``m_axis_tready`` stays high. With the output register free,
the status beat of a report job is loaded in the cycle ``report_valid_i``
rises, if it is due by then, and is on m_axis one cycle later. A job without
the report option leaves exactly as it would without the quality unit.
Assertions check that the report at the head carries the job's tag when the
status beat is loaded, and that a report is not withdrawn or changed before
it is popped. Assertions check that each started vector
carries the head job's tag whenever a record is at the head, and that a
vector with ``job_end`` is the job's last delivered one.

``done_o.valid`` is high, with the popped record in ``done_o.eoj``, in the
cycle a status beat is accepted on m_axis. ``vec_evt_o`` is high in the
cycle the last beat of a vector packet is accepted, and ``report_evt_o`` in
the cycle a report beat is accepted. A report beat raises neither
``done_o.valid`` nor ``vec_evt_o``. Once
``m_axis_tvalid`` is high, the beat stays unchanged until
``m_axis_tready`` is high.

Verification
------------

``make test-llr`` builds hx_llr and hx_out together with Verilator and runs
them against the model's ``llr``, ``hard_dec``, ``vector_beats`` and
``status_beat``, and against a second implementation of this chapter inside
the testbench. It covers every modulation with every stream count, mixed
modulations and permutations, bundles of 1, 2, 4 and 8 members with
part-filled last bundles, single-record lists (every LLR clipped), negative
and saturated metrics, jobs with no delivered vectors, random m_axis
backpressure, and resets in the middle of traffic followed by traffic in the
first cycle. The testbench counts the negative hard decisions that a floor at
zero would have tied, and fails if there are none or if no metric saturated.
At full rate it checks the five-cycle and two-cycle latencies and that no
bundle start is refused at 8x8, 4x4 and 2x2.

Prior bundles get their raw L_A pushed as the tree would push them, one
push per bundle in bundle order, only while ``la_room_o`` is high and at
least one cycle before the bundle's first record. The testbench keeps its
own count of the FIFO from the pop point above and checks ``la_room_o``
against it in every cycle, including reset and the first cycle after it.
Their LLRs are compared with the model's ``llr`` for a bundle with priors
and with the testbench's second implementation, which it extends with the
extrinsic formula. The prior tests cover:

* every modulation with every stream count, with and without the extrinsic
  option, alternating with slots without priors and with slots that have
  the extrinsic bit alone;
* priors drawn uniformly, mostly at ±127, against the sign of L_APP, all
  zero, and small, with junk in the entries past the bundle's vectors;
* single-record and short lists, saturated, negative and raw metrics;
* pushes running far ahead of slow bundle starts and a slow m_axis, so that
  the FIFO fills and holds pushes back;
* random m_axis backpressure, full rate at K = 10 with the same latency
  checks, and resets with entries in the FIFO.

The testbench fails if no extrinsic value met a prior of ±127, was
saturated, opposed the hard decision or sat below a saturated L_APP, or if
no position was clipped or met a zero prior on a half code. For extrinsic
bundles with all priors zero it checks that every LLR equals L_APP or, on
such a half code, one code more. The sign assertion was checked on planted
faults in a copy of the RTL (the a posteriori sign inverted, and the hard
decision keeping the larger metric), and fired on both. It was not planted
in the product.

Every ``hard_o`` is compared, in the cycle T + 4 only, with the least-z
decisions that the testbench computes from this chapter. Jobs that take a
report get their report from a queue in the testbench, which offers it
between 1 and 13 cycles after the job's last hard decisions, or 150 to 500
cycles after them for some jobs and for every job of one test. The report
beat is checked bit for bit, right behind its status beat and loaded in the
cycle the status beat is accepted, with ``report_evt_o`` and without
``done_o`` or ``vec_evt_o``. In every cycle the testbench checks that a status
beat that is due (see Output formatter) is loaded in that cycle. One test
toggles ``qual_room_i`` at random and checks that ``leaf_room_o`` is never high
while it is low and that no bundle starts after a cycle without it. The other
tests hold it high. The same harness also passes in the simulator.

Built with Verilator's line coverage (``cov-unit-llr``) and read with the
exclusions of ``dv/coverage/exclusions.txt``, it covered 523 of the 525 lines
and all 136 branches of hx_llr, hx_llr_hard, hx_llr_slot, hx_llr_prior,
hx_llr_extrinsic, hx_out and the FIFO and register-file wrappers. The lines
left are the default arms of two case statements that no legal input
reaches. The testbench runs the register file in its flop build only.
``make test-rf`` runs the 64 x 640 shape in both builds, ten
fakeregfile_64x64 tiles in the macro build.

The layouts of both units, with their cell counts after synthesis, are in
``doc/signoff.rst``.

Accuracy with priors
--------------------

For a prior job we compare the LLRs with an exact max-log computation over
the same candidates. The reference metric of candidate s, in 1/16 code, is

.. code-block:: text

    z*(s) = D(s) · f / 2^10 − sc · ‖s_unit‖² + 16 · Σ over k of abs(L_A,k) · [c_k ≠ g_k]

where D(s) = ‖ŷ − Rs‖² is taken in real numbers from the tree's own rotated
vector and real R, g_k is the sign bit of L_A at position k, and sc and f are
the slot's own. Rotation, QR and 1/σ² rounding are therefore common to both
sides and not part of the bound. The model's z differs from z*(s) in four
ways, with u = f/2^24 the value of one PED unit in 1/16 code:

* each of the L = 2n increments is rounded half up to a PED unit, which moves
  z by less than L·u/2;
* each weight lies within half a PED unit plus 2^−14 relative of a·2^28/f
  (see ``rotation.rst``), so the penalties move z by less than
  B·u/2 + 2^−10·Σ abs(L_A,k);
* E[mod] lies within 1/2 of 2^24/Es, which moves z by at most
  sc·Σ(P_j − 1)²/2^25 over the levels j;
* the floor moves z down by less than 1.

The error of every candidate's z therefore lies in one interval, the sum of
these four. M0 and M1 are minima of such metrics, so M1 − M0 differs from its
exact value by less than the width of that interval:

.. code-block:: text

    e = u · (L + B) + 2^−9 · Σ abs(L_A,k) + 1 + sc · Σ (P_j − 1)² / 2^24

The subtraction of 16·L_A is exact, and the final shift adds at most half a
code. Saturation at ±127 never widens a difference. Both L_APP and the
extrinsic LLR are therefore within 1/2 + e/16 codes of their double-precision
values, as long as no PED or metric saturates.

At the reset ``llr_scale`` (sc = 32) and an SNR n/σ² of 20 dB, 2x2 QPSK has
u = 0.098 and L + B = 8, and 1x2 16-QAM has u = 0.195 and L + B = 6. With
every abs(L_A) = 127 the bound is 0.67 and 0.70 codes. u grows with 1/σ², and
the bound reaches one code near 29 dB on 2x2 QPSK and 27 dB on 1x2 16-QAM.

``make prior-check`` evaluates the bound for every vector with its own f and
priors, over random and strong priors from 0 to 20 dB with every candidate
kept (see ``model.rst``).
