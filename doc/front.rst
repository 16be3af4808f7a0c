Front end, configuration sets and registers
===========================================

hx_front turns the s_axis packets into three in-order streams: one channel
per job for QR, one raw vector per received vector for rotation (with its a
priori LLRs in a prior job), and one end-of-job record per job for the output
formatter. hx_cfg holds the eight
configuration sets, the staging registers and a reference count per set.
hx_regs is the APB4 slave and holds control, status, counters, the error log
and the interrupt. Packet formats, the register map and the outcome of
requests that meet are fixed by ``interface.rst``. This note gives the design
and the readings we took where that document leaves a choice.

Front end
---------

The parser takes one beat a cycle and tracks its place in the packet (header,
channel column, noise, vector, prior, drop). It is split in two files:

* ``hx_front`` holds the parser, the header checks, the tag counter, the
  channel buffer and the end-of-job queue;
* ``hx_front_rawbuf`` holds the raw vector buffer and its read-side prefetch.

Header acceptance
~~~~~~~~~~~~~~~~~

The header beat is registered when it is taken, and the header is accepted in
the next cycle. In that cycle we check the named set as it stands, raise
``hdr_evt_o``, assign the tag, copy the set into the job descriptor and, when
no rule fails, raise ``take_valid_o``. The checks therefore start from flops,
and the reference is taken in the same cycle the fields are copied, which is
what the commit rules need. A beat that arrives in the acceptance cycle is
the first channel beat, or is dropped if the header has just been rejected.

The rules that read only the header (count, reserved bits and TLAST) are
evaluated on the header beat itself. A header that passes them leaves a
one-hot flag for its set (``take_arm_q``). The rules that read only the set
(the enable bit and the shape) are evaluated by hx_cfg when the set is
committed, and it keeps the result as one bit per set (``set_ok_o``),
written by the same commit as the set itself. In the acceptance cycle
``take_valid_o`` is the AND-OR of ``take_arm_q`` with ``set_ok_i``, two
registered values.

The set check cannot be registered inside the front end. A commit that
completes in the cycle the header beat is taken lands before the header is
checked, and the front end sees a commit only through ``sets_i``, so a check
registered from ``sets_i`` would lag that commit by one cycle. The take pulse
cannot wait for it either, because a commit in the acceptance cycle must meet
the reference and be refused. A bit registered beside the committed set has
neither problem, because it changes on the same edge as the set.

In the acceptance cycle a header is rejected exactly when it takes no
reference, so the parser state, the first channel beat and the completion of
a rejected job's bank also follow the take pulse. The status code and the
descriptor still come from the full rule list below, formed from ``sets_i``,
and travel only as data. Two assertions keep the two forms together: the
take pulse must equal an OK status, and ``set_ok_i`` must equal the check of
``sets_i`` for every set in every cycle out of reset. No cycle at the ports
has moved.

Header rules are checked in code order and the lowest failing code is kept:

====  ===========  =========================================================
code  name         rule
====  ===========  =========================================================
3     DISABLED     the set's enable bit is clear
4     COUNT        the count field is 0 or above 64
5     RESERVED     any of bits 7:3, bit 15 or bits 255:32 is set
6     SHAPE        streams 0 or above 8, antennas below streams or above 8,
                   a modulation code above 4 on a stream below the stream
                   count, or any of the six K fields 0 or above 16
7     SHORT        TLAST on the header beat
====  ===========  =========================================================

Tags count accepted headers modulo 256, rejected ones included, from 0 after
reset.

Channel buffer
~~~~~~~~~~~~~~

Two banks in flops each hold eight columns of eight antennas and a job
descriptor. A header beat is taken only while a bank is free, and the header
claims it. A bank is offered to QR once it is complete:

* at acceptance, for a header that is rejected;
* on the noise beat, with σ² clamped to code 16 and the clamp flag set when
  the code is below 16;
* on a channel or noise beat that carries TLAST, with the status changed to
  SHORT.

Banks are offered in the order they were claimed. ``chan_o`` drives zero for
columns at and above the stream count, antennas at and above the antenna
count, and every column of a rejected job, so QR never sees stale data.

