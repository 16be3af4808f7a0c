Verification
============

The detector is tested at the top level by one C++ testbench in ``dv/tb/``
that drives the ports of ``hx_detector`` and checks every output beat against
the transaction-level model ``hx::Detector`` in ``dv/model/``. Units with a
bench of their own are tested in ``dv/unit/``. Both the model and the
testbench are written from ``interface.rst``, ``units.rst`` and
``rtl/hx_pkg.sv``, never from the RTL bodies.

Testbench
---------

The testbench is built once with Verilator (``--assert``, ``-Wall``,
``--x-initial unique``) and runs each test on fixed seeds, started with
``+verilator+rand+reset+2`` so that every flop without a reset begins at a
random value. The same sources build under the simulator's Verilator-compatible
mode (``make test-sim``).

Every cycle the testbench:

- drives s_axis from a queue of packets, withholding tvalid at random and
  keeping a beat stable until it is taken;
- holds m_axis_tready low at random and in bursts, and checks that an offered
  output beat stays unchanged until it is taken;
- runs APB4 accesses with a setup and an access phase, and random pprot;
- feeds the model, in this order, the input beat taken, the APB access
  completed and the output beat taken in that cycle, which is the order the
  interface gives for requests that meet in one cycle;
- holds a header beat back for one cycle and feeds it to the model at the
  start of the next cycle, ahead of that cycle's APB access, because a header
  is accepted in the cycle after its beat is taken. A commit that completes
  with the header beat therefore lands first, and a commit in the acceptance
  cycle is refused if the header names its set;
- compares irq with the model after the previous cycle's events;
- accepts either the value before or after the header for a STATUS or
  SET_LOCK read that completes in a header's acceptance cycle, and either
  the value before or after the beat for a STATUS read that completes in the
  cycle a status or report beat is taken. These are the cases the interface
  leaves in free order. Every other read must match the model exactly;
- checks that s_axis_tready, m_axis_tvalid, pready and irq are low and
  m_axis_tlast, m_axis_tkeep and m_axis_tuser are zero while rst_ni is low
  and until the internal reset ends. That is the second rising edge after
  rst_ni rises, or the rise of rst_ni itself where test_en is high, as the
  interface gives under Reset;
- drives test_en low from power-on, except in the test-mode tests, which
  change it only while rst_ni is low or while no packet is in flight and no
  APB access is open.

An output burst holds m_axis_tready low for a set number of cycles. A test
that runs the clock between its steps starts a burst at once. A test that
queues all its jobs before it runs the clock schedules each burst at a job
instead, and the burst starts in the first cycle in which a beat of that job
is offered. A burst started while jobs are only being queued would end
before any output exists. Scheduled bursts start one at a time in job order.
The log of a test with scheduled bursts gives how many were scheduled,
started and held an offered beat, and the cycles held, and the test fails
unless every scheduled burst started and held a beat.

CNT_NODES, CNT_KSUM and CNT_KDEC count as the level engines decide, while
the model counts a job's nodes and K decisions when it detects the job. After
a CNT_CLR that completes while any job is in flight (header accepted, status
beat not yet sent), the testbench stops comparing these three counters and
says so in the log. It compares them again after a CNT_CLR made with no job
in flight.

The model detects a job when its TLAST arrives, while the block may send a
vector's LLRs before that. Such beats wait in the testbench until the model has
produced them and are then compared in order, and a CNT_VECTORS read in the
meantime is corrected by the packets that have left early.

Besides the bit-exact comparison with the model, the testbench keeps its own
reading of the packet rules. It tracks the staging registers and the sets
through the APB writes it sees accepted, takes the set contents when a header
is accepted, and from them and the fault it injected derives the status code,
the delivered count, the beats per vector, tkeep, tlast, tuser and every
status beat field. Noise-free vectors are checked against the bits sent: the
sign of every LLR must match the Gray label of the transmitted symbol. A
watchdog fails the test when no beat moves for 20,000 cycles while traffic is
pending, and the end of every test reads STATUS, SET_LOCK, the counters, the
error log and IRQ_STATUS once traffic has drained.

Report beats are compared with the model like every other beat. The
testbench's own reading places them too: one report beat right after the
status beat of every accepted job whose set had the report option when its
header was accepted, and none after a rejected job or a job on a set without
the option. It checks the report beat's tuser, tlast and tkeep, the zero
bytes of streams at and beyond the job's stream count, and SNR code 0 for
the stream of a zero column. With m_axis_tready high in the cycle after a
report job's status beat, the report beat must be taken in that cycle.

For every accepted job the testbench counts the cycles without a beat
between its last vector packet and its status beat. It counts only where
m_axis_tready was high in every one of those cycles and the job's TLAST was
in before the last vector packet left, so that only the block can have held
the status beat back. A report job fails above 8 cycles, in every test.

With ``+report`` on the command line, every set that the testbench commits
through its set helper takes the report option, and with ``+prior`` every such
set takes the prior option, so that its jobs carry random priors.

A job on a set with the prior option carries ⌈B/32⌉ prior beats after each
vector beat, byte k of prior beat j holding the a priori LLR of output
position 32j + k. The generator writes the bits sent into the priors in one
of five ways per job:

- random codes over the whole byte range, −128 and 0 among them;
- strong priors, magnitudes from 112 to 127 with either sign, with 127 in about
  four bytes of ten and the code −128 in one;
- contrary priors, whose sign is opposite to the bit sent, magnitudes from 1 to
  127 and −128 for some bits 0;
- consistent Gaussian priors, μx + √(2μ)·n scaled by the set's LLR scale,
  with x = ±1 the bit sent, n standard normal and μ drawn per job from 0.5
  to 8;
- all zero.

Bytes at and beyond B are random in every kind. TLAST can be placed on the
vector beat or on any prior beat of a chosen vector, and the extra beats of
an overlong prior job end on any beat of its last extra vector. The
testbench reads the status code, the prior-cut flag and the delivered count
from where it put TLAST. The prior tests also run each packet through a
model of its own and fail if the model's status beat differs from that
reading. The latency of a prior job's vector is counted from its last prior
beat, or from its TLAST where TLAST cut it.

The noise-free check applies only to jobs without the prior option and to
a posteriori jobs with all priors zero, because a strong prior can outweigh
a noiseless channel. The model's own sign check (see ``qual_least_z``)
covers prior jobs as well. For a job without the extrinsic option every LLR
must agree in sign with the hard decision, the candidate of least metric
with its prior penalty. For an extrinsic job the signs are only counted,
since they may differ.

Channels are Rayleigh (unit-variance entries), diagonally dominant (for the
noise-free checks), full scale, or Rayleigh with one zero column. Lanes above
the antenna count, the unused bits of the noise beat and the data of idle
cycles are random.

Macro build
~~~~~~~~~~~

``make test-macro`` builds the same testbench with the macro guard
``HX_ASAP7_MACROS`` and the macro models in ``dv/macros/``, and runs the
lines of ``dv/tb/suite_macro.txt`` on it. The register files of the rotation
unit and the level engines and the one-port RAMs of the context store and
the raw vector buffer then run on models whose read data is random except in
the cycle after a read (see the RAM wrappers in ``units.rst``). A unit that
uses read data outside that cycle shows up as a mismatch with the model.

The selection is smoke, shapes, joblen, errors, reconfig, reset_mid, random,
case_backlog, case_backlog_full and idle_gaps on the seeds of the main
suite, test_mode and prior_test_mode on seeds 1 and 2, qual_stall on seed
1, whose ŷ FIFO and R store of the quality unit sit behind the RAM wrappers,
prior_shapes, prior_tlast and prior_full_buffer on seed 1, whose a priori
LLRs pass through the front end with their vectors, and prior_saturate on
seed 1, whose saturated partial distances pass through the parent arrays of
the level engines. On the macro build, prior_saturate seed 1 ran 12,253
cycles in 1.3 s. ``make test`` runs the selection as one of its unit
targets, beside the normal build, with logs in ``build/tb-macro/``.

Tests
-----

===================  ==============================================================
test                 what it checks
===================  ==============================================================
smoke                three 2x2 16-QAM jobs end to end
regs                 reset values, staging read-back, pslverr on a partial strobe,
                     a read-only or an unmapped address, interrupt sources and
                     W1C, a refused commit while a job holds the set, error log
                     fill, overflow and pop, CNT_CLR, CTRL.IN_EN
regs_traffic         register reads, W1C writes, CNT_CLR and commits at random points
                     of traffic with header errors; STATUS and the tree counters
                     are compared only once traffic has drained, the tree
                     counters only under the CNT_CLR rule above
in_enable            CTRL.IN_EN written low in the middle of a packet, which must
                     complete while the next header waits
shapes               every stream count 1 to 8 with antennas at and above it
                     (every pair under ``+full``), random modulation per stream
                     and random fixed K
kfixed               fixed K from 1 to 16 at 4x4 and 8x8
kpolicy              the four K policies with SIC off and on, at 8x8, 4x4 and 2x2,
                     some channels with a zero column
joblen               jobs of 1, 2, 17, 63, 64 and random lengths
noise_free           noise-free vectors at every modulation and stream count give
                     LLR signs equal to the bits sent
errors               every status code, each fault between good jobs on another
                     set, under 50% output backpressure
