Interface
=========

hx_detector is a soft-output K-best MIMO detector with one clock, one
active-low asynchronous reset, a 256-bit AXI4-Stream input, a 128-bit
AXI4-Stream output, an APB4 register port and one level interrupt. This
document gives everything that is seen at those ports. The arithmetic that
turns a job into LLRs is in the datapath chapters (``front.rst``, ``qr.rst``,
``cond.rst``, ``context.rst``, ``rotation.rst``, ``tree.rst`` and
``llr.rst``), and the boundaries between units are in ``units.rst``.

Ports
-----

=================  =====  ======  ==================================================
port               dir    width   meaning
=================  =====  ======  ==================================================
clk                in     1       clock, about 400 MHz
rst_ni             in     1       asynchronous reset, active low
test_en            in     1       test mode, held low in functional operation
s_axis_tdata       in     256     input beat
s_axis_tvalid      in     1
s_axis_tready      out    1
s_axis_tlast       in     1       last beat of a job
m_axis_tdata       out    128     LLRs, a job status beat or a report beat
m_axis_tvalid      out    1
m_axis_tready      in     1
m_axis_tlast       out    1       last beat of a vector packet, a status beat or a
                                  report beat
m_axis_tkeep       out    16      byte enables
m_axis_tuser       out    16      tag, vector index and beat kind
psel               in     1       APB4
penable            in     1
pwrite             in     1
paddr              in     12      byte address, bits [1:0] ignored
pwdata             in     32
pstrb              in     4       must be all ones on a write
pprot              in     3       ignored
prdata             out    32
pready             out    1
pslverr            out    1
irq                out    1       level, high while an enabled source is pending
=================  =====  ======  ==================================================

Reset
-----

rst_ni is asserted asynchronously and released through a two-flop
synchronizer, so the internal reset ends on the second rising edge of clk
after rst_ni rises. While test_en is high the synchronizer is bypassed and
the internal reset is rst_ni itself, so it ends when rst_ni rises. While
rst_ni is low and until the internal reset ends,
s_axis_tready, m_axis_tvalid and pready are low, irq is low and
m_axis_tlast, m_axis_tkeep and m_axis_tuser are zero (m_axis_tdata is
undefined until the first beat). Every job in
flight, every counter, the error log, the configuration sets and the staging
registers return to their reset values. An APB access that starts in the
first cycle after rst_ni rises is held with pready low until the internal
reset has ended and then completes normally. The block has one clock domain,
so there is no partial reset.

Test mode
---------

test_en drives the test enable of every clock gate in the block. While it is
high every gated clock runs, so that scan reaches the flops behind the gates,
and the internal reset is rst_ni itself (see Reset). It must be held low in
functional operation and changed only while the block is idle or in reset.
Every register behind a gate also loads only on the gate's own enable, so it
keeps its value while test_en holds the gate open, and traffic run with
test_en held high gives the same output as with it low. We check this at the
top level, but it is not part of the functional contract.

Numbers
-------

H, y and σ² are given for constellations of unit average energy.

============  ==========================  ========================================
quantity      format                      notes
============  ==========================  ========================================
H, y          signed 16 bit, 11 fraction  value = code / 2048, range ±16
σ²            unsigned 24 bit, 18 frac.   value = code / 2^18, minimum code 16
LLR           signed 8 bit                −127 to 127, positive favours bit 0
κ threshold   unsigned 16 bit, 8 frac.    reset 10.0 (0x0A00)
LTV, HTV      unsigned 24 bit, 14 frac.   PED units, reset 0.75 and 3.0
LLR scale     unsigned 8 bit, 4 frac.     reset 2.0 (0x20)
============  ==========================  ========================================

A σ² code below 16, zero included, is replaced by 16 and the job's status beat
carries the clamp flag. Detection goes on.

Input packets
-------------

A job is one packet on s_axis, closed by TLAST. With n the stream count and
m the antenna count of the named configuration set, it holds:

#. one header beat;
#. n channel beats, beat c holding column c of H (stream c);
#. one noise beat;
#. 1 to 64 vector beats, one received vector each, each followed by its
   prior beats when the set has the prior option (see A priori LLRs).

Header beat:

========  ============  ===============================================
bits      field         rule
========  ============  ===============================================
2:0       set           configuration set, must be enabled
7:3       reserved      must be zero
14:8      count         declared vector count, 1 to 64
15        reserved      must be zero
31:16     group         tone-group identifier, returned in the status
255:32    reserved      must be zero
========  ============  ===============================================

Channel and vector beats carry antenna a in bits [32a+31:32a], with I in the
low half and Q in the high half. Antennas at and above m are ignored. The
noise beat carries σ² in bits [23:0], and its other bits are ignored.

A header that fails a rule, or that names a set whose own fields are out of
range (streams 0 or above 8, antennas below streams or above 8, a used
stream's modulation code above 4, a K field of 0 or above 16), rejects the
job. The rest of the packet is dropped through TLAST and the job gets one
status beat. The same happens when TLAST arrives on a header, channel or noise
beat. A job whose TLAST comes on a vector beat before the declared count has
its received vectors detected and reports truncation. Beats after the declared
count are dropped through TLAST and the job reports overlong.

A priori LLRs
~~~~~~~~~~~~~

A job whose set has the prior option (SHAPE bit 18) carries the a priori LLRs
L_A of each vector in ⌈B/32⌉ prior beats (one to three) that follow the
vector's beat, B being the vector's LLR count. Byte k of prior beat j is the
L_A of output position 32j + k, in the order and format of the output packet
(see Output packets): signed 8 bits, positive favouring bit 0. Bytes at and
beyond B are ignored, and the code −128 is read as −127. A zero L_A means no
prior for that bit.

A vector of such a job is complete at its last prior beat. It is detected
with its priors and is never held back for the next vector. TLAST may come
early in two places:

* on a vector beat or on any of its prior beats but the last, the vector is
  still detected, with the priors that did not arrive read as zero. It is
  the job's last vector, the job reports TRUNCATED (also when the vector was
  the declared last one), and the status beat's prior-cut flag is set;
* on the last prior beat of a vector before the declared count, the vector
  is complete and the job reports TRUNCATED without the flag, as a job
  without priors does on a vector beat.

Beats after the last prior beat of the declared last vector are dropped
through TLAST and the job reports overlong. A job whose set has the prior
option off has no prior beats and is detected exactly as before.

The input port takes one beat a cycle, so a prior job delivers at most one
vector every 1 + ⌈B/32⌉ cycles:

======================  ===  ===========  ==============================
shape                   B    beats        vectors per cycle, at most
======================  ===  ===========  ==============================
8 streams, 1024-QAM     80   4            1/4
8 streams, 16-QAM       32   2            1/2
4 streams, 1024-QAM     40   3            1/3
4 streams, 256-QAM      32   2            1/2
1 or 2 streams, any     ≤20  2            1/2
======================  ===  ===========  ==============================

Shapes of one and two streams are therefore limited by the input when the
tree could take more than one vector every two cycles.

The detector adds to each candidate's distance the max-log prior penalty of
its bits: a bit whose label disagrees with the sign of its L_A costs the
magnitude of its L_A, and any other bit costs nothing. With all priors of a job zero, the output
is bit for bit that of the same job without the prior option. The LLRs that
leave are a posteriori LLRs, or, with the extrinsic option (SHAPE bit 19),
extrinsic LLRs, the a posteriori value less the a priori one (see Output
packets). The extrinsic option has no effect without the prior option.

Output packets
--------------

