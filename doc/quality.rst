Quality reports
===============

hx_qual forms one report per job for link adaptation: for every stream, the
post-detection SINR that R and σ² predict, and the EVM that the detector's own
hard decisions measure over the job's vectors. A set asks for it with its
report option (SHAPE bit 17). The output formatter sends the report as one
beat right after the job's status beat. What is seen at the ports is in
``interface.rst``. This chapter gives the unit and its arithmetic, exact to the
bit.

Design
------

hx_qual sits beside the LLR generator and takes four inputs:

* the context broadcast, from which it keeps each detection slot's stream
  count, permutation, modulations, σ², report option and complex R (the
  tree's scaled R with four extra fraction bits that only this unit uses);
* the root records that the tree takes, from which it keeps each report
  bundle's ŷ in an in-order FIFO;
* the hard decisions of every finished bundle, from the LLR generator;
* the leaf records' first-record flag and sideband, to reserve room for the
  decisions of the bundles that the last engine starts.

For each member of a report bundle it forms the error e = ŷ − R ŝ of the hard
decision ŝ, one member a cycle, squares it per complex row and adds it into
per-stream sums of the job. SNR depends only on R and σ², so it is formed when
the slot is loaded. EVM is formed from the sums when the job's last bundle has
been added, and the report goes into a queue to the output formatter.

The tree's records and the LLR generator are unchanged except for the hard
decisions that the LLR generator now hands on. A job whose set has the option
off pushes nothing into the FIFO, reserves no room and gets no report, so with
no set using the option the output is that of release 1.0, bit for bit. The
cycles are those of release 1.0 too, with one exception. The loader's read of
the fraction word can cost the context store's writer one cycle when the
context being written is a multiple of four ahead of the one being loaded,
which shows at the ports only while the ring or the descriptor queue is full
(``context.rst``).

Structure
---------

============  ================================================================
module        content
============  ================================================================
hx_qual       slot table and R store, ŷ FIFO, decision room and queue, job
              sums and member count, report queue
hx_qual_err   error datapath: one member a cycle, the power of every complex
              row of e
hx_qual_code  SNR and the EVM offset per slot at load, EVM and the report at
              job end
hx_qual_log2  pipelined base-2 logarithm (leading-one position and a table)
============  ================================================================

Ports
-----

==============  ===  ============  =================================================
port            dir  type          meaning
==============  ===  ============  =================================================
clk             in   logic
rst_ni          in   logic         asynchronous reset, active low
bcast_i         in   hx_bcast_t    context broadcast; BcDesc, BcRcol and BcRfrac
                                   beats are used
root_take_i     in   logic         the tree takes the root record in this cycle
root_rec_i      in   hx_rec_t      root record offered by rotation
root_bnd_i      in   hx_bnd_t      its sideband
y_room_o        out  logic         the ŷ FIFO has a free entry
leaf_valid_i    in   logic         a record of the last engine
leaf_first_i    in   logic         first record of a bundle
leaf_bnd_i      in   hx_bnd_t      sideband of the leaf records
room_o          out  logic         hx_qual can take one more report bundle
hard_valid_i    in   logic         a finished bundle's hard decisions
hard_i          in   hx_hard_t
report_valid_o  out  logic         a report is at the head of the report queue
report_ready_i  in   logic         the report is popped when both are high
report_o        out  hx_report_t
==============  ===  ============  =================================================

The top level joins hx_qual to the root boundary: the tree sees a root record
only while ``y_room_o`` is high, and rotation sees ``root_ready`` only while
it is high, so a bundle never enters the tree without a free FIFO entry.
``room_o`` is ANDed into hx_llr's ``leaf_room_o``. While rst_ni is low and in
the first cycle after it rises, ``y_room_o``, ``room_o`` and
``report_valid_o`` are low.

Slot capture
------------

For every broadcast beat with ``valid`` set, hx_qual keeps, for the beat's
slot:

* BcDesc: ``streams``, ``perm``, ``mod_det``, ``sigma2`` and ``report`` of the
  hx_slot_desc_t;
* BcRcol with index b: the 2b + 1 entries of column b, each an 18-bit field
  of the column format (r(b,b) in field 0, r(a,b) I in field 2a + 1 and Q in
  field 2a + 2);
* BcRfrac: the extra fraction bits x of all 64 entries. Field j of column b
  holds its x in payload bits [4(b² + j) + 3 : 4(b² + j)], so the nibble of
  an entry sits at a quarter of the bit offset that its 18-bit field has in
  the concatenation of the column formats (column b from bit 18b²).

The BcRfrac beat is the last beat of a load. From the tree code t (signed 18
bits, 11 fraction bits) and x, the unit forms the entry it computes with:

.. code-block:: text

    rq = 32·t + 2·x − 15        signed 23 bits, 16 fraction bits

rq is the middle of the interval of width 2^-15 that t and x pin down, so it
carries no bias. Column scaling keeps the magnitude of t below 0.71·2^17, so rq always fits
its 23 bits, and rq is odd, so rq² is never zero.

R store
-------

The entries are kept in two register files behind the RAM wrapper, in words
of 16 entries (368 bits):

=====  ========  ================================  ===================================
part   columns   words                             build
=====  ========  ================================  ===================================
low    0 to 3    8, word s for slot s              flops (2,944 bits)
high   4 to 7    24, word 8p + s for part p of     8 fakeregfile_32x46, 24 of their
                 slot s                            32 words used
=====  ========  ================================  ===================================

The low file stays below the wrapper's limit of 4,096 bits, so it is built
from flops in every build. Part p (0 to 2) of the high file holds entries
16(p + 1) to 16(p + 1) + 15.
The low word and part 0 are written in the cycle of the BcRfrac beat, and
parts 1 and 2 in the two cycles after it. For those two cycles the unit keeps
the fraction bits of entries 32 to 63, and the tree codes are still in the
staging registers because the next load's first BcRcol beat comes at least
ten cycles after the BcRfrac beat (``context.rst``).

A shape of up to four streams uses columns 0 to 3 only, so its members need
the low word alone. The low word is read in the cycle before each member is
issued, for the bundle that is issued next. A bundle of five or more streams
has a single member and needs columns 4 to 7 as well. We fetch them from the
high file into a holding register of three words, one read a cycle, and the
register keeps the slot it holds, so the later bundles of the same job find
them in place. A fetch starts when no other fetch runs and the bundle's entry
is held, either at the head or behind a head of four or fewer streams. The
member issues no earlier than four cycles after the fetch starts. That is
T + 5 (see Timing) for a bundle whose first leaf record is also its final
one, the cycle in which it would issue anyway. A load on the held slot
clears the register.

A bundle's slot is known from its first leaf record, so the reads are made
before its decisions arrive. The broadcast writes a slot only after the done
pulse of the job that held it, and a report job's done pulse follows its
report, so a load never meets a read of the same slot.

ŷ FIFO
------

When ``root_take_i`` is high and the slot of ``root_bnd_i`` has the report
option, the sixteen residuals of ``root_rec_i`` (ŷ of every member, Q8.11)
are pushed with the bundle's slot, tag and first index. The FIFO holds 64
bundles in a register file behind the RAM wrapper. ``y_room_o`` is high while
it holds fewer than 64. At most two bundles per engine, the tree's root
register, the LLR generator's two buffers and the decision queue can lie
between the push and the pop, about 40 bundles, so the FIFO never fills in
operation and the gate never stops the tree. Bundles never overtake in the
tree, so the FIFO head is always the next report bundle that the LLR
generator finishes (an assertion compares slot, tag and first index).

Hard decisions and room
-----------------------

The LLR generator hands ``hard_i`` for every bundle, with ``hard_valid_i``
high for one cycle, four cycles after the bundle's final record was on the
leaf inputs. For member m (m < ``members``) and L = ``levels``, the decision
on axis a (0 for I, 1 for Q) of detection column c is the PAM index
u = ``path[mL + L − 1 − (2c + a)]`` of the member's candidate of least
bias-corrected metric z, the lower record index winning a tie (the
candidate that the LLR signs encode). Positions at and above members·L are
zero. Decisions of a bundle whose ``report`` is low are ignored.

The decisions of a report bundle are decoded to the odd symbols s of the next
section as they arrive, with the modulation of the column that each position
holds for the entry's stream count, and registered in its entry. Members issue
from that register only, one a cycle in member order, so a bundle whose entry
is at the head when its decisions arrive issues member 0 in the next cycle
(T + 5 in the timing table). No path runs from ``hard_i`` into the error
datapath in the same cycle.

``room_o`` is high when fewer than two report bundles hold a decision entry,
counting a report bundle whose first record is on the leaf inputs in that
cycle and not counting an entry freed in that cycle. A report bundle holds an
entry from its first record until its last member has entered the error
datapath, at T + 5 + (M − 1) at the latest while the report queue has room
and its columns 4 to 7, where it needs them, are in place. The LLR generator
frees the bundle's buffer in that cycle at the earliest, so apart from the
late fetches described under Timing this room never falls before the LLR
generator's own. The last engine samples
the LLR generator's room one cycle before a first record, so the decisions of
a report bundle always find a free entry and nothing is overwritten when the
tree drains in a burst after m_axis backpressure. A bundle of a job without
the option never holds an entry, so with the option off ``room_o`` stays high.

Error
-----

hx_qual_err takes one member a cycle, with its symbols, its ŷ and the slot's
rq. With n the stream count, P_c = 2^(mod_det[c] + 1) the PAM size of
detection column c, and u the decision on one axis of column c:

.. code-block:: text

    s = 2·(u mod P_c) − (P_c − 1)                   odd integer, |s| ≤ 31

For detection row r < n, with ŷ_re(r) = res[mL + L − 1 − 2r],
ŷ_im(r) = res[mL + L − 2 − 2r] and rq(r, r) real:

.. code-block:: text

    E_re(r) = 32·ŷ_re(r) − Σ over c = r .. n−1 of (rq_re(r,c)·s_I(c) − rq_im(r,c)·s_Q(c))
    E_im(r) = 32·ŷ_im(r) − Σ over c = r .. n−1 of (rq_re(r,c)·s_Q(c) + rq_im(r,c)·s_I(c))
    e       = sat20(floor((E + 8) / 16))           signed 20 bits, 12 fraction bits
    w(r)    = e_re² + e_im²                         unsigned 40 bits, 24 fraction bits

E is exact (16 fraction bits, at most 34 bits). sat20 clamps to −2^19 ..
2^19 − 1. Rows at and above n give w = 0. The products are by odd integers of
at most five bits, so they are formed by shift and add.

Job sums
--------

hx_qual keeps, for the job whose bundles it is adding, the sum over the job's
members of w(r) for every detection row r (unsigned, 46 bits, exact for 64
vectors) and the member count N. The bundle with ``job_end`` closes the job:
its sums, N, slot and tag go to the EVM stage and the sums clear for the next
job in the same cycle, so the next job's first member is added at once.

The report queue has four places. A job's last member enters the error
datapath only when a place is promised to its report, counting the reports
still in the code stage, so the EVM stage never waits. While the queue is
full the member waits with its decision entry, the room falls, and the tree
stops behind it. Earlier bundles are never held.

A report that leaves the code stage while the queue is empty is the head at
once. It is offered on ``report_o`` in that same cycle and enters the queue
only if it is not taken then. Otherwise it enters behind the reports already
queued. The output formatter takes a report only on the report beat, at least
one cycle after the status beat that waited for it, so in the block the report
always waits in the queue for at least one cycle.

Logarithm
---------

Every logarithm in this chapter is the function LOG2 of an integer x ≥ 1 of
up to 46 bits:

.. code-block:: text

    p       = position of the leading one of x          (x in [2^p, 2^(p+1)))
    f       = floor(x · 2^7 / 2^p) − 128                the 7 bits below it, zeros below bit 0
    LOG2(x) = 1024·p + T[f]                              unsigned 16 bits, 10 fraction bits
    T[f]    = round(1024 · log2(1 + (2f + 1) / 256))    f = 0 .. 127

T is a constant table of 128 entries (6 for f = 0, 1021 for f = 127). The
LOG2 of a constant below is taken with the same function.

SNR
---

When the BcRfrac beat of a slot has been taken, hx_qual_code forms for every
detection column d < n, with σ² the slot's code (U6.18, already clamped) and
G2 the square of the column's grid factor (see ``cond.rst``) as a constant
with 32 fraction bits:

.. code-block:: text

    G2      = 2147488281, 429484176, 102252544, 25260676, 6300100   QPSK .. 1024-QAM
    P_d     = rq(d,d)²                                 32 fraction bits
    S_d     = floor(σ² · G2[mod_det[d]] / 2^18)        32 fraction bits, at least 384
    D_d     = P_d − S_d
    Δ       = LOG2(D_d) − LOG2(S_d)                    when D_d > 0
    q       = floor((Δ · 12330 + 2^19) / 2^20)         quarter dB
    SNR_d   = 0 when D_d ≤ 0, else min(255, max(0, q + 40))
    O_d     = LOG2(P_d) − LOG2(G2[mod_det[d]]) + 24·1024

P_d/S_d is r_dd²/σ² of the unscaled R, so Δ/1024 is log2(r_dd²/σ² − 1)
and q is 4·10·log10 of it (12330/1024 is 4·10·log10 2 to five digits). The
codes are kept per original stream (SNR_d under perm[d]) and O_d per
detection column, in the slot's entry, until the job's report. Three
logarithms a column take eight cycles per load on three log units, well
inside the 20 cycles between loads, and the results are ready long before the
job's first bundle reaches the unit.

EVM and the report
------------------

At job end, for every detection column d < n, with Σ_d the job's sum of w(d)
and N its member count:

.. code-block:: text

    Δe     = LOG2(Σ_d) − LOG2(N) − O_d                 when Σ_d > 0
    q      = floor((Δe · 12330 + 2^19) / 2^20)
    EVM_d  = 0 when Σ_d = 0, else min(255, max(0, q + 240))

Δe/1024 is log2(Σ‖e‖² / (N·r_dd²)) with e in unit-energy units and r_dd
unscaled. The report holds the job's tag, snr[k] = SNR_d and evm[k] = EVM_d
for k = perm[d] and d < n, and zero for k ≥ n. The four logarithms per column
run on eight log units, one per column, so the report takes a fixed number
of cycles after the last member's sums.

Timing
------

With T the cycle of a bundle's final record on the leaf inputs:

===========================================  =========
step                                         cycle
===========================================  =========
hard decisions on ``hard_i``                 T + 4
member m enters the error datapath           T + 5 + m
last member's w added into the job sums      T + 10 + (M − 1) at the latest
report at the head of the report queue       T + 14 + (M − 1) at the latest
status beat on m_axis                        one cycle after
===========================================  =========

A bundle of five or more streams also waits for its fetch of columns 4 to 7
when it stands behind another such bundle on a different slot, because the
fetch starts only after that bundle has issued. In steady flow a bundle of
five or more streams has at least five rows, so the next final record comes
at least five cycles after its own and the fetch still ends by T + 5. When
the last engine drains in a burst after backpressure, the member can enter
up to four cycles late, and the room stays low for those cycles.

The first vector of that bundle is on m_axis at T + 7 and the others follow
one a cycle, so for single-beat vectors the status beat of a report job
leaves at most eight idle cycles after the last vector packet, and fewer
for wider vectors. Without the report it would follow at once.

The datapath takes one member a cycle. The tree delivers bundles of R rows
(R = M·n) no faster than rotation issues them, one row a cycle and single-row
bundles at most one every two cycles, so M cycles a bundle keep up at every
shape with a margin. The datapath is wider than the rate needs (an 8x8
vector takes all 36 complex products in one cycle, where the steady rate of
one vector per eight cycles needs 4.5) because the report must be ready
within the eight idle cycles above. A burst from the last engine after
backpressure has at least M records per bundle of M members, so it never
outruns the datapath either. The room and the decision queue are there for
the report queue's stalls.

Assertions
----------

* The ŷ FIFO never overflows or underflows, and its head's slot, tag and
  first index match the decisions being processed.
* Decisions of a report bundle always find a held entry.
* A report bundle's slot has its SNR entry formed, and no broadcast beat
  writes a slot while a report job on it is unfinished.
* The number of reports promised a place equals the number of job-closing
  members in the error datapath and of reports in the code stage and the
  queue.
* The report queue never overflows, and a report is not withdrawn or changed
  while it is offered.
* Room is never taken by a first record in a cycle after one with
  ``room_o`` low.
* No BcRcol or BcRfrac beat arrives while parts 1 and 2 of the high file
  are still to be written, and a fetch never reads the slot being written.
* A bundle of five or more streams has one member and issues only with
  its own slot's columns 4 to 7 in the holding register.

Verification
------------

The reports are checked at the top level against the model (``make test``),
beat for beat, with the tests listed in ``verification.rst``. The model's
accuracy against double precision is measured by ``make qual-accuracy``
outside the default test (README).

``make test-rf`` runs the register-file wrapper at the shapes of the ŷ FIFO
(64 x 337) and of both parts of the R store (8 x 368 and 24 x 368) in both
builds, against a plain array. In the bench's netlist as Verilator elaborates
it with the macro guard (``--json-only``), the ŷ FIFO takes six
fakeregfile_64x64 tiles, the high part of the R store eight fakeregfile_32x46
and the low part none.