truncated_switch     a truncated 8x8 job followed by a 1x2 job on another set, and
                     the reverse, with tready low in 70% of cycles and held low
                     for 200 cycles from the first offered beat of each
                     truncated job. It fails unless a burst held a beat after
                     a vector of a later job on the other set was taken in
malformed_mid        malformed headers between good jobs on continuous input
reconfig             8x8 1024-QAM and 1x2 QPSK alternating between adjacent
                     jobs, single-vector jobs included, with tready low in 60%
                     of cycles and held low for 300 cycles from the first
                     offered beat of every fifth job, then new versions of
                     both sets. It fails unless a burst held an 8x8 1024-QAM
                     beat after a vector of a later 1x2 QPSK job was taken in
commit_race          commits to a set while its jobs are in flight, taken or
                     refused as the model decides
commit_header        a commit that changes one set meets a header on that set
                     or on another set, taken from three cycles before the
                     commit's access phase to four cycles after it, with jobs
                     of the old shape in flight on two other sets (see
                     Commits meeting headers below)
sigma_zero           noise codes 0, 1, 15, 16 and 17 and the clamp flag
low_snr              SNR from −10 to 0 dB at 8x8 1024-QAM, 4x4 256-QAM and 2x2
                     64-QAM with large K, so that partial distances saturate
clip_input           full-scale channels and vectors clipped at the input format
zero_column          channels with a zero column, with the channel-K policy
reset_mid            reset at a random point of traffic, an APB read in the first
                     cycle after reset, then new traffic
random               eight random sets and random faults, with tvalid withheld in
                     20% and tready low in 30% of cycles, and tready held low
                     for 50 to 500 cycles from the first offered beat of about
                     one job in twenty and of one more job drawn at random
test_mode            test_en high from before a reset to the end, with 96 jobs on
                     eight sets (8x8 under fixed and γ K, 4x4, 2x2 and 1x2
                     bundles, and 3x3 and 5x5), every K policy, SIC on some,
                     zero columns, truncated and overlong jobs and bursts of
                     output backpressure, all checked against the model as
                     with test_en low
test_mode_toggle     the same sets in twelve bursts, with test_en changed between
                     bursts once every job has drained and STATUS.BUSY reads
                     0, then a reset in mid-traffic that changes test_en while
                     rst_ni is low
test_mode_reset      an APB read of ID or write of IRQ_ENABLE that starts 0, 1
                     or 2 cycles after a reset released with test_en high and
                     with it low. With test_en high it must wait as long as the
                     same access with no reset before it, and with test_en low
                     also for each synchronizer edge still to come. Then resets
                     that change test_en while rst_ni is low, both ways, and
                     resets in mid-traffic with test_en high, each with a job
                     offered and an access made in the first cycle after it and
                     the traffic after it checked against the model. It fails
                     unless a reset with test_en high met a job in flight.
                     Seeds 1 to 4
idle_gaps            jobs at 8x8 (fixed K = 10, and γ K with SIC), 4x8, 4x4, 2x2
                     and 1x2, separated by idle gaps of 1 to 1,500 cycles, half
                     of them with their vectors spread by gaps of 0 to 64
                     cycles, with m_axis_tready held low for 1 to 700 cycles
                     while jobs are in the engines and now and then a full
                     drain. The rotation unit and the level engines read their
                     register files after idle periods of every length
slot_switch_dense    short jobs of 1 to 3 vectors on eight sets, one for each
                     stream count (1x1 and 1x2 in turn), with every modulation,
                     five sets at fixed K from a counter over 2 to 16 and three
                     under the channel, γ and smaller-of-both policies, SIC on
                     some. Each train is a long job on a set of five or more
                     streams, which holds the engines while preprocessing loads
                     the slots of the 7 to 10 short jobs queued behind it. Six
                     phases of new sets, each with five trains and twelve short
                     jobs alone, all queued back to back; the odd phases run with
                     tready low in 10 to 50% of cycles and held low in bursts
slot_reuse           rounds of 40 short jobs, each on a set whose shape differs
                     from that of the previous job in its detection slot, with a
                     few rejected jobs between them. One round in three holds
                     m_axis_tready low until the input is in, so that more than
                     eight jobs are in flight and every load then waits for a
                     done pulse, and fails unless it saw them. The other rounds
                     run with bursts of backpressure or with none
reset_then_switch    ten resets a run, each while jobs are in flight, with an APB
                     access in the first cycle after it. A one-vector job follows
                     as soon as its set is committed again, on a shape other than
                     that of the last job sent before the reset, then a job on
                     another set and one on each further set as it is committed,
                     then short jobs. It fails unless every reset met a job in
                     flight
case_bias            ``bias_1x1_16qam``: the LLR signs the case file states, so
                     that the amplitude LLR favours the outer level
case_pass_through    ``pass_through_8x8_6x8``: one vector packet per job, the
                     six-stream packet after the 8x8 packet
case_zero_column     ``kappa_zero_column``: the model's context of the job is
                     singular with channel K equal to K_high, and the block's
                     LLRs match the model
case_backlog         ``backlog_1x2_then_8x8``: the tree idle bound after the
                     backlog (see below)
case_backlog_full    ``backlog_full_1x2_then_8x8``: the raw vector buffer full
                     before the 8x8 header, and the tree idle bound after it
perf_t1_8x8          target 1 at 8x8, fixed K = 10, 16-vector jobs
perf_t1_4x4          target 1 at 4x4
perf_t2_latency      target 2 with the context resident, and the first vector of
                     a job after an idle period
perf_t4_switch       target 4 for 8x8, 4x4, 2x2, 1x2 and 8x8 1024-QAM to 1x2 QPSK
perf_t1_8x8_1024     target 1 at 8x8 1024-QAM, and the input beats a cycle over
                     the run
perf_t1_4x4_1024     target 1 at 4x4 1024-QAM, and the input beats a cycle
perf_t2_8x8_1024     target 2 at 8x8 1024-QAM, and the first vector of a job
                     after an idle period
qual_shapes          every shape n x m with n ≤ m and reports on, one modulation
                     on every stream (all five in turn) or one per stream, a
                     job of several bundles and one of: truncated, overlong, a
                     zero column, a noise code of 0 to 15, noiseless vectors, a
                     single vector. Then at every modulation a 1x1 job with
                     h = 4, σ² code 16 and noiseless vectors, 2x2 jobs at
                     −10 dB and with clipped vectors, for the ends of the codes
qual_alternate       report and plain sets alternating between adjacent jobs
                     (8x8 1024-QAM and 1x2 QPSK, each with and without the
                     option, a 4x4 γ-K set and a 3x5 set), tready low in 50%
                     of cycles and held low for 100 to 400 cycles from the
                     first offered beat of some 8x8 jobs, with rejected jobs on
                     report sets between them: header faults, a disabled set
                     and a set whose antennas are below its streams. Then new
                     versions of two sets with the option flipped. It fails
                     unless a burst held an 8x8 1024-QAM beat after a vector of
                     a later 1x2 QPSK job was taken in
qual_stall           16-vector 16-QAM jobs at 8x8 and 2x2, K = 2 and K = 10,
                     alone and mixed, with tready held low for 400 to 700
                     cycles from the first offered beat of the first job and of
                     a job in the middle, so that the tree drains in a burst
qual_least_z         low-SNR (−3 to 8 dB) 16-QAM jobs at 1x1, 2x2, 4x4 and 8x8.
                     The model rebuilds each job and counts the vectors whose
                     least-z candidate is not the first record, and the test
                     fails if there are none or if a model LLR sign disagrees
                     with the hard decision
qual_busy            a report job's report beat held by a burst after its
                     status beat, alone or with jobs behind it. STATUS must
                     read BUSY with a count of at least one, and zero once the
                     report beat has left with nothing behind it
qual_reset           resets in mid-traffic on report sets, every second one
                     while a report beat waits behind backpressure, with a job
                     header and an APB access in the first cycle after each.
                     It fails unless a reset met a waiting report beat
qual_idle            every shape n x m with n ≤ m at QPSK and 1024-QAM, reports
                     on, jobs of 1, M + 1 and 16 vectors (M the bundle size)
                     back to back with tready always high. It prints the
                     worst idle count before the status beat per shape and
                     fails if a shape was not measured
prior_shapes         a prior job at every shape n x m with n ≤ m and every
                     modulation, running over K = 2, 10 and 16 and random,
                     strong and contrary priors (every pair at every shape
                     under ``+full``), the extrinsic option changed every nine
                     jobs. The model's LLR signs must agree with its hard
                     decisions in every job without the extrinsic option
prior_alternate      sets without priors, with a posteriori and with extrinsic
                     output alternating between adjacent jobs (8x8 1024-QAM
                     and 1x2 QPSK in each mode, a 4x4 γ-K set with SIC, a 3x5
                     set and a plain 2x2 set with the extrinsic bit set),
                     every prior kind, tready low in 50% of cycles and held
                     low for 100 to 400 cycles from the first offered beat of
                     some 8x8 jobs, then two sets with their modes exchanged.
                     It fails unless every change of output mode was seen
prior_zero           at every shape, a job with all priors zero, the same job
                     on a set without the prior option and the same job with
                     the extrinsic option. All three must leave equal
                     vector beats, in the model and at the ports (see
                     A priori LLRs below)
prior_tlast          TLAST on the vector beat and on every prior beat of the
                     first, a middle and the last vector, at 8x8 1024-QAM,
                     4x4 1024-QAM, 8x8 16-QAM, 1x2 QPSK, 2x4 256-QAM and a
                     mixed 3x3 set (one to three prior beats), then overlong
                     jobs and truncated jobs that end on a last prior beat