A priori LLRs
~~~~~~~~~~~~~

The LLR count B of a job (the sum over streams o below n of 2·(mod[o] + 1))
is formed from the job's copy of its set on the noise beat and kept for the
job. A job whose copied set has the prior option expects ⌈B/32⌉ prior beats
after every vector beat. A down-counter of the bytes still due for the
current vector is loaded with B on the vector beat and falls by 32 on each
prior beat, so the last prior beat is the one that finds 32 or fewer bytes
due. No divider is needed, and the same counter gives the byte mask.

Each prior beat is cleaned as it is written: a byte at or beyond B is written
as zero, and the code −128 as −127. The third prior beat of an 80-LLR vector
therefore holds zeros in bytes 16 to 31, and the buffer drops them on the
way out.

Raw vector buffer
~~~~~~~~~~~~~~~~~

The buffer holds 512 entries on two 256x256 one-port macros
(``hx_sram_sp``), entry e in bank e mod 2 at word e/2. A vector beat takes one
entry, with antennas at and above the set's antenna count written as zero.
Each prior beat takes one more entry directly after its vector's, since the
macro word holds exactly 32 prior bytes. A vector and its prior entries form
one item. There is no other store for priors, so the buffer holds from 128
vectors (8x8 1024-QAM with priors) to 512 (any job without priors).

Beside the macro, a 256x11 register file per bank (``hx_rf_1r1w``) holds
the entry's side bits:

=======  =====  ============================================================
field    bits   meaning
=======  =====  ============================================================
tag      8      job tag
job_end  1      the item is the job's last; read from the item's last entry
last     1      the entry ends its item
prior    1      the job carries a priori LLRs
=======  =====  ============================================================

The side file (2,816 bits a bank) stays in flops in both builds.

Reads are issued from registered state only: a read starts whenever the
buffer is not empty and the four-item output FIFO, counting the read in
flight as a push, has room. Three items would cover the read latency, and
the fourth keeps the FIFO pointers a power of two. A read that does not end
its item is counted as well, which costs a read slot only while the FIFO is
nearly full. A write that falls in the bank being read waits a cycle with
s_axis_tready low, so the read always wins. Because neither decision looks
at ``vec_ready_i``, s_axis_tready never depends on it in the same cycle.

A read's word arrives in the cycle after the read, the only cycle in which
the macro defines it. The vector word and the first two prior words of an
item are held in flops until the item's last entry arrives, and the whole
item is pushed into the output FIFO in that cycle. Prior words that the item
did not reach (the job has no priors, or TLAST cut them) leave as zero.
``job_end`` and the tag are taken from the last entry. Nothing is taken from a
bank in a cycle after a write or an idle cycle. The output FIFO keeps
``vec_valid_o`` and ``vec_o`` on flops (a 4:1 select).

The buffer reads one entry a cycle, so it delivers at most one item every
1 + ⌈B/32⌉ cycles, and one vector a cycle for jobs without priors when the
consumer takes every cycle. A vector is offered as soon as its last entry
has been read and never waits for the next vector. With the buffer empty,
``vec_valid_o`` rises in the third cycle after the one in which the item's
last beat is accepted (write, read, push), so the front end and buffer use 3
of their 4 cycles of the latency budget, with or without priors. The unit
bench measures this figure for 8x8 1024-QAM, 4x4 1024-QAM and 1x2 QPSK with
priors and 8x8 1024-QAM without.

An item carries ``job_end`` when it is the last one the job delivers: the
declared last vector, or the vector whose vector or prior beat carries an
early TLAST.

Synthesis of ``hx_front`` alone at the slow corner with the unit constraints
(``make paths-hx_front``, four cell draws) gives 62,011 to 62,469 cells and
16,455 registers on 2c67936, against 46,500 and 12,039 before the priors
were added. The added registers are mostly the item words of the output FIFO
(4 x 641 bits), the held words of the item being read (769 bits) and the two
new side bits of every entry (1,024 bits). No path through the prior logic
is among the 20 latest endpoints. The slack of the take pulse's path in the
estimate of the layout, over the four draws (``PATHS_SEED`` 0 to 3), is:

========================================================  =======  ==============  ==========================
take pulse                                                commit   from            slack (ps)
========================================================  =======  ==============  ==========================
selected from the header status                           f6fe64b  ``sets_i``      −12.4, 3.3, 6.6, −3.2
AND-OR of ``take_arm_q`` and the set checks               0ee1768  ``sets_i``      2.3, −0.5, 3.4, 2.3
AND-OR of ``take_arm_q`` and ``set_ok_i``                 31cd029  ``set_ok_i``    230.4, 235.5, 233.2, 228.0
the same, with the rejection taken from the take pulse    2c67936  ``set_ok_i``    214.7, 225.7, 211.9, 215.4
========================================================  =======  ==============  ==========================

The rows of 31cd029 and 2c67936 were measured with ``make paths-hx_front
UNIT_PATHS="set_ok_i* take_valid_o sets_i* take_valid_o"``. In draw 0 of
2c67936 the path holds 189 ps from port to port, of which the input buffer
takes 43 ps and the four cells of the AND-OR 146 ps. In the detector
``set_ok_i`` comes straight from a register of hx_cfg.

With 31cd029 the latest path of draw 0 ran from ``sets_i`` through the live
status code into the write enable of the channel bank (``bank_h_q``,
14.3 ps), so 2c67936 takes the rejection of the acceptance cycle from the
take pulse. On 2c67936 the latest path of every draw runs from the register
``out_bank_q`` to ``chan_o``, with 41.2, 40.6, 38.0 and 88.1 ps of slack.
The latest path from an input to a register runs from ``sets_i`` to the
status field of the end-of-job queue in draws 0, 1 and 3 (156.6, 73.1 and
204.1 ps) and from ``set_ok_i`` to ``bank_h_q`` in draw 2 (135.5 ps). The
unit layouts are in the sign-off notes.

End-of-job queue
~~~~~~~~~~~~~~~~

The record is pushed in the cycle after the packet's last beat. The queue is
32 records deep. A header beat is taken only while a record slot is free
counting the packets that are still open, so the push never finds the queue
full.

=======================================  =========  =========  =========  =======  =========
case                                     status     delivered  holds_ref  clamped  prior_cut
=======================================  =========  =========  =========  =======  =========
declared count delivered                 OK         declared   1          as set   0
early TLAST on a vector beat, no priors  TRUNCATED  received   1          as set   0
early TLAST on a last prior beat         TRUNCATED  received   1          as set   0
TLAST inside a vector's priors           TRUNCATED  received   1          as set   1
beats after the declared count           OVERLONG   declared   1          as set   0
header rejected (codes 3 to 7)           code       0          0          0        0
TLAST on a channel or noise beat         SHORT      0          1          0        0
=======================================  =========  =========  =========  =======  =========

TLAST inside a vector's priors means TLAST on the vector beat of a prior job
or on any of its prior beats but the last, and it cuts the job even on the
declared last vector. For a prior job, the beats after the declared count are
those after the last prior beat of the declared last vector. ``delivered``
counts the vectors detected, the cut vector included.

Tag, set, group and declared count are always the header's. ``report`` is
the report option (SHAPE bit 17) of the set as copied at the header, for a
job that ends OK, TRUNCATED or OVERLONG, and zero for every other status, so
a rejected or SHORT job never asks the output formatter for a report.

s_axis_tready
~~~~~~~~~~~~~

s_axis_tready is low in these cases only:

* while reset is asserted and in the first cycle after it ends (a flop
  cleared by reset);
* on a header beat while ``in_en_i`` is low, both channel banks are taken or
  the end-of-job queue has no free slot;
* on a kept vector or prior beat while the raw vector buffer is full or the
  beat falls in the bank being read.

Channel, noise and dropped beats are never held.

Configuration sets
------------------

hx_cfg keeps the staging set and the eight live sets in flops, all reset to
the values of ``interface.rst``. A staging write replaces one staging word. A
commit copies the whole staging set into the live set in one cycle.

