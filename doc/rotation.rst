Rotation
========

hx_rot takes the received vectors of the dispatched jobs in order, groups
them into bundles, rotates each vector by the Q1^H of its job and hands the
tree one root record per bundle. It works from its own copy of Q1^H for each
of the eight detection slots, which it captures from the context broadcast.

Design
------

The unit has four parts:

* a slot table, with one 1R1W register file of 64 words of 256 bits (word
  8·slot + row holds row ``row`` of Q1^H), a second one of 64 words of 9
  bits beside it (the place of detection column ``row`` in the LLR vector)
  and, in flops, the stream count, tag, prior bit, LLR count and prior
  factor of each slot;
* the job register, which holds the head dispatched job (slot, tag, stream
  count, next vector index) and takes the next one in the cycle the last
  vector is popped;
* an issue stage with eight complex multiply-accumulate units, which forms
  one row of ŷ = Q1^H y per cycle, and beside it the prior conversion
  (hx_rot_prior), which turns the a priori LLRs of that row's detection
  column into weights;
* three bundle buffers used in ring order, each holding one root record,
  its sideband, its converted priors and its raw a priori LLRs while it is
  filled and until the tree takes it.

The rotation pipeline has three stages (hx_rot_row holds the first two).
In the issue cycle the 32 real products of one Q1^H row and the vector are
formed and registered. The second stage adds them into four partial sums
for the real part and four for the imaginary part. The third adds the
partial sums and the rounding constant, shifts, saturates and writes the two
real levels into the bundle buffer. Each stage holds one multiply or two
adds.