prior_full_buffer    64-vector prior jobs at 8x8 1024-QAM and then at 1x2
                     QPSK sent back to back with tready held low until a
                     vector or prior beat has waited 100 cycles for
                     s_axis_tready, which a bank conflict alone never causes.
                     It fails if no beat waited that long
prior_reset          resets in mid-traffic on prior sets of random shapes and
                     options, some with reports, cut priors or a burst of
                     backpressure, with a job header and an APB access in the
                     first cycle after each. It fails unless a reset met a
                     prior job in flight
prior_report         prior jobs with the report option at six shapes, a
                     posteriori and extrinsic, with zero columns, noiseless
                     vectors, truncated, prior-cut and overlong jobs, and a
                     plain report set between them
prior_regs           STG_SHAPE and SETs_SHAPE read-back with bits 18 and 19 in
                     every combination, against the register table and the
                     model, the ID, and one job per combination
prior_saturate       priors of 127 against every bit sent at 1x2 16-QAM, 4x4
                     256-QAM and 8x8 1024-QAM, K = 16 and 2, a posteriori and
                     extrinsic, each job on a set at LLR scale 2 or 4 or at the
                     reset scale and a lower SNR, so that the penalties
                     saturate partial distances (see A priori LLRs below)
prior_test_mode      test_en high from before a reset to the end. On every seed
                     it first sends one job of three vectors with non-zero
                     priors on a 3x3 1024-QAM set at fixed K = 4 with the prior
                     option, with no input gaps and tready high. Then three
                     phases of back-to-back prior jobs with non-zero priors:
                     eight random sets, a posteriori, extrinsic and without
                     priors, some with reports, first with continuous input
                     and tready high, then with input gaps, backpressure and
                     output bursts, and last 8x8 1024-QAM extrinsic, 1x2 QPSK
                     a posteriori, a 4x4 γ-K set with SIC and reports and a
                     plain 2x2 set alternating under output bursts. Every beat
                     is checked against the model, which gives the output with
                     test_en low. It fails unless a posteriori and extrinsic
                     vectors left and one prior job followed another with no
                     gap. Seeds 1 to 6, and 7 under ``+full``
===================  ==============================================================

The target tests run again with ``+report`` on seed 2 and with ``+prior`` on
seed 3, in ``make test`` and in ``make perf``. The 1024-QAM target tests run
in ``make perf`` only, on seed 1 and with ``+prior`` on seed 3.

A priori LLRs
~~~~~~~~~~~~~

The interface says that a job with all priors zero gives the output of the
same job without the prior option, bit for bit. The extrinsic LLR of
``llr.rst`` rounds the magnitude of its difference half away from zero, as
the a posteriori LLR does, so this holds with either output option, and
``prior_zero`` requires equal beats from all three jobs.

``prior_saturate`` drives the corner of saturated partial distances that
``tree.rst`` describes under Saturation with priors. Its twelve phases, one
per shape, K and output option, count from the model (``TreeStats`` and
``LlrStats``) the saturated survivors, those that their penalty saturated,
the levels whose survivors were chosen among ties at 2^24 − 1, and the LLRs
with one or both minima saturated. A phase fails unless a penalty saturated a
survivor, a level tied at saturation and an LLR had both minima saturated. At
1x2 16-QAM with K = 16 the list keeps every leaf, including the one that
agrees with every prior, so there an LLR with one saturated minimum is
required instead of the tie and the two. The test also fails if an LLR whose
minima are both saturated lies outside the energy bound of ``tree.rst``,
checked after each phase against the bound of the phase's shape at the reset
scale, with the shapes in the order of that bound. On seeds 1 to 4, and 5
under ``+full``, every phase reached the corner, every LLR matched the model,
and the largest such LLR was 2 codes (3 under ``+full``) against a bound of
46 at 8x8 1024-QAM.

Commits meeting headers
~~~~~~~~~~~~~~~~~~~~~~~

A header is accepted in the cycle after its beat is taken, so the offset of
the header beat from the COMMIT write's access phase decides which version
of the set the job meets. ``commit_header`` offers the header beat with no
gap at a planned offset from −3 to +4 and fails if s_axis does not take it
in that cycle. From the offset alone it derives the outcome that the
interface gives under Configuration sets:

- at −2 and earlier the header is accepted before the commit, and at −1 in
  the commit's cycle, where the header wins. In both cases an accepted
  header holds the set and the commit is refused, while a rejected header
  holds nothing and the commit is taken. The job meets the old version;
- from 0 on the job meets the new version, unless the commit was refused;
- a job on the set that is still in flight refuses the commit at every
  offset, unless that job was rejected;
- a header on another set meets that set as it stands, and the commit is
  taken.

Every round checks pslverr of the commit, the version that the header met
in the bench's own reading, and the REFUSED and SET_LOCK bits of the set
after the race, and compares every output beat with the model. Jobs on two
other sets, one of them on a valid version of the old shape, are held in
flight by an output burst across the race.

The set changes from 8x8 to 2x4 with the report option, from 1x2 QPSK to
8x8 1024-QAM with priors, and from a 4x4 extrinsic set under γ K with SIC
to 3x5 with reports. Five more changes move the set between valid and
invalid for a header: to five streams on four antennas, to disabled, from
disabled to 7x8, from a modulation code above 4 to 3x6, and to a K field
of 0. One racing header in five also carries a reserved bit, a count above
64, an early TLAST or extra vectors, so that the status code ranks the
header's own fault against the set's. Every change runs at every offset on
the committed set. The header on another set runs at every offset for two
changes chosen by the seed, and a job on the committed set is in flight at
one offset from −1 to +1 per change. Under ``+full`` every change runs at
every offset in all three ways.

On the RTL of version 1.2, seeds 1 to 4 ran 88 rounds each (about 71,000
cycles, 6 to 8 s) and seed 5 under ``+full`` ran 192 rounds (158,044
cycles, 13 s), and all passed. Seed 1 also passed on the testbench built
with the simulator (the build of ``make test-sim``), in 19 s. We also built the testbench once with a copy
of the model that checks a header accepted in the cycle after a commit
against the set's previous version, the hazard of a check registered per
set. Seed 1 then failed in the first round whose commit changes the set's
validity at offset 0 (to five streams on four antennas), where SET_LOCK
differed from that model.

Target measurements
-------------------

The figures come from port activity only.

- Target 1 counts the cycles between the first LLR beats of the first and the
  last vector of a run of 16-vector jobs with no backpressure, and reports the
  rate as a fraction of one vector per 10 cycles (8x8) or 5 cycles (4x4). It
  must reach 0.95. The run is 1,024 vectors in ``make test`` and 10,000 in
  ``make perf``.
- Target 2 sends a job's header, channel and noise, waits 2,000 cycles, then
  sends the vectors 400 cycles apart, and takes the largest distance from a
  vector beat to its first LLR beat. It must be at most 240 cycles. The same
  distance for the first vector of a job sent whole after an idle period is
  reported beside it.
- Target 4 runs 16-vector jobs on set A alone, on set B alone and alternating
  between them, and reports the extra cycles of the alternating run per
  switch against the mean of the other two. It must be at most 16.
- Each target is measured again with ``+report``, so that every set takes the
  report option, against the same limits. These figures end in ``_report``.
- Each target is measured again with ``+prior``, so that every set takes the
  prior option and every job carries random priors, against the same limits.
  Target 2 then counts from each vector's last prior beat, and the gaps of
  400 and 2,000 cycles come before the vector beats. These figures end in
  ``_prior``.
- Targets 1 and 2 are measured again at 1024-QAM, without and with
  ``+prior``, against the same limits. With priors a 1024-QAM vector takes
  four input beats at 8x8 and three at 4x4, more than at any other
  modulation of those shapes. A 16-vector job then takes 74 beats at 8x8 and
  54 at 4x4, so the input alone allows 2.16 and 1.48 times the target rate
  (6.15 and 3.64 times without priors, at 26 and 22 beats). The target 1
  runs also report the input beats a cycle from the first header to the last
  vector's last beat. These figures carry ``_1024`` in their names.
- The idle cycles before a report job's status beat are counted in every
  test as described under Testbench. ``qual_idle`` reports the largest count
  over every shape as ``qual_idle_worst``, against the limit of 8.