The commit also writes the set's check bit from the staging set, in the same
cycle and under the same enable. The bit is set when the set is enabled and
passes the SHAPE rule of the header checks. Its reset value is the check of
the reset set, which is zero because a set resets disabled. hx_cfg exports
the bits on ``set_ok_o`` beside ``sets_o``, and an assertion requires every
bit to equal the check of its committed set.

========  ========  =========  ===================================================
port      width     direction  meaning
========  ========  =========  ===================================================
sets_o    8 sets    out        the committed sets (``hx_cfg_t``)
set_ok_o  8         out        bit s is set when set s is enabled and has a valid
                               shape, registered with the set
========  ========  =========  ===================================================

The bits are a separate port rather than a field of ``hx_cfg_t``, because
that struct is the one configuration struct of the package. It is copied
into every job descriptor, channel and context, where the bit would be
redundant, and it mirrors the register layout of a set.

Each set has an 8-bit reference count. It rises on ``take_valid_i`` and falls
on a done pulse whose record has ``holds_ref`` set. A commit is refused when
the count before this cycle's change is not zero, or when a header that takes
the set is accepted in the same cycle. The refusal is returned at once on
``cfg_rsp_o.refused``, so the register block can return pslverr in the same
access phase.

hx_regs and hx_cfg are joined by two structs from ``hx_pkg``:

============  ===========  ==================================================
struct        direction    fields
============  ===========  ==================================================
hx_cfg_req_t  regs to cfg  staging write and word index, commit, write data,
                           read select (staging or set number) and word index
hx_cfg_rsp_t  cfg to regs  read word, refused, locked bit per set
============  ===========  ==================================================

Registers
---------

hx_regs completes every access in its access phase with no wait states,
except that pready is held low for the first cycle after the internal reset
ends. Write side effects take place only in a completing access phase that
returns no error.

* ID, CTRL, IRQ_ENABLE and the staging and set words are selected in the
  setup phase and held for the access phase, because only an APB write can
  change them. This keeps the set read-back mux off the paddr to prdata path.
* The word address, the strobe check, the COMMIT decode, the read direction
  and pwdata are also taken in the setup phase. In the access phase pslverr
  depends on the APB inputs only through psel and penable, and prdata on none
  of them. The other words are still read as they stand in the access phase.
* STATUS.BUSY is set while any job is in flight, and bits 15:8 count those
  jobs. A job enters the count when its header is accepted. It leaves on its
  done pulse, or, when its end-of-job record has ``report`` set, on
  ``report_evt_i``, which marks the acceptance of its report beat on m_axis.
  The output formatter never accepts a status beat and a report beat in one
  cycle, and an assertion checks it. The set reference is still released on
  the done pulse.
* Reading CNT_NODES_LO or CNT_KSUM_LO copies bits 63:32 of the counter as
  they stood before this cycle's increment into the register read at
  CNT_NODES_HI or CNT_KSUM_HI. CNT_CLR also clears the copies.
* A done pulse with a status other than OK raises ERR and counts in
  CNT_ERRORS. It is pushed into the error log when the log has room or a pop
  happens in the same cycle, and otherwise it is dropped and raises LOG_OVF.
* ERRLOG_POP reads zero when the log is empty, and the read then pops nothing.
* irq is a flop that follows (IRQ_STATUS & IRQ_ENABLE) as they will stand
  after the current cycle, so it changes on the same edge as the registers.

Readings of the specification
-----------------------------

Where ``interface.rst`` leaves a choice, we took these readings:

* A header with TLAST that passes the field rules is rejected with SHORT and
  takes no reference. A job whose header was accepted and whose TLAST comes on
  a channel or noise beat is also SHORT, but it keeps the reference taken at
  acceptance until its done pulse, with ``holds_ref`` set.
* Only a header that takes a reference blocks a same-cycle commit. A rejected
  header names a set but never holds it, so the commit proceeds.