Every detected vector leaves as one packet of ⌈B/16⌉ beats, where B is the
vector's LLR count (the sum over streams of the bits per symbol). Byte k of
beat j carries LLR 16j + k. LLRs are in original stream order, and within a
stream the I bits come first and then the Q bits, each most significant bit
first. The bit labels follow the IEEE 802.11 Gray mapping: on each axis the
PAM levels −(P−1), …, P−1 carry the Gray codes of 0, …, P−1 (gray(u) =
u xor u>>1). m_axis_tkeep is all ones except on the last beat, where it
covers the remaining LLRs from byte 0 upward.

Each LLR is the max-log a posteriori LLR L_APP of its bit over the detector's
final candidate list, saturated to ±127, or the clip value of the set when
the list holds only one value of the bit. Its sign agrees with the vector's
hard decision, the candidate of least metric. For a job with both the prior
and the extrinsic option, a bit whose list holds both values carries instead
the extrinsic LLR, formed from the unsaturated a posteriori value less L_A
and saturated once (exact arithmetic in ``llr.rst``), and its sign may
differ from the hard decision. A bit with one value in the list carries the
clip value with that value's sign in both cases.

Every job, accepted or rejected, leaves exactly one status beat after its
last vector packet and before the next job's first vector packet. Jobs leave
in arrival order, and vectors in arrival order within a job. An accepted job
(status OK, TRUNCATED or OVERLONG) whose set has the report option on also
leaves one report beat, directly after its status beat (see Quality report).

m_axis_tuser:

========  ============  ===============================================
bits      field         meaning
========  ============  ===============================================
7:0       tag           job tag, assigned in arrival order modulo 256
13:8      index         vector index inside the job, 0 on a status beat
14        status        the beat is a job status beat
15        report        the beat is a quality report beat
========  ============  ===============================================

Status beat (m_axis_tlast and all of m_axis_tkeep set):

========  ============  ===============================================
bits      field         meaning
========  ============  ===============================================
7:0       tag           job tag
11:8      status        status code below
12        clamped       σ² was clamped to the minimum code
13        prior cut     TLAST cut the prior beats of the last vector
22:16     delivered     vectors detected
30:24     declared      vector count from the header
47:32     group         tone-group identifier from the header
50:48     set           configuration set from the header
127:51    reserved      zero
========  ============  ===============================================

Fields of a rejected job that the header did not supply are zero.

======  ===========  ===========================================================
code    name         meaning
======  ===========  ===========================================================
0       OK           all declared vectors detected
1       TRUNCATED    TLAST on a vector beat before the declared count, or
                     inside the prior beats of a vector (see A priori
                     LLRs)
2       OVERLONG     beats after the declared count, dropped through TLAST
3       DISABLED     the named set is not enabled, job rejected
4       COUNT        declared count is 0 or above 64, job rejected
5       RESERVED     a reserved header bit is set, job rejected
6       SHAPE        the named set's own fields are out of range, job rejected
7       SHORT        TLAST on the header, a channel beat or the noise beat,
                     job rejected
======  ===========  ===========================================================

When several header rules fail, the lowest code from 3 upward is reported.

Quality report
--------------