- The tree idle bound after a backlog is taken from ``backlog_1x2_then_8x8``
  driven back to back with no backpressure. The handover is the distance
  from the first LLR beat of the last 1x2 vector to the first LLR beat of the
  8x8 job. The same packets are then sent again with m_axis_tready held low
  from their first beat until 400 cycles after their last, so that the 8x8
  context is resident before the tree reaches the job, and the handover of
  this reference run is taken in the same way after the output is released.
  Both handovers run with no backpressure, so the LLR generator and the
  output formatter delay them alike. The figure is the handover minus the
  reference handover, which is the number of cycles by which the 8x8 job's
  preprocessing delays it at the output of the tree. It must be at most 16
  cycles.

  We traced the case in a copy of the RTL of release 1.0, before the
  context broadcast gained its fraction beat, with ``$display`` on every unit
  boundary and engine output. The 8x8 job went through these steps (cycles
  of the testbench, each step's cycles counted from the step above):

  =====  ==================================================  ======
  cycle  step                                                cycles
  =====  ==================================================  ======
  590    header beat taken
  599    noise beat taken                                    9
  600    channel taken by QR                                 1
  727    QR result taken by the estimator                    127
  860    context offered to the context store                133
  873    context taken once its 14 words are written         13
  878    first broadcast beat of its load                    5
  894    last broadcast beat                                 16
  895    dispatch taken by rotation                          1
  896    first vector taken from the raw vector buffer       1
  906    root record taken by the tree                       10
  910    first survivor of engine 0                          4
  =====  ==================================================  ======

  QR and the estimator are inside their 160-cycle budgets, the loader found
  its slot free, and neither the dispatch nor the raw vector buffer waited.
  When the noise beat was taken, all 512 1x2 vectors were in and 164 of them
  still waited in the raw vector buffer, so engine 0 sent its last 1x2
  record at 862, 263 cycles after the noise beat, while the 8x8 job needed
  307 cycles to reach the tree. The tree could take a root from 850 and was
  offered none until 906, and engine 0 sent nothing from 863 to 909. That is
  47 cycles, against 2 in the reference run.

  Most of this does not reach the output. In the backlog every 1x2 bundle
  waits in an engine's loading bank behind the bundle ahead, and the last
  one took 225 cycles from engine 0 to engine 15, while the 8x8 bundle, with
  nothing ahead of it, took 189. Engine 15 sent nothing from 1088 to 1098,
  11 cycles against 2 in the reference run. The handover is 14 cycles and
  the reference handover 5, so the figure is 9.

  The measure first subtracted from the handover the difference of the two
  shapes' latencies when each was sent alone with its context resident
  (222 cycles for 8x8 and 228 for 1x2), and read 20 cycles. That difference
  is not the handover of a resident context. Behind a busy tree the 8x8
  bundle follows the last 1x2 bundle's ten records at each engine, the last
  1x2 vector leaves seven beats after the first vector of its bundle, and the
  start rule held engine 0 for two cycles, which gives the 5 cycles of the
  reference run rather than −6.

- ``backlog_full_1x2_then_8x8`` builds the backlog of the design review case.
  Its 48 jobs of 64 1x2 1024-QAM vectors are driven back to back, and the
  input (67 beats a job) outruns the tree (8 vectors per 10 cycles), so the
  raw vector buffer fills before the 8x8 header is sent. The source offers a
  beat in every cycle, so every cycle before the 8x8 header beat that took no
  beat had s_axis_tready low, and the test reports their number. These
  cycles alone do not show a full buffer, because a bank conflict also holds
  a vector beat for one cycle. With 24 jobs the buffer never filled and
  s_axis_tready was still low in 24 cycles. A vector beat held for two cycles
  or more met a full buffer, and the test fails unless the last 1x2 job has
  such a beat. The handover is then measured as above and reported as
  ``tree_idle_after_full_backlog``, with the same bound of 16 cycles. Its
  reference run sends only the last eight 1x2 jobs and the 8x8 job, because
  a longer backlog cannot enter while the output is held.

  On seeds 1 to 3, which differ only in the start state and the idle data,
  s_axis_tready was low in 376 of the 3,593 cycles up to the 8x8 header. The
  full buffer held 115 vector beats, the first in job 31 and 7 in the last
  1x2 job. The handover and the reference handover were both 5 cycles, so
  the figure is 0.

A missed target fails its test. Until it is met, the test is listed in
``dv/tests/known_issues.txt``.

Cover points
------------

Each test prints its cover counts at the end, and ``make test`` sums them over
the suite into ``build/tb/test/cover.txt`` and names every point of
``dv/tb/cover_points.txt`` that no run reached. The points are:

- ``status_0`` to ``status_7``: every status code at the output;
- ``streams_1`` to ``streams_8`` and ``shape_NxM``: stream and antenna counts;
- ``k_fixed_1`` to ``k_fixed_16``, and ``k_policy_P_sic_S`` for the four
  policies with SIC off and on;
- ``commit_taken`` and ``commit_refused``;
- ``commit_header_offset_m3`` to ``commit_header_offset_p4`` and
  ``commit_header_other_offset_m3`` to ``commit_header_other_offset_p4``: a
  header on the committed set, or on another set, taken 3 cycles before to
  4 cycles after the commit's access phase (``m`` before, ``p`` after);
- ``commit_header_refused_by_header`` and ``commit_header_beside_rejected``:
  a commit that meets the acceptance of an accepted header on its set and is
  refused, or of a rejected one and is taken;
- ``commit_header_refused_in_flight``: a commit refused by a job in flight on
  its set, with the next header on the set at or after the access phase;
- ``commit_header_new_rejected``, ``commit_header_new_accepted`` and
  ``commit_header_new_shape``: a header taken in the commit's access phase
  that the new version rejects where the old one accepted it, that the new
  version accepts where the old one rejected it, and that both accept with
  different stream counts;
- ``commit_header_jobs_in_flight``: a race run with jobs of other sets in
  flight;
- ``apb_pslverr``, ``apb_first_cycle_after_reset`` and ``apb_read_meets_input``
  (a STATUS or SET_LOCK read in a header's acceptance cycle that shows the
  value before the header);
- ``apb_first_cycle_after_reset_test_en``: an APB access in the first cycle
  after a reset released with test_en high;
- ``reset_in_flight_test_en``: a reset with test_en high that met a job in
  flight;
- ``test_en_changed_in_reset``: test_en changed while rst_ni is low;
- ``reset_access_test_en_T_delay_D`` for T of 0 and 1 and D of 0 to 2: an
  access of ``test_mode_reset`` that starts D cycles after a reset released
  with test_en at T;
- ``sigma2_clamped``, ``noise_free_beat``, ``vector_before_job_end``,
  ``vector_out``, ``status_out`` and ``reset``;
- ``vector_out_test_en``: a vector packet that left with test_en high;
- ``prior_vector_out_test_en``, ``prior_app_out_test_en`` and
  ``prior_ext_out_test_en``: a vector of a prior job, of an a posteriori job
  and of an extrinsic job that left with test_en high;
- ``prior_back_to_back_test_en``: with test_en high, an accepted prior job
  whose header beat was taken in the cycle after the TLAST of another
  accepted prior job;
- ``m_axis_held_in_burst``: a cycle in which an offered output beat waits
  because the sink holds tready low in a burst;
- ``m_axis_held_across_switch``: such a cycle while a later job on another
  set, or on another version of the same set, already has a vector beat
  taken in;
- ``slot_switch_no_output_gap``: two consecutive detected jobs, and so two
  detection slots, where the last beat of the earlier job's vectors, the
  status beats between and the first beat of the later job's vectors were
  taken in consecutive cycles;
- ``slot_switch_pass_through``: a slot change to a job whose every bundle
  leaves engines that pass it through, so 2n times the smaller of its
  vector count and the bundle size is below 16;
- ``slot_reuse_new_shape``: a slot loaded for a job whose stream or antenna
  count differs from that of the slot's previous job since the same reset,
  where the k-th accepted job takes slot k mod 8 (``context.rst``);
- ``report_out``, ``report_after_status_0`` to ``report_after_status_2``
  (a report beat after an OK, TRUNCATED and OVERLONG status beat) and
  ``report_streams_1`` to ``report_streams_8``;
- ``report_held``: a cycle in which an offered report beat waits for tready;
- ``plain_then_report`` and ``report_then_plain``: consecutive accepted jobs
  at the output, one with the report option and one without;
- ``report_set_rejected``: a rejected job on a set with the report option;
- ``snr_code_0``, ``snr_code_255``, ``evm_code_0`` and ``evm_code_255``: a
  report code of a used stream at either end of its range;
- ``idle_gap_8x8_qpsk``: the idle count measured for an 8x8 QPSK report job;
- ``least_z_not_first``: a vector of ``qual_least_z`` whose hard decision is
  not the first record;
- ``slot_switch_after_reset``: a reset that met jobs in flight, followed by
  a first and a second job on different sets;
- ``prior_shape_NxM`` for every shape with n ≤ m, ``prior_mod_0`` to
  ``prior_mod_4`` and ``prior_k_2``, ``prior_k_10`` and ``prior_k_16``: prior
  jobs accepted at each shape, sent at each modulation and K;
- ``prior_extrinsic_0`` and ``prior_extrinsic_1``: accepted prior jobs
  without and with the extrinsic option;
- ``prior_strong``: an accepted job with strong priors;
- ``extrinsic_sign_differs``: a model extrinsic LLR whose sign differs from
  the hard decision;
- ``prior_mode_A_to_B`` for A and B among ``plain``, ``app`` and ``ext``:
  consecutive accepted jobs at the output with different output modes;
- ``prior_zero_equal``: job pairs compared by ``prior_zero``;
- ``prior_cut``: a status beat with the prior-cut flag;
- ``prior_truncated_whole``: a truncated prior job without the flag;
- ``prior_overlong``: an overlong prior job;
- ``prior_tlast_vector_beat`` and ``prior_tlast_beat_0`` to
  ``prior_tlast_beat_2``: TLAST of an accepted prior job on a vector beat and
  on each prior beat index;
- ``prior_full_buffer``: a vector or prior beat held 100 cycles by a full
  raw vector buffer;
- ``reset_prior_in_flight``: a reset that met an accepted prior job;
- ``report_prior``: a report beat of a prior job;
- ``prior_regs_options_0`` to ``prior_regs_options_3``: STG_SHAPE bits 18
  and 19 written and committed in each combination;
- ``prior_sat_survivor``, ``prior_sat_penalty`` and ``prior_sat_tie``: a
  survivor at 2^24 − 1, one that its penalty took there, and a level whose
  survivors were chosen among ties at 2^24 − 1, counted in the model;
- ``prior_sat_one_minimum``, ``prior_sat_minima_app`` and
  ``prior_sat_minima_ext``: an LLR with one saturated minimum, and an a
  posteriori and an extrinsic LLR whose two minima are both saturated.

The slot tests aim at bundles of two detection slots that enter the tree with
no idle cycle between them, but no cover point counts that event, because the
ports do not show it. They show when a vector was taken in and when its LLRs
left. Between the two lie the QR queue, the load of the slot, the rotation
buffers, the engines' own handshakes and the buffers of the LLR generator and
the output formatter, and the specification bounds their times only from
above, or exactly only at fixed K with nothing waiting. The next job's root
can only come after its own QR, which starts once the earlier job's last
vector has been taken in, while the root of that last vector may wait for any
time behind the bundles ahead of it. So the cycle in which a root is taken
cannot be placed from the ports to within the one cycle that matters. The
points above count what the ports do show. Each slot test also prints a line
beginning ``slots:`` with these counts, the slot changes between sets and
those between two fixed values of K.

Quality unit bench
------------------

``make test-qual`` runs two benches. The code bench drives ``hx_qual_code``
and the logarithm through a flat-port wrapper against its own reading of
``quality.rst``. The port bench (``dv/unit/qual/tb_qual_unit.cpp``) drives
``hx_qual`` at its own ports and takes every expected report from the model's
``qual_slot``, ``qual_add_bundle`` and ``qual_report``. It plays the units
around hx_qual as ``units.rst`` and ``quality.rst`` give them:

- every load is the model's 18 broadcast beats on consecutive cycles, with
  no gap between loads at times, and a slot is loaded again only once its
  previous job's done pulse could have come. For a report job that is four
  cycles after its report was first at the head of the queue, so a slot is
  often loaded while its last report still waits;
- a root is taken only in a cycle with ``y_room_o`` high, at the earliest in
  the third cycle after the slot's last beat;
- a bundle's first leaf record follows a cycle with ``room_o`` high and comes
  at least 20 cycles after its root. Its 1 to 16 records follow on
  consecutive cycles, and its hard decisions come four cycles after the
  final record, for plain and report bundles alike;
- idle cycles carry random data on every input.

Jobs have 1 to 8 streams, every modulation on every stream or one per
stream, part-filled bundles, and 1 to 64 vectors (a truncated or overlong job
shows at these ports only as its vector count and a part-filled last bundle).
The residuals are those of the decisions through R plus noise, with some
decision errors, and unused columns and rows of R carry random entries.

Every report is compared, bit for bit and in order, with the model's report
of its job, and a report offered with none due fails. An offered report must
not change or go away before it is taken. From the issue times of the
timing table the bench derives in every cycle how many report bundles surely
hold and may hold a decision entry or a FIFO entry. ``room_o`` must be low
when two surely hold one and high when fewer than two may, and ``y_room_o``
the same against 64. A report whose job closes with an idle datapath and an
empty queue must be at the head within nine cycles of its last member's
latest issue, which is T + 14 + (M − 1) without a late fetch.

A report bundle of five or more streams whose previous report bundle also
has five or more streams and another slot may wait for its fetch of columns
4 to 7. Its fetch starts in the cycle after that bundle has issued and takes
four cycles, so the bench lets its member enter up to five cycles after that
bundle's latest issue, where this is later than T + 5. It holds its decision
entry and its FIFO entry until then, and the bundles behind it move back with
it. No other bundle is given extra time.

==========  ==============================================================
phase       content
==========  ==============================================================
shapes      every stream count with each modulation on all streams and
            one per stream, report and plain jobs
mixed       300 jobs, report and plain mixed, many of 1 to 3 vectors, with
            report_ready low at random and held low in stretches
queue_full  200 short jobs with report_ready held low for 300 to 1,500
            cycles, so that a job's last member waits for a report place
            and the room falls
fifo_full   64-vector jobs while the tree holds its bundles for 400 to
            2,000 cycles, so that the ŷ FIFO fills and roots wait for
            ``y_room_o``
reset       16 rounds, each with a reset at a random point of traffic, a
            load and report_ready high in the first cycle after it, and
            the room outputs and report_valid_o checked low in reset and in
            that cycle
random      400 random jobs with random stalls of the tree and of
            report_ready
==========  ==============================================================

Each run prints what it reached and fails if it missed any of these cases: a
full and a part-filled bundle, a single-record bundle, jobs of 1 and 64
vectors, a plain job, back-to-back loads, a load in the first cycle after
reset, a load while the slot's last report waited, four slots live, the FIFO
full, a root held by ``y_room_o``, a last member held for a report place, a
bundle held by ``room_o``, a report held, a reset that met bundles and one
that met a waiting report, a checked report deadline, a bundle that may wait
for a late fetch, every stream count and every modulation. A watchdog fails
the run when nothing moves for 50,000 cycles. The run ends with the line
``tb_qual_unit: N jobs, M reports, pass`` (or ``FAIL``) and runs on seeds 1
and 2. ``make coverage`` runs it as
``cov-unit-qual``. The cases above are checked by the bench itself, and the
cover points below belong to the top-level suite alone.

Reset synchronizer bench
------------------------

``make test-rst`` runs ``hx_rst_sync`` alone in ``dv/unit/rst/`` with
400 resets a seed on seeds 1 to 4, every change of rst_ni placed between two
clock edges. With test_en high, rst_no must follow rst_ni at once when it is
asserted and when it is released. With test_en low, rst_no must be asserted
at once and released on exactly the second rising edge after rst_ni rises,
never between edges. Some resets start and end between the same two edges,
and test_en changes between edges, with the reset released, where rst_no
must not move, and while rst_ni is low, where rst_no must stay asserted. A
run fails unless it saw releases in both modes.

A last run forces the wrapper's own test_en low, as a wrapper without the
bypass would be. It must fail on the check of a release with test_en high,
and the target fails if it passes. ``make test`` runs the target with the
other unit benches.

Design review cases
-------------------

=================================================  ==================================
case (``design_review.rst``)                       tests
=================================================  ==================================
truncated packet pulls the next job's vectors      truncated_switch, errors
SIC at single-parent levels                        kpolicy, random
SIC survivors leave unsorted                       kpolicy (model comparison)
no constellation scaling before the tree           noise_free
per-level K + 3 contract and latency               perf_t2_latency
sorted QR within 160 cycles                        perf_t1_8x8, unit test of QR
four detection slots too few                       perf_t4_switch
clock gating stops the loading bank                kpolicy, shapes (3x3, 5x5 to 7x7)
K_out above the number of children                 kfixed, noise_free (QPSK, 16-QAM)
σ² = 0                                             sigma_zero
κ of the regularised matrix                        zero_column, kpolicy
passenger reads                                    shapes, kpolicy (bundles)
latency with the job's own preprocessing           perf_t2_latency (reported figure)
raw vector buffer feeding 1x2 bundles              perf_t4_switch (1x2), reconfig
context layout                                     joblen, random (ring wrap)
MMSE bias in max-log LLRs                          case_bias, noise_free, every model
                                                   comparison
half-written set captured by a header              commit_race, commit_header, regs,
                                                   regs_traffic
pass-through bundle behind an 8x8 bundle           case_pass_through, shapes, random
zero column looks well conditioned                 case_zero_column, zero_column
preprocessing at 4x4 with a new channel each job   perf_t1_4x4
raw buffer hiding 8x8 preprocessing behind 1x2     case_backlog_full, case_backlog,
                                                   reconfig
quality unit outrun after a long stall             qual_stall, ``test-qual`` (queue_full,
                                                   fifo_full)
tree's rounded R sets an EVM floor                 qual_shapes (model comparison),
                                                   ``make qual-accuracy``
first record is not the hard decision              qual_least_z
report late after the status beat                  qual_idle, target tests with
                                                   ``+report``
BUSY falls before the report beat                  qual_busy, qual_reset
=================================================  ==================================

Running
-------

``make test`` runs every unit target in ``UNIT_TESTS`` and every line of
``dv/tb/suite.txt``, and ends with the line ``N passed, M failed``. Failures
listed in ``dv/tests/known_issues.txt`` are reported as known and do not fail
the run. ``make perf`` runs ``dv/tb/perf.txt``. Logs are in ``build/tb/``.
A single test runs as ``build/tb/obj/Vhx_detector +test=NAME +seed=N``, with
``+trace`` to print every handshake and ``+keep_going`` to report every error
and run to the end.

CI runs ``.ci/run``, which checks the system packages and tools and then runs
``make -k lint test elab coverage formal mutants``. Every target runs even
after another has failed, and the script exits non-zero if any of them
failed. It prints its own run time at the end.

Mutants
-------

One-line faults check that the tests catch what they claim to: thirty
drawn across the units, and eight more drawn over the quality unit when it
was added. The
table ``dv/mutants/table.csv`` holds each fault as its file, line, old text,
new text and the test that should catch it. These are deliberate test bugs,
applied only to copies of the sources under ``build/mutants/``, never to the
product.

- ``dv/mutants/draw.sh`` drew the lines once with ``shuf`` from a fixed random
  source, over every unit source in ``rtl/`` except the packages and the top.
  Half of them come from control logic (conditions, handshakes, states,
  pointers and counters), the rest from the datapath. Loop headers, generate
  conditions, reset branches and assertions are not drawn.
- Each line's fault is picked from a fixed list of operators (``==`` and
  ``!=``, ``&&`` and ``||``, ``+`` and ``-``, ``<`` to ``<=``, constants 0 and
  1, a dropped ``!`` or ``~``, and a few more in ``dv/mutants/mutate.py``).