The first row of a vector is multiplied in the cycle the vector is popped,
straight from ``vec_i``, and the vector is kept in a register for its other
rows. ``vec_i`` must therefore come from a register in the raw vector buffer
(the buffer's output FIFO is in flops).

The register file is read one cycle ahead of each issue, and the issue
multiplies the read data straight from the register file's output. That data
is defined only in the cycle after a read (see the RAM wrappers in
``doc/units.rst``), so the read enable is high in exactly these cycles:

* A row of the current vector is still to be issued in the next cycle. That
  row of the vector's slot is read.
* No row is pending and a job is held in the next cycle (one is held now and
  its last vector is not popped, or one is taken). The top row of that job's
  slot is read, so a vector that arrives can start at once.

Every issue therefore uses the word read in the cycle before (an
assertion), and with no job held and no row pending the table is not read.
Both kinds of read address the slot of a dispatched job whose done pulse has
not come. The broadcast never rewrites such a slot, so a read never meets a
write of the same word.

Ports
-----

================  ===  ==============  ============================================
port              dir  type            meaning
================  ===  ==============  ============================================
clk               in   logic
rst_ni            in   logic           asynchronous reset, active low
dispatch_valid_i  in   logic           a loaded job is offered
dispatch_ready_o  out  logic           the job is taken when both are high
dispatch_i        in   hx_dispatch_t   slot, tag and ring index of the job
vec_valid_i       in   logic           a received vector is offered
vec_ready_o       out  logic           the vector is popped when both are high
vec_i             in   hx_vec_t        antenna samples, tag and job-end flag
bcast_i           in   hx_bcast_t      context broadcast, no stall
root_valid_o      out  logic           a root record is offered
root_ready_i      in   logic           engine 0 takes the bundle when both are high
root_rec_o        out  hx_rec_t        root record
root_bnd_o        out  hx_bnd_t        bundle sideband
root_pri_o        out  hx_prior_t      converted priors per engine position
root_la_o         out  hx_la_t         raw a priori LLRs of the bundle
================  ===  ==============  ============================================

All three handshakes are plain valid/ready. The offering side holds its item
stable from the cycle valid rises until the transfer, and valid never
depends on ready. vec_ready_o depends on root_ready_i in the same cycle (a
buffer can be refilled in the cycle its bundle is taken), and
dispatch_ready_o depends on vec_valid_i and vec_i.job_end (the next job is
taken in the cycle the last vector is popped). While rst_ni is low and in
the first cycle after it rises, dispatch_ready_o, vec_ready_o and
root_valid_o are low.

Slot capture
------------

A BcDesc beat stores the slot's stream count and tag and the antenna count
of the load. A BcQh beat with index i writes row i into word 8·slot + i.
Antennas at and above the load's antenna count are written as zero, so the
samples that the raw vector buffer carries for unused antennas never reach
ŷ. BcRcol beats are ignored. A slot is rewritten only while no dispatched
job holds it, and only held slots are read, so no read meets a write of the
same word. Other slots are written freely while the table is read.

Jobs and vectors
----------------

The job register takes the head of the dispatch queue when it is empty, or
in the cycle the current job's last vector is popped. Vectors are then
popped for that job until the one with ``job_end`` set, never by a count.
The tag of every popped vector must equal the job's tag (an assertion). The
first vector of a job has index 0 and every pop adds one.

Bundles
-------

A bundle holds up to B vectors (its members) of one job, with n the job's
stream count and L = 2n:

========  =====  =============
n         B      rows per bundle
========  =====  =============
1         8      8
2         4      8
3         2      6
4         2      8
5 to 8    1      n
========  =====  =============

A bundle is started by the first vector popped for it, in a free buffer or
in one whose bundle the tree takes in the same cycle. The bundle closes when
any of these holds:

* it has B members;
* its last member has ``job_end`` set;
* no row is being issued, no vector is offered, ``root_ready_i`` is high
  and no older bundle waits for the tree (an older one that the tree takes
  in this cycle does not count if it is the last). This is the moment the
  tree could take the bundle, so the bundle never waits for more vectors
  while the tree is idle.

While an older bundle still waits for the tree, an open bundle keeps taking
vectors of its job up to B. A closed bundle is offered on root_valid_o once
all its rows have been written, and bundles are offered in the order they
were started.

Arithmetic
----------

All values are two's complement integer codes. y is Q4.11 (16 bits) and
Q1^H is Q1.14 (16 bits), both complex with I and Q parts. For row r of
Q1^H (detection column r) and antennas a = 0 to 7:

* every real product is formed exactly as a 32-bit signed integer with 25
  fraction bits: qi·yi, qq·yq, qi·yq and qq·yi, where q = Q1^H[r][a] and
  y = y[a], with no conjugation (the stored values are already those of
  Q1^H);
* the real sum is S_re = Σ_a (qi·yi − qq·yq) and the imaginary sum is
  S_im = Σ_a (qi·yq + qq·yi), both exact in 36 bits. No product or partial
  sum is rounded, so the order of accumulation does not change the result;
* each sum is rounded to 11 fraction bits, half upward:
  v = floor((S + 2^13) / 2^14), a 22-bit value;
* v is saturated to the 20-bit range of Q8.11, from −2^19 to 2^19 − 1.

The RTL adds antennas 2k and 2k+1 in the second stage (k = 0 to 3) and the
four partial sums with 2^13 in the third.

Root record
-----------

Member m of a bundle (m from 0) is the m-th vector popped into it. Real
level j of a member is the real part of ŷ[j/2] for even j and the imaginary
part for odd j. Engine position e = mL + ℓ slices real level L − 1 − ℓ, so
row r of member m fills two positions:

* res[mL + L − 2 − 2r] = rounded S_im of row r;
* res[mL + L − 1 − 2r] = rounded S_re of row r.

Rows are issued from r = n − 1 down to 0, so positions fill upward from
mL and the top engine's levels are ready first. Positions at and above
members·L are zero. The other fields are live = 1, ped = 0, path = 0,
pass_live = 0 and pass_ped = 0.

==============  ==========================================================
sideband        value
==============  ==========================================================
prior           the slot's ``prior`` bit
slot, tag       the job's slot and tag
first_index     index of member 0 within the job, counting from 0
members         number of members, 1 to B
levels          L = 2n
job_end         the last member is the job's last vector
==============  ==========================================================

A priori LLRs
-------------

A job whose slot descriptor has ``prior`` set brings the raw a priori LLRs
of each vector in ``vec_i.la``, in output order (position k of the vector's
B LLRs, with −128 already read as −127 and zeros at and beyond B). In this
section B is the vector's LLR count, not the bundle size of the table
above. Rotation hands the tree their magnitudes in PED units, in engine
order, and the LLR generator the raw values in output order. For a job
without the option both are zero and nothing is pushed.

Conversion factor
~~~~~~~~~~~~~~~~~

The LLR generator turns a PED p into p·f/2^28 LLR codes, with
f = ``inv_sigma2`` · ``llr_scale`` (32 bits, see ``llr.rst``). A prior of a
codes is therefore a·2^28/f in PED units. When a slot's BcDesc beat arrives,
rotation forms a normalized reciprocal of f for the slot:

* e is the index of the most significant one of f (0 to 31);
* fn = floor(f · 2^(15−e)), so that 2^15 ≤ fn < 2^16 (bits of f below the
  sixteen most significant are dropped);
* r = floor(2^31 / fn), with 2^15 ≤ r ≤ 2^16.

r is formed from a seed table and a Newton step with a final correction, so
no divide operator is used, and it is exact. The unit asserts
r·fn ≤ 2^31 < (r + 1)·fn for every slot it loads. The factor is ready before
the slot's first root can be offered (the broadcast's other 17 beats leave
ample time).