The report beat is a packet of one beat with m_axis_tlast and all of
m_axis_tkeep set and m_axis_tuser = {1'b1, 1'b0, 6'd0, tag}. It is sent for
every accepted job whose set has SHAPE bit 17 set when the header is
accepted, and for no rejected job. It follows the job's status beat with no
other beat between them, and with m_axis_tready high it is offered in the
cycle after the status beat is accepted. The status beat of such a job waits until the report
is ready, and with m_axis_tready high it leaves at most 8 cycles without a
beat after the job's last vector packet.

========  ============  ===============================================
bits      field         meaning
========  ============  ===============================================
8k+7:8k   SNR_k         SNR code of original stream k, k = 0 to 7
64+8k+7:  EVM_k         EVM code of original stream k, k = 0 to 7
64+8k
========  ============  ===============================================

Bytes of streams at and beyond the job's stream count are zero. For a stream
k detected in column d of the sorted QR:

* SNR_k stands for 10·log10(r_dd²/σ² − 1) dB, with r_dd the real diagonal
  of R of [H; σI] and σ² the job's clamped noise variance, the unbiased
  post-detection SINR of the stream. The code is 4·(SNR + 10), so code 0 is
  −10 dB or less and code 255 is +53.75 dB or more.
* EVM_k stands for 10·log10(Σ_v ‖e_v‖² / (N·r_dd²)) dB over the N vectors
  the job delivered, with e_v = ŷ_v − R ŝ_v the error of vector v's hard
  decision ŝ_v (the candidate of least metric, which for a prior job includes
  the prior penalties) in the stream's row,
  in unit-energy units. The code is 4·(EVM + 60), so code 0 is −60 dB or less
  and code 255 is +3.75 dB or more.

A value that is not finite saturates: r_dd² ≤ σ² (a zero column among them)
gives SNR code 0, and an error sum of zero (noiseless vectors) gives EVM
code 0. Both codes are computed exactly as ``quality.rst`` gives, and the
test model forms the same bits.

Configuration sets
------------------

There are eight sets. Each job names one, and its fields are copied when the
header is accepted, so every vector of a job is detected under exactly one
version of a set. A header is accepted in the cycle after its beat is taken on
s_axis, so a commit that completes in the cycle the header beat is taken lands
first and the job takes the new version. A set is referenced from the acceptance of a header that
names it, unless that header is rejected, until the job's status beat has
been accepted on m_axis.

Software writes a new version of a set into the staging registers, then
writes the set's number to COMMIT. The commit copies every staging field into
the set in one cycle. A commit to a referenced set is refused: pslverr is
returned, the set is unchanged, the set's bit in REFUSED is set and the
REFUSED interrupt source is raised. When a commit and a header naming the same
set meet in one cycle, the header wins: the job takes the old fields and its
reference, and the commit is refused. Staging writes are never refused.

Registers
---------

All registers are 32 bits. Accesses complete with no wait states after reset.
A write with pstrb other than 4'b1111, a write to a read-only register and any
access to an unmapped address return pslverr and change nothing. Unmapped
reads return zero.

=======  =============  ====  ===========  =========================================
offset   name           type  reset        fields
=======  =============  ====  ===========  =========================================
0x000    ID             RO    0x48580102   [31:16] block name 0x4858, [15:8] major
                                           version, [7:0] minor version
0x004    CTRL           RW    0x00000001   [0] IN_EN, [1] CNT_CLR (write 1, reads 0)
0x008    STATUS         RO    0            [0] BUSY, [15:8] jobs in flight
0x00C    IRQ_STATUS     W1C   0            [0] ERR, [1] REFUSED, [2] LOG_OVF, [3] DONE
0x010    IRQ_ENABLE     RW    0            [3:0] as IRQ_STATUS
0x014    SET_LOCK       RO    0            [7:0] set is referenced
0x018    REFUSED        W1C   0            [7:0] a commit to the set was refused
0x01C    COMMIT         WO    0            [2:0] set to commit, reads 0
0x020    STG_SHAPE      RW    see below    [0] enable, [7:4] streams, [11:8] antennas,
                                           [13:12] K policy, [16] SIC enable,
                                           [17] quality report, [18] prior,
                                           [19] extrinsic
0x024    STG_MOD        RW    0x00249249   [3i+2:3i] modulation of stream i
0x028    STG_K          RW    0x000C020A   [4:0] fixed K, [12:8] K_low, [20:16] K_high
0x02C    STG_KGAMMA     RW    0x0002050A   [4:0] K at γ ≤ LTV, [12:8] K at
                                           LTV < γ ≤ HTV, [20:16] K at γ > HTV
0x030    STG_KAPPA      RW    0x00000A00   [15:0] κ threshold
0x034    STG_LTV        RW    0x00003000   [23:0] LTV
0x038    STG_HTV        RW    0x0000C000   [23:0] HTV
0x03C    STG_LLR        RW    0x00004020   [7:0] LLR scale, [14:8] clip value
0x040    CNT_JOBS       RO    0            status beats sent
0x044    CNT_VECTORS    RO    0            vector packets sent
0x048    CNT_ERRORS     RO    0            status beats with a code other than OK
0x04C    CNT_NODES_LO   RO    0            visited nodes [31:0], reading latches HI
0x050    CNT_NODES_HI   RO    0            visited nodes [63:32] as latched
0x054    CNT_KSUM_LO    RO    0            sum of chosen K [31:0], reading latches HI
0x058    CNT_KSUM_HI    RO    0            sum of chosen K [63:32] as latched
0x05C    CNT_KDEC       RO    0            K decisions
0x060    ERRLOG_STATUS  RO    0            [3:0] entries held
0x064    ERRLOG_POP     RO    0            [0] valid, [4:1] status, [12:5] tag,
                                           [15:13] set, [31:16] group; a read pops
0x100    SET0_SHAPE     RO    0x00000880   set 0, layout of 0x020 to 0x03C
...      ...            RO                 set s at 0x100 + 0x20·s
0x1FC    SET7_LLR       RO    0x00004020   set 7
=======  =============  ====  ===========  =========================================

STG_SHAPE and every SETs_SHAPE reset to 0x00000880: disabled, eight streams,
eight antennas, fixed K, SIC off, no report, no priors and a posteriori
output. The modulation codes are 0 QPSK, 1 16-QAM,
2 64-QAM, 3 256-QAM and 4 1024-QAM. The K policy codes are 0 fixed K,
1 channel K, 2 γ K and 3 the smaller of channel K and γ K.

Register fields are stored as written, and unused bits read as zero. CTRL.IN_EN
low holds s_axis_tready low from the next header onward, so a packet that has
started is always completed.

STATUS counts a job as in flight from the acceptance of its header until its
status beat has been accepted on m_axis, or, for a job that takes a report,
until its report beat has been accepted. BUSY is high while the count is not
zero, so software that waits for BUSY to fall never loses a report. The set's
reference is still released at the status beat.

Counters count up and wrap. CTRL.CNT_CLR clears all of them. CNT_NODES,
CNT_KSUM and CNT_KDEC count as the level engines decide, between a bundle's
rotation and its last leaf, so a clear while jobs are in flight keeps only the
part of their counts that comes after it. The other counters count at the
output, where a report beat counts neither as a status beat nor as a vector
packet. A visited node is
a child PED computed by a level engine, and a K decision is one engine's
choice of K for one bundle. The error log holds up to eight entries, one for
every status beat with a code other than OK, pushed when the beat is sent. A
push into a full log is dropped and raises LOG_OVF.

Interrupt sources are sticky. ERR is raised by every status beat with a code
other than OK, also when its log push is dropped. REFUSED is raised by every
refused commit, LOG_OVF by a dropped push and DONE by every status beat.
irq is high while (IRQ_STATUS & IRQ_ENABLE) is not zero.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - case in one cycle
     - outcome
   * - COMMIT and the acceptance of a header naming that set
     - header takes old fields, commit refused
   * - COMMIT and the status beat freeing the set's last reference
     - commit refused; it sees the reference count before the release
   * - ERRLOG_POP read and an error log push
     - read returns the head before the push; the pop makes room, so a push
       into a full log is kept
   * - counter read and its increment
     - read returns the value before it
   * - CNT_CLR and an increment
     - the counter reads 0 afterwards
   * - IRQ_STATUS or REFUSED write-1 and a new event on the same bit
     - the bit stays set
   * - SET_LOCK or STATUS read and the acceptance of a header
     - order free: the value before or after the header
   * - SET_LOCK or STATUS read and the acceptance of a status or report
       beat
     - order free: the value before or after the beat
   * - CTRL write clearing IN_EN and a header beat offered in the same cycle
     - the header is taken; a header offered in a later cycle is held