- The test is the unit's own bench where one lists the file, and a top-level
  test otherwise.
- ``make mutants`` (``dv/mutants/run.sh``) copies the sources, applies one
  fault, checks that the copy still passes Verilator's lint, and runs the
  test. A mutant is killed when the test fails. A copy that does not build or
  a wall-clock time-out is reported apart and is not a kill, while the
  testbench's own cycle watchdog is.
- A later draw only adds rows (``draw.sh --add N``). A row leaves the table
  only if its line is gone or it does not build.

The first run of the table, at the commit that added it, killed 19 of the 30
mutants. None failed to build and none timed out. Eleven survived. A
survivor is closed by a new test that kills it, by a proof that it is
equivalent, or by one of at most two written waivers. The outcome of each
row is kept in ``dv/mutants/outcomes.csv``, and ``make mutants`` fails on any
survivor that is neither proved nor waived.

Later changes to the front end, the register block and the LLR generator
for timing removed the lines of rows 2, 8, 22 and 29, so those rows left the
table, and ``draw.sh --add 4`` drew rows 31 to 34 with fresh random sources.
Row ids are never reused. Rows 31 (``hx_llr.sv``), 32 (``hx_regs.sv``) and 33
(``hx_kctl.sv``) were killed by ``test-llr``, ``test-front`` and ``test-lvl``.
Row 34 (``hx_llr.sv``, the reset value of ``has1_q``) survived.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A proof shows that a mutant leaves every output of the enclosing module
unchanged from reset, for any input sequence and with reset free to assert
again at any cycle. ``dv/mutants/equiv/prove.sh ID TOP DEPTH FILE...`` runs
it, and the ``proof`` column of ``outcomes.csv`` holds these arguments, so
``make mutants`` reruns the proof of every proved row, all side by side
once the tests of the table have run.