Each a priori LLR L_A of a vector converts to a weight and a sign:

* a is the magnitude of L_A, 0 to 127;
* x = a·r, below 2^23;
* with h = e − 12, the weight is w = min(2^24 − 1, x·2^(−h)) for h ≤ 0, and
  w = min(2^24 − 1, (x + 2^(h−1)) >> h) for h > 0;
* the sign bit is 1 when L_A < 0.

For f = 0 (an ``llr_scale`` of zero) every non-zero a gives w = 2^24 − 1.
The weight differs from a·2^28/f by less than half a PED unit plus a
relative error of 2^−14. In LLR codes that is below 0.5·f/2^28 + a·2^−14,
about 0.01 codes at 20 dB and ``llr_scale`` 2.0.

Permutation into engine order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With n, L = 2n, b_i = ``mod_det[i]`` + 1 and off_i as in ``llr.rst`` (the
first output position of detection column i), bit t (t = 0 the most
significant) of axis a (0 for I, 1 for Q) of detection column i of member m
is output position k = off_i + a·b_i + t of that member's vector. Its weight
and sign go to engine position e = mL + L − 1 − (2i + a):

* ``root_pri_o[e].weight[t]`` = w of member m's L_A at position k;
* ``root_pri_o[e].neg[t]`` = its sign bit.

Bits t ≥ b_i of a position and every position at and above members·L are
zero. ``root_bnd_o.prior`` is the slot's ``prior`` bit.

``root_la_o`` holds the raw values of the bundle, member m's position k at
index m·B + k for k < B and zero elsewhere (members·B is at most 80). The
top level pushes it into the LLR generator's FIFO in the cycle the tree
takes a root with ``root_bnd_o.prior`` set, and the tree takes such a root
only while that FIFO has room.

The slot's ``prior`` bit alone decides. ``vec_i.prior`` is not read, and a
vector of a job without the option gives zero priors and zero raw values
even if its ``vec_i.la`` is not zero.

Reciprocal
~~~~~~~~~~

hx_rot_recip forms the factor of a slot while the slot is loaded, starting
from the BcDesc beat. One set of registers is stepped through six cycles,
which is enough because loads come at least 18 cycles apart (an assertion).

==========  ==============================================================
cycle       step
==========  ==============================================================
0           f = ``inv_sigma2`` · ``llr_scale`` (24 × 8 bits) is registered
1           a priority encoder gives e, f is shifted left by 31 − e and
            its top 16 bits are fn