* The six K fields are all checked for SHAPE, whatever the K policy.
* The descriptor of a rejected job carries the named set as it stood at the
  header, and zero σ² and H. Only ``holds_ref`` says whether the job holds
  the set.
* COMMIT uses bits 2:0 of the written value and ignores the rest. A COMMIT
  write with a partial pstrb is a strobe error, changes nothing and is not a
  refusal.
* COMMIT, being write-only, reads zero without an error.
* One APB access is handled a cycle, so a REFUSED write-1 can never meet a
  refusal of the same set.
* A prior job whose vector is cut by TLAST on its vector beat still delivers
  the vector with ``prior`` set and every L_A zero, so rotation treats it as
  a vector of a prior job with no priors.
* The prior-cut flag is zero for every status other than TRUNCATED, so a job
  that ends SHORT in its channel or noise beats never sets it.
* The prior bytes of an overlong job's dropped beats, and of every beat of a
  rejected job, are never stored.

Verification
------------

The testbench in ``dv/unit/front`` drives hx_front, hx_cfg and hx_regs
together, built with Verilator (``--binary --timing --assert``), with fixed
seeds. ``make test-front`` builds and runs it. Its expected values come from a
job model in the testbench written from ``interface.rst``, which predicts every
channel, vector and end-of-job record from the packet and the set. For every
job the bench also calls the reference model's header check, noise clamp and
register layout (``dv/model``) through DPI and requires them to agree. Done
pulses stand in for the output formatter and are played back from the
end-of-job records. The bench covers:

* every register's reset value, read-only and write-only behaviour, partial
  strobes, unmapped addresses and field widths;
* every header code, code priority, TLAST on the header, on each channel
  beat and on the noise beat, truncated and overlong jobs, and σ² codes 0, 1,
  15, 16, 17 and the maximum;
* both channel banks full with a third header held;
* a full raw vector buffer that drains at one vector a cycle, and streaming
  through bank conflicts at full input rate;
* prior jobs at every stream count with each modulation on all streams and
  with mixed modulations, random L_A with −128 codes, and garbage in the
  bytes at and beyond B that must read as zero;
* TLAST on the vector beat and on every prior beat of the first, a middle
  and the last vector at 8x8 1024-QAM, 4x4 1024-QAM, 1x2 QPSK and 8x8
  16-QAM, and one or three beats after the last prior beat;
* a full raw vector buffer of prior jobs under a stalled consumer at 8x8
  1024-QAM and 1x2 QPSK (512 entries plus four items read out), which then
  drains at one entry a cycle;
* streaming at full input rate through bank conflicts with priors at 8x8
  1024-QAM and 1x2 QPSK and without at 8x8, and the latency from each
  vector's last beat to ``vec_valid_o``;
* 300 jobs with and without priors in turn, with random TLAST positions,
  overlong jobs and backpressure on every sink;
* commit refusal, the commit meeting the last release, the commit meeting a
  header on the same set, and a rejected header that takes no reference;
* a commit of the named set that completes in the cycle its header beat is
  taken, and one that completes in the cycle before, each turning the set
  from accepted to accepted with other fields, from disabled or a bad shape
  to accepted, and back, with the take pulse checked in the acceptance cycle
  and SET_LOCK read once the job has left;
* in every cycle, the registered set checks of hx_cfg against the checks of
  the live sets, through the assertion in ``hx_front``;
* error log reads meeting a push when empty and when full, overflow, and the
  interrupt sources;
* counter reads meeting an increment, CNT_CLR meeting an increment, the
  64-bit counters across bit 32, and W1C meeting a new event;
* CTRL.IN_EN low in mid-packet;
* report jobs: the report bit of OK, OVERLONG and TRUNCATED jobs of a set
  with SHAPE bit 17, and its absence for SHORT jobs and for rejected jobs of
  sets that ask for a report, STATUS while report beats are held back after
  their status beats, and SET_LOCK released at the status beats;
* 400 random jobs with random errors and backpressure on every sink, with
  set 0 taking reports and report beats played back after their status
  beats;
* reset in mid-packet, also while a prior beat is taken, and an access in
  the first cycle after each reset.