- Yosys flattens the original and the mutated copy of ``TOP`` on their own,
  and ``evert.py`` cuts every register out of each, leaving an input that
  carries its value and an output that carries its next value. A register
  that has only a name generated by Yosys, such as the read register of a
  ROM, loses the leading ``$`` of that name. Its port would otherwise stay
  private, where the Verilog tops cannot connect it, and read as a free
  value in each copy.
  A read register that Yosys names after its memory (``$\name$rdreg...``)
  also loses the backslash after the ``$``. Before that it kept it, and the
  read register of a level engine bank's symbol histogram read as a free
  value in each copy, so the step of row 50 failed on ``sic_count_o``.
- ``wrap.py`` puts both copies on one set of registers. A register is shared
  when the fault cannot make it differ, and kept apart, one per copy, when it
  can. Logic that does not read a register kept apart is then the same in
  both copies, and Yosys merges it, so only the fault's cone is left for the
  solver. Every top that it writes begins with ```default_nettype none``, so
  a name in a row's file that matches no signal stops the proof at the Yosys
  front end. Without it such a name became an undriven wire, which the
  solver reads as a free value, and Yosys only warned.
- A row with registers kept apart has a file ``dv/mutants/equiv/rowID.sv``.
  It names those registers and asserts when they may differ, with any ghost
  registers the assertions need. The file names signals of the RTL only, by
  their hierarchical names with ``gold_`` or ``gate_`` in front, and a
  register's next value by ``_next`` after its name. It never names a
  register that Yosys generates, such as the read register of a ROM, because
  Yosys numbers those differently from one version to the next, and another
  pass may not create them at all.
- A row whose file assumes a rule on the inputs of ``TOP`` proves that rule
  on the unit that drives ``TOP``. ``dv/mutants/equiv/rowID_rules.sv`` holds
  the rule as assertions and names the unit, its depth and its files on its
  first line. ``prove.sh`` runs this proof beside the row's own, with the
  product's sources in both copies, as an ``inv`` and a ``cover`` task, and
  the row passes only when both proofs pass.
- A fault whose module passes the difference on to another module that
  absorbs it is proved on a top that holds both. The top is written for the
  proof as ``dv/mutants/equiv/rowID_top.sv``, with every other input free,
  and the row's file list in ``outcomes.csv`` ends with it.

SymbiYosys then runs smtbmc with Bitwuzla on these tasks:

- ``inv`` proves the row's assertions by k-induction from reset, with reset
  held in the first cycle and every register without a reset powered up
  equal in both copies.
- ``cover`` reaches a cycle out of reset under the same assumptions, so the
  assumptions are not contradictory.
- ``step`` takes any state that meets the row's assertions, now assumed, and
  shows in one cycle that both copies drive equal outputs and equal next
  values into every shared register. It is a check over all states, not a
  bounded run.
- ``merged`` runs for a row whose file names a case (``// case:``). Outside
  that case, and out of reset, the row's assertions make the registers kept
  apart equal, so one register stands for both and the step is checked
  without them. ``step`` then covers only the case and reset.
- ``ind0`` to ``indN`` run for a row whose file names an induction case
  (``// induction-case: EXPR COUNT``). They replace the induction of
  ``inv``, which then checks the assertions at reset only. Task ``indK``
  assumes the row's assertions and EXPR equal to K in one cycle, from any
  state, and asserts them in the next. The split gives the solver fixed
  equalities between the copies, which it cannot find while they depend on a
  register. Both sides of the case comparison are offset by one, because
  Yosys turns a comparison with zero into a reduction that the solver does
  not substitute, and case 0 then ran far longer than the others.

``inv`` makes the row's assertions hold in every reachable state, and the step
tasks show that from such a state both copies agree on the outputs and keep
agreeing on the shared registers, so by induction over the cycles the outputs
never differ. A proof passes only when every task passes. Changing the row's
file so that a register differs unchecked, or running the proof on a killed
row such as 15, makes ``step`` fail with a counterexample.

====  ======================  ====================================  ==================================================
id    file                    fault                                 outcome
====  ======================  ====================================  ==================================================
1     hx_qr_gram.sv           reset value of mult_valid_q 0 to 1    proved on ``hx_qr``
4     hx_qr_factor.sv         saturation bound ``>`` to ``>=``      proved on ``hx_qr_factor``
5     hx_cond_kappa.sv        stream bound ``<`` to ``<=``          proved on ``hx_cond_kappa``, its input rule on ``hx_cond``
6     hx_cond_power.sv        reset value of s2_last_q 0 to 1       proved on ``hx_cond_power``
13    hx_cond.sv              ``&&`` to ``||`` in the diagonal      killed by ``test-cond`` (words in unused lanes)
16    hx_qr_gram.sv           a zero Gram output to all ones        proved on ``hx_qr``
17    hx_qr_factor.sv         reset value of streams_q to ones      waived
18    hx_lvl_fc.sv            slicer's upper clamp ``-`` to ``+``   line gone with the one-hot select
23    hx_qr_factor.sv         reset value of cycle_q to ones        proved on ``hx_qr_factor``
24    hx_qr_factor.sv         imaginary Schur diagonal 0 to ones    proved on ``hx_qr_factor``
27    hx_ctx.sv               reset value of read_macro_q           waived
30    hx_qr_factor.sv         cleared row of rr_im_q to ones        line gone after the Givens merge
32    hx_regs.sv              job counter ``+`` to ``-``            line gone with the enabled counters
34    hx_llr.sv               reset value of has1_q to ones         proved on ``hx_llr``
35    hx_cond.sv              sign bit of a grid scale factor       killed by ``test-cond``
36    hx_ctx.sv               ring head pointer ``+`` to ``-``      killed by ``test-ctx``
37    hx_llr.sv               used-bit plane ``|`` to ``&``         killed by ``test-llr``
41    hx_qual_err.sv          saturation bound ``>`` to ``>=``      proved on ``hx_qual_err``
44    hx_qual_code.sv         positive D test ``>`` to ``>=``       proved on ``hx_qual_code``, its input rule on ``hx_qual``
49    hx_rot_prior.sv         window pair bound ``&&`` to ``||``    proved on ``hx_rot_prior``
50    hx_lvl_fc.sv            big side's first difference to ones   proved on ``hx_lvl_fc`` driving both bank sizes
====  ======================  ====================================  ==================================================

``run.sh 1 4 5 6 16 23 24 30 34`` ran the tests and then the six proofs, all
of which passed, on the shared eight-core machine under a load average of 15
to 20 from other jobs. The wall time of each proof, from the copy of the
sources to the end of SymbiYosys, was 9 s for mutant 6, 48 s for mutant 34,
132 s and 143 s for mutants 4 and 23 on ``hx_qr_factor``, and 134 s and 208 s
for mutants 1 and 16 on ``hx_qr``. Every proof uses an induction depth of one.
Most of the time on the QR unit goes to the Yosys front end and the merge of
the two copies.

After the Givens array was merged into the QR unit, the six proofs were run
again on the new sources, all at once, and all passed. ``hx_qr`` now holds
about 118,000 register bits, and mutants 1 and 16 took 4.1 and 7.2 minutes of
wall time, mutants 4 and 23 took 1.8 and 2.4 minutes, mutant 34 took 2.0
minutes and mutant 6 took 29 s. The merge removed the line of row 30 from
``hx_qr_factor.sv``, so that row left the table, and ``draw.sh --add 1`` drew
row 35 (``hx_cond.sv``, the sign bit of a grid scale factor), which
``test-cond`` kills. The rows whose lines only moved keep their fault at the
new line number.

The re-timed level engines and the register block's counters removed the
lines of rows 18 (``hx_lvl_fc.sv``, the slicer's upper clamp, which the
one-hot select no longer has) and 32 (``hx_regs.sv``, the job counter's
carry-in), so both rows left the table. ``draw.sh --add 1``, run once for
each, drew row 36 (``hx_ctx.sv``, the ring's head pointer stepping down),
which ``test-ctx`` kills, and row 37 (``hx_llr.sv``, the used-bit plane
ANDed instead of ORed), which ``test-llr`` kills. Rows 10 and 19 moved with
the engine's announced slot and the tree's root register.

The context loader's fraction beat removed the line of row 7 (``hx_ctx.sv``,
the condition that forms a beat), so that row left the table and
``draw.sh --add 1`` drew row 38 (``hx_rot.sv``, the row counter of a bundle
stepping up), which ``test-ctx`` kills. The quality unit then got rows of its
own: ``draw.sh --add 8`` with the unit's four files drew rows 39 to 46, half
in control logic. Rows of ``hx_qual_code.sv`` and ``hx_qual_log2.sv`` go to
``test-qual``, the unit bench that lists them, and rows of ``hx_qual.sv`` and
``hx_qual_err.sv`` to the top-level test ``qual_shapes`` seed 1. ``run.sh 38
39 40 41 42 43 44 45 46`` killed rows 38, 39, 40, 42, 43, 45 and 46. Row 41
(the upper saturation bound of e, ``>`` to ``>=``) survived and is proved
equivalent. Row 44 (the sign test of D, ``>`` to ``>=``) survived as well,
because D = 0 gives SNR code 0 either way, and is proved equivalent with an
input rule proved on ``hx_qual``.

The new ``test-cond`` case "words in unused lanes" fills the Gram entries of
the lanes past the stream count with large positive words, which the
estimator must ignore. It kills mutant 13.

The a priori input has ten rows of its own, 47 to 56, which ``draw.sh --add
10`` drew over the files that the feature changed in the front end,
rotation, the level engine and the LLR generator. The fresh-clone run of
``make mutants`` on 47370d8 killed eight of them. Rows 49 (``hx_rot_prior.sv``,
the bound of the column's window pairs, ``&&`` to ``||``) and 50
(``hx_lvl_fc.sv``, the first difference of a side head beyond the grid, zero
to all ones) survived ``test-ctx`` and ``test-lvl`` and are proved
equivalent. The fresh-clone run of ``.ci/run`` on b89f296 ran both proofs
and passed them, with 34 rows killed, 12 proved equivalent and 2 waived.

The bundle buffers, emitter and leaf room of ``hx_llr`` then moved into
``hx_llr_emit``, and the job sums and report queue of ``hx_qual`` into
``hx_qual_report``. No row's line was among the moved logic, so rows 31, 34,
37, 42 and 46 keep their text at new line numbers, and the proof of row 34
and the input rule of row 44 name the new files. ``run.sh 31 34 37 42 46``
on commit 31b80a1 killed rows 31, 37, 42 and 46, and row 34 survived
``test-llr`` and was proved equivalent again.

What each proof shows:

- Mutant 1. ``mult_valid_q`` differs only during reset and in the first
  cycle after it, in which the Gram stage takes no channel. The Gram sums
  then differ only until the first channel is taken, which clears them, and
  no Gram result is offered before that channel. A ghost register records
  that the Gram stage has taken a channel, seen as its state leaving idle,
  because the channel now waits a cycle in the unit's port register before
  the Gram stage takes it. Both proofs on ``hx_qr`` were run again on the
  sources of release 1.0 and pass.
- Mutant 4. No register is kept apart. The step shows that both comparisons
  return the same word, since at a rounded value equal to the bound both
  branches return the bound.
- Mutant 6. ``s2_last_q`` differs only while the power stage is idle, where it
  is not read, and the two copies agree from the first cycle after reset.
- Mutant 16. The lower triangle of the imaginary Gram output is loaded into
  the factor stage's ``g_im_q``, which is cut into entries. Only the lower
  entries are kept apart, with no assertion, and the step shows that the
  result reads only entries on or above the diagonal.
- Mutant 23. ``cycle_q`` differs only in the idle state, and the load that
  leaves it clears the counter in both copies. The case is the idle state.
- Mutant 34. ``has1_q`` differs only until the first record of a bundle
  reaches the minimum stage and overwrites it. Every record ahead of that one
  is a first record and no bundle ends before it, so no LLR or minimum reads
  the difference. The proof assumes the two input rules that ``hx_llr``
  asserts, that a record outside a bundle opens one and that the records of
  a bundle are consecutive.

- Mutant 24. The diagonal of the imaginary Schur difference is all ones
  instead of zero, so the imaginary diagonal of A becomes -1 after the first
  update. It is read only as the pivot's own lane of the pivot row, which
  reaches only that lane of the imaginary row product, and the row of R takes
  only remaining columns, which the pivot leaves when it is selected. Ghost
  registers follow the lane from the select to the product and to its
  result, and the induction is split by the lane of the last select. The
  proof assumes the input rule that ``hx_qr_factor`` asserts, that a channel
  is loaded only in the idle state, which ``hx_qr`` keeps by loading the
  factor stage only when it is idle.
- Mutant 41. No register is kept apart, as for mutant 4. At a scaled error
  equal to the upper bound both branches select the square of the bound.
- Mutant 44. The flag ``b_positive_q`` (D > 0) differs only for D = 0, where
  the mutated copy forms an SNR code from LOG2(0) − LOG2(S) = 6 − LOG2(S).
  S = floor(σ² · G2 / 2^18) is zero or at least 24 for any σ², because every
  nonzero G2 is above 2^22, and P is not zero, so D = 0 gives S at least 24.
  The difference is then at most −4090 and the clamp gives code 0 in both
  copies. The flag and its four delayed copies are kept apart, each asserted
  to differ only while its stage holds such a column, and the assertions
  follow P and S through the partial products of both multipliers. While the
  flags of the table stage of ``u_diff_log`` differ, the next value of
  ``diff_log`` is asserted to be 6, the code of LOG2(0). The table output
  itself has no name in the RTL. The proof assumes the input rule that no
  column's rq is zero at a load, which ``row44_rules.sv`` proves on
  ``hx_qual``, where every rq is 32 t + 2 x − 15 and so odd. No rule on σ² is
  needed. Without the rule the copies differ: a bounded run of both copies
  found a load with rq = 0 and σ² = 0 in every column whose report gives
  SNR 40 in the mutated copy and 0 in the original. ``run.sh 44`` ran
  ``test-qual``, which the mutant survived, and then the proof, which passed.
  Both proofs took 33 s of wall time under a load average of about 4, most of
  it in the Yosys front end of ``hx_qual``. With the rule taken out, the
  induction on the unit fails, and with the rule negated, the induction on
  ``hx_qual`` fails, each with a counterexample.

- Mutant 49. The fault lets the column select load window pairs 5 to 7,
  and pairs past the 40 of a vector. The proof assumes the two input rules
  that ``hx_rot_prior`` asserts: a row is issued only while the stage
  registers may load, and a column with priors has 1 to 5 label bits per
  axis and ends within the vector. Under them the select reads only pairs
  below ``bits_i``, which both copies load alike. The magnitudes and signs
  then differ only after a load without a row, and the product stage does
  not take them in the next cycle. The magnitudes, the signs and the
  product stage are kept apart, and the product stage is asserted equal in
  both copies. The induction is split into four tasks by ``rst_ni`` and
  ``mag_valid_q``, so that in the task where the product stage loads, the
  operands of its multipliers are equal as a fixed fact. The split needs
  ``rst_ni`` as well, because the valid bit shows its reset value while
  ``rst_ni`` is low. In reset the second bit of the case is ``in_valid_i``,
  so that every case can occur. Split by ``mag_valid_q`` alone, and without
  a split, the task that loads the products ran past 10 minutes.
- The rules of mutant 49 are not proved on ``hx_rot``, as for mutants 23, 24
  and 34. ``bits_i`` and ``offset_i`` come from the rotation unit's column
  table, a register file, so a proof there would need every job to read
  only rows that its context wrote, which is an order kept by the context
  store. The simulator checks both assertions in every test. With the label
  bits allowed up to 6, or the column allowed one pair past the vector, the
  induction fails with a counterexample.
- Mutant 50. The fault sets the first difference of a side head whose
  distance is beyond the grid (``big``) to all ones instead of zero. Such a
  side has PED PedMax, and a step along it keeps it big with PED PedMax, so
  its square, difference and ahead sum reach only the same fields of the
  next side. The contender, the lookahead choice and every PED read none of
  them. ``load_o`` of ``hx_lvl_fc`` reaches only the two banks of the
  engine, and ``evert.py`` cannot cut ``hx_lvl`` apart, because its banks
  run on a latch-based clock gate. ``dv/mutants/equiv/row50_top.sv``
  therefore drives a one-slot bank (engine position 0) and a 16-slot bank
  from ``hx_lvl_fc``, with every other input free and the clock ungated. A
  bank's gate is enabled by its load or its win, and without either every
  register of the bank holds, so the ungated bank with free inputs covers
  every sequence that the gated one sees. The 34 side registers are kept
  apart. Every field but the square, difference and ahead sum is asserted
  equal in both copies, and those three may differ only where the side is
  big. With every field asserted equal, the induction fails with a
  counterexample.

``run.sh 49 50`` ran ``test-ctx`` and ``test-lvl`` on the mutated copies,
which both mutants survived, and then both proofs, which passed, in 4 min
53 s of wall time on the shared machine. Run alone, the proof of row 49 took
4 s and that of row 50 took 84 s, about a minute of it in the induction.

With ```default_nettype none`` in the tops, ``prove.sh`` alone was run for
every proved row (1, 4, 5, 6, 16, 23, 24, 34, 41, 44, 49 and 50) on a copy of
the sources, one row at a time, under a load average of about 6, and every
row proved. Rows 1 and 16 on ``hx_qr`` took 2 min 14 s and 4 min 22 s of wall
time, row 5 with its rule on ``hx_cond`` 77 s, and every other row 90 s or
less. No Yosys log of these runs warns of an implicit name. With a misspelled
name in a copy of ``row6.sv``, the proof stopped at the front end with an
error. The same file gave only a warning before, and its proof failed in the
solver. No row but 50 has a read register that Yosys names after its memory,
so the backslash that ``evert.py`` now drops changes no other proof.