2           the seed s is read from a table of 128 entries of 16 bits,
            indexed by fn[14:8], and holds the rounded reciprocal of the
            middle of the entry's interval, 2^31 / (2^15 + 256j + 128)
3           the Newton error d = 2^31 − fn·s, which fits 24 signed bits
4           s1 = s + floor(s·d / 2^31), a step of −253 to 254
5           the remainder 2^31 − s1·fn, which lies in [0, 2fn)
6           r = s1 + 1 where the remainder is at least fn, else s1, written
            into the slot's flops with e and a flag for f = 0
==========  ==============================================================

The Newton step never overshoots and falls short by at most one for any fn,
so one compare finishes the quotient. The generator of the table,
``dv/unit/ctx/gen_rot_seed.py``, checks this for all 32,768 values of fn and
writes ``rtl/hx_rot_seed.sv``. The slot's factor is written six cycles
after its BcDesc beat, long before the job can be dispatched.

Conversion
~~~~~~~~~~

The conversion follows the rows, so row r (detection column r) converts
that column's 2·b_r LLRs into the two levels it fills. Each Q1^H row beat
of a load also writes word 8·slot + row of the column table, with the
column's first LLR in pairs (off_i / 2) and b_i, from the load's ``perm`` and
``mod_det``. The column table is read with the same enable and address as
the Q1^H table, so its word is ready in the issue cycle. Its pipeline has
the three stages of the rotation pipeline and lands with the row:

* In the issue cycle, five pairs of LLRs starting at the column's first
  pair are selected from the vector, the two axes' b_i LLRs are taken from
  them, and their magnitudes and signs are registered. For a slot without
  the option the magnitudes and signs are registered as zero.
* The second stage forms the ten products x = a·r (7 × 17 bits).
* The third shifts {x, 13 zero bits} right by e, adds one and drops the
  lowest bit, which gives both the left shift for h ≤ 0 and the rounded
  right shift for h > 0 of the rule above. The result saturates to
  2^24 − 1, and every non-zero a of a slot with f = 0 saturates. The
  weights are written into the bundle buffer with the row's residuals, at
  the same two positions.

The first row of a vector selects from ``vec_i.la`` and later rows from a
copy of it (``la_q``), which is loaded whenever a vector is offered and no
row is pending. The selects and the stage registers' enables follow the
pending-row count rather than the pop, to keep ``root_ready_i`` off these
paths.

Buffers
~~~~~~~

Each bundle buffer also holds an ``hx_prior_t`` (2000 bits) and an
``hx_la_t`` (640 bits). The raw values of a member are placed in the cycle
after its pop, from ``la_q``, at the member's first pair (the running sum of
the slot's LLR pairs over the members before it). They are ORed into the
buffer, so the raw values at and beyond the LLR count must be zero (an
assertion). Only members after the first are shifted, and they belong to
jobs of at most four streams, so the shifter takes only the low 40 LLRs of
``la_q``. The first member's placement overwrites the buffer and clears
its priors, a cycle after the opening and a cycle before the first row
lands. The buffer is then neither offered nor written by an older bundle,
because it was free or its bundle was taken. ``root_pri_o`` and
``root_la_o`` are read from the output buffer like ``root_rec_o``, so they
stay stable while ``root_valid_o`` waits.

The feature added about 7,300 flops to the unit when it had two bundle
buffers: 2,640 in each buffer, 640 in ``la_q``, 576 in the column table
(flops, being below the size that goes to a macro), about 400 in the
conversion pipeline and the rest in the reciprocal and the slot factors. Synthesized alone (``make paths-hx_rot``),
the unit then had 62,990 cells, 9,649 of them registers, against 24,650 and
2,338 before. The estimate of the layout met the 2.5 ns clock in the slow
corner with 17 ps to spare, as before, on the existing path from
``vec_valid_i`` into the rotation products. No path of the conversion, the
placement or the reciprocal was among the worst paths that the run reported.
The third buffer (see Timing) adds 2,994 flops. The synthesis of
``make pnr-hx_rot`` gives the unit 72,244 cells on 4129b6f.