The file of row 44 first named the read register that Yosys gives the table
of ``u_diff_log``, and now asserts on ``diff_log`` instead. ``prove.sh``
alone was run for row 44 on Yosys 0.69, pinned to two cores under a load
average of about 4, and both proofs passed in 58 s of wall time. We also ran
it on scratch copies:

- With ``memory -nomap -nordff`` in the front end, so that the ROMs keep an
  asynchronous read and get no register, the row still proves. The earlier
  file fails there, because the register it named no longer exists.
- With the assertion on ``diff_log`` taken out, the induction on the unit
  fails at the assertion on ``diff_log`` one stage later.
- With the row's fault replaced by an inverted test (``power <`` instead of
  ``power >``), which is not equivalent, the induction on the unit fails at
  the assertion that the flags differ only for D = 0.

Note that ``proc -norom`` changes nothing here, because the SystemVerilog
front end of Yosys converts the table to a ROM by itself.

``run.sh 5 24`` ran both tests on copies of the sources at commit 773992b,
and both mutants survived them as before. The proof of row 24 then passed in
3 min 15 s of wall time on the shared machine under a load average of about
20, 1 min 25 s of it in the Yosys front end and 1 min 50 s in SymbiYosys.
Row 5 then stayed a known issue.

Mutant 5 is proved equivalent. The fault widens the largest exponent of the
finishing pipeline to the lane at the stream count. We looked for an input
that shows it before trying another proof, and found none:

- With 0 or 8 to 15 streams both comparisons pick the same lanes.
- A rejected job finds the Cholesky outputs of an earlier job, so its largest
  exponents can differ, but it leaves with kappa, chan_k and singular
  cleared and with the same timing.
- Every other job is handed off only after the Cholesky unit has started for
  it. A start clears every lane of ex and ey, and a lane at or past the
  stream count is never written, so that lane holds zero at the handoff.
  Lane 0 of ex is at least 8, because the forward solve makes abs(w) at least
  2^24. The last used lane of ey is not negative, because t of the last row
  is x of the last pivot, whose mantissa is at least 2^14 and whose exponent
  is at least 8. This rests on a lemma on the seed table, which is a
  constant: every seed is at least 2^17 and (index + 1) times its square
  stays below 2^24, so the reciprocal square root of a pivot in 3 to
  2^17 - 1 is at least 2^16. A singular job stops early and leaves ey at
  zero, which keeps the same bounds. The zero lane therefore never raises
  the largest exponent.
- A reset clears the slot, the started flag and the pipeline's valid bits,
  so a job after it starts the Cholesky unit again, and a job caught in the
  pipeline is never delivered.

The proof is split at the inputs of ``hx_cond_kappa``:

- ``dv/mutants/equiv/row5.sv`` proves the unit equivalent on its own under
  an input rule: at the start of a job that is not rejected, with 1 to 7
  streams, the lane at the stream count of ex and ey is zero, lane 0 of ex
  is not negative and the last used lane of ey is not negative. Under the
  rule both copies pick the same largest exponents. The registers from the
  largest exponents to kappa12 are kept apart (64 of them after the split
  below), and each is asserted to differ only while the job of its stage is
  rejected. The root stages load every cycle, so they are compared only
  while their stage holds a job.
- ``dv/mutants/equiv/row5_rules.sv`` proves the rule on ``hx_cond``, the only
  unit that instantiates ``hx_cond_kappa``, as an assertion at every start
  of the pipeline. It carries the invariants of the slot, the Cholesky unit,
  the seed table and the handoff from the earlier attempts below, and proves
  them by induction with the rule. Since the Cholesky unit holds the root of
  the current pivot in a register of its own for the forward solve, the
  file also asserts that this register equals the pivot's entry of the root
  table from the fifth phase of a step on. Without it the induction fails
  on the bound of the solved element's exponent.
- Together they cover the whole design. The unit's inputs are the same in
  both copies of ``hx_cond`` as long as its outputs have agreed, they meet
  the rule, so its outputs agree on the next cycle too. Both proofs hold for
  any input sequence of ``hx_cond`` and any reset sequence, from reset, with
  registers that have no reset powered up equal in both copies, like every
  other proof here. Both have an induction depth of one.
- The induction on the unit is split into 32 tasks by five bits, one for each
  multiplier whose operands come from registers kept apart (p and q of the
  ratio, their product t, the two products of the root's Newton step, and
  kappa12). Each bit says that the stage ahead of the multiplier holds a job
  that is not rejected, so in each task the operands of both copies are
  either equal as a fixed fact or belong to a rejected job. The pipeline's
  skip and valid bits and the delay line are split into registers of their
  own for this, because the solver substitutes only whole registers.

``run.sh 5`` ran ``test-cond`` on the mutated copy, which the mutant survived,
and then both proofs side by side, which passed. The whole run took 13 min
48 s of wall time on the shared machine under a load average of about 33,
the proof 11 min 35 s of it. The 35 tasks on the unit took 9 min 46 s in
SymbiYosys after a 34 s front end. The rule on ``hx_cond`` took 9 min in the
Yosys front end and the merge, slowed by the tasks on the unit beside it, and
2 min 38 s in SymbiYosys. Run one at a time, under a load average of 15 to
30, the two proofs took 6 min 10 s and 3 min 41 s. Two checks showed that the proofs depend on what they claim. Without
the zero lane of ex in the rule, the induction on the unit fails at the
largest exponents with a counterexample. With the rule's zero lane of ex
negated, the induction on ``hx_cond`` fails with a counterexample. The
rule's condition is met in simulation, since ``test-cond`` hands off jobs
that are not rejected with every stream count from 1 to 7.

The proof does not cover a register that powers up different in the two
copies, which no proof here covers, or a start of ``hx_cond_kappa`` from
another unit, of which there is none.

Two earlier attempts tried to prove the whole row on ``hx_cond`` in one
induction and ran out of time:

- The first run found two invariants missing (the exponent of the last row
  wrapped in 10 bits without an upper bound, and the pivot root's valid bits
  were tied to their phases in one direction only), each shown by an
  induction counterexample.
- With them, the invariants of the slot, the Cholesky unit, the seed table
  and the handoff prove by induction alone in 2 min 21 s, with the finishing
  pipeline left out. The ``step`` and ``cover`` tasks of the whole row pass.
- The whole induction did not finish within the 15-minute budget of a proof,
  in two attempts. The finishing pipeline's registers differ only while their
  job is rejected or singular, so each stage's multipliers must be shown
  equal under a condition that holds only for some jobs, and the solver does
  not finish that. Yices and Boolector in place of Bitwuzla were stopped after
  10 minutes without a result. The second attempt added that the pipeline
  holds one job at a time, and it also ran out of time.

On the way to the split above, the induction on ``hx_cond_kappa`` alone did
not finish in 10 minutes without a case split. Split by the same five bits
read out of the whole side, valid and delay registers, no task finished in
10 minutes. With the side and valid bits as registers of their own but the
delay line whole, the tasks that fix the operands of kappa12 still ran past
5 minutes. This is why those bits and the delay line became registers of
their own.

The two waivers:

- Mutant 17. streams_q is read only in the run state, and the run state is
  entered only by a load, which writes streams_q.
- Mutant 27. read_macro_q is read only while read_valid_q is set, and both
  are written together on every cycle after reset.

Every survivor that is neither proved nor waived is listed by its id in
``dv/tests/known_issues.txt`` with the reason we believe it is equivalent.
``make mutants`` reports such a row as a known issue and fails on any other
survivor. No row is open.

Earlier attempts ran a plain miter of each whole unit (bounded smtbmc to depth
9 on ``hx_cond_power``, and ``abc pdr``) and eqy on ``hx_qr_factor`` and
``hx_qr``. None finished, and they were replaced by the method above.