Timing
------

The issue stage takes one row a cycle with no gap between vectors or bundles,
so a bundle of R rows takes R cycles and the next can start in the following
cycle, for every R. An 8x8 vector or a full bundle is issued in at most 8
cycles. A job change costs no cycle when the next job has been dispatched by
the time the current job's last row is issued, because the new slot's top
row is read in that cycle.

A bundle holds its buffer from its first pop until the tree takes it, at
least R + 2 cycles, because its last row lands two cycles after its issue.
With two buffers the bundle after a one-row bundle would find neither buffer
free and start a cycle late. With three, a bundle opens in the buffer of the
bundle started three before it. The two bundles between have at least one
row each, so that bundle was started at least its own R + 2 cycles earlier
and can be taken, and its buffer reused, in that cycle.

At 8x8 the vector is popped in cycle t, its last row is issued in cycle
t + 7 and written in cycle t + 9, and root_valid_o rises in cycle t + 10.
That is the 10 cycles of the latency budget. The prior conversion lands
with the rows and the raw values are placed a cycle after the pop, so the
timing is the same for every job, with or without priors.

Assertions
----------

* A popped vector carries the job's tag, and a vector is popped only while
  a job is held.
* A dispatched job's tag equals the tag of the slot's last BcDesc beat.
* root_rec_o, root_bnd_o, root_pri_o and root_la_o stay stable while
  root_valid_o is high and root_ready_i is low.
* A bundle without ``prior`` offers zero priors and zero raw values.
* A popped vector of a prior job has no raw value of −128 and none at or
  beyond its LLR count.
* Every factor satisfies r·fn ≤ 2^31 < (r + 1)·fn, fn has its bit 15 set,
  and no load starts while the last one is being stepped.
* Every row issued by the conversion is one its stage registers were
  loaded for, and a prior column lies inside the vector's 80 LLRs.
* A bundle never has more than B members, and members·L never exceeds 16.
* A bundle opens only in a buffer with no row still to land, and both ring
  indices stay below three.
* The inputs obey the same stability rule (checked on dispatch_i and vec_i).
* Every issued row was read from the table in the cycle before.
* The register file asserts that no read meets a write of the same word.

Verification
------------

Rotation is tested together with the context store by the unit testbench in
``dv/unit/ctx`` (``make test-ctx``), which compares every root record and
sideband with the model's ``rotate`` function, ``root_pri_o`` with
``prior_levels`` and ``root_la_o`` with ``bundle_la``, and checks the bundle
rules and timing above. Its first tests are listed in ``doc/context.rst``.
In those, no set has the prior option. The tests below add it. Vectors of
prior jobs carry random L_A from −127 to 127 on their B positions.

============  ==================================================================
test          content
============  ==================================================================
tail_switch   the jobs of sizes, then a one-stream job of 17 vectors and a
              two-stream job, so a one-member bundle after a full one meets a
              job change, with the bundle timing of sizes
prior_sizes   the jobs of sizes with the option on in every set, with the
              8x8 latency and bundle interval checked
prior_switch  prior and plain jobs in turn at every stream count, each ending
              in a one-member bundle, timing checked
prior_mix     600 random jobs, 60 % with the option, half of the others with
              non-zero ``vec_i.la``, random stalls; f = 0, every exponent e
              from 0 to 31 and a saturated weight must each be compared
prior_gather  bundles of up to four streams gather members of prior jobs while
              the tree is ready for 3 cycles in 150
prior_reset   reset in mid-traffic of prior and plain jobs four times, new
              traffic from the first cycle after reset
============  ==================================================================

The testbench allows max(R, 2) cycles between the roots of consecutive
bundles for a bundle of R rows. tail_switch applies this at a job change
after the one-member bundle that ends a one-stream job, where the next job's
first bundle has 8 rows. The testbench uses the flop build of the Q1^H
table. The macro build, whose model returns random bits wherever the read
data is undefined, is run at the top level by ``make test-macro``.
