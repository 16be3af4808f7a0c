Design review
=============

Before design work the architecture was reviewed independently of its
writing, by working concrete cases through it. A second review added the
cases marked R2. Every case below held for the architecture as first
written, and the architecture was changed for each. The last column names
the tests and runs for the case. Top-level tests are named as in
``verification.rst``, unit tests by their make target.
The rows of the quality reports and of the a priori input come from the
reviews of those features. Three rows are cases found later and reviewed
in the same way, one while the units were joined at the top level, one
while the model of the a priori input was written and one while the front
end's take path was registered. The last four rows of the first table
are faults found after the design was written, two in test mode and two in
the synthesis and layout targets.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A job declaring 16 vectors ends with TLAST on the fifth and the next
       job uses another set. Dispatch by declared count pulls eleven of the
       next job's vectors under the first job's context.
     - serious
     - A job-end flag sits beside each raw vector buffer entry, an in-order
       end-of-job queue carries the delivered count, and dispatch closes jobs
       on the flag.
     - ``truncated_switch`` and ``errors`` at the top level, ``test-front`` (truncated jobs and the delivered count)
   * - SIC at a single-parent level fires every time, so the final list
       collapses to one path and every LLR is clipped.
     - serious
     - SIC applies only at levels with at least two parents, and a member's
       root level always enumerates.
     - ``kpolicy`` and ``random`` against the model, ``test-lvl`` (SIC policies, bit-exact against the model)
   * - SIC survivors leave in parent order, so the LLR generator takes a
       larger PED as the hard decision.
     - serious
     - SIC survivors still go through the minimum finder without refill.
     - ``test-lvl`` (directed case with inverted first children at the last level), the ascending-PED assertion in every engine
   * - H given for unit-energy 16-QAM makes a noise-free symbol 3 slice as 1
       on the integer grid.
     - serious
     - Each column of R is scaled by its stream's constellation constant after
       the condition-number estimate.
     - ``noise_free`` at every modulation and stream count, the noise-free check of ``model-check``
   * - The residual update on the per-level critical path misses the 240-cycle
       latency.
     - serious
     - Records leave with the next-level residual, and deeper residuals
       follow a cycle or two behind. The slicer has a parallel subtractor
       bank.
     - ``perf_t2_latency`` (first LLR within 240 cycles), ``test-lvl`` (K + 3 contract), the K + 3 assertion in every engine
   * - Sorted Givens QR with the pivot choice after each round takes about
       296 cycles against 160.
     - serious
     - The order comes from a pivoted Cholesky of the Gram matrix running
       ahead of the rotations.
     - ``test-qr`` (latency and interval at 8x8 against 160)
   * - Four detection slots stall 2x2 jobs alternating between two sets.
     - moderate
     - Eight slots.
     - ``perf_t4_switch`` (at most 16 bubble cycles per switch)
   * - Clock gating stops the loading bank while the previous engine still
       sends parents.
     - moderate
     - The controller gates only the emit side.
     - ``kpolicy`` and ``shapes`` (3x3, 5x5 to 7x7), ``test-lvl`` (pass-through and gated banks)
   * - A QPSK root asked for ten survivors has only two children.
     - moderate
     - K_out is capped at K_in times the PAM size, and the other records
       carry passengers only.
     - ``kfixed`` and ``noise_free`` (QPSK and 16-QAM at K up to 16), ``test-lvl`` (capping)
   * - σ² = 0 leaves σ and 1/σ² undefined.
     - moderate
     - σ² is clamped to a minimum code with a status flag.
     - ``sigma_zero``, ``test-front`` (clamp flag)
   * - κ of the regularised matrix underestimates κ of the channel.
     - moderate
     - κ is formed for the channel itself (see the R2 case below).
     - ``zero_column``, ``test-cond``, ``make kappa`` and ``make kappa-rtl`` (κ within a factor of two on 10,000 channels)
   * - Passengers need a second parent-bank read per cycle.
     - moderate
     - Passengers sit in their own array, read in record order.
     - ``shapes`` and ``kpolicy`` (bundles), ``perf_t1_4x4``
   * - A job's own preprocessing cannot fit the 240-cycle latency.
     - moderate
     - The latency target applies to vectors whose context is resident, and
       the first vector after an idle period is reported beside it.
     - ``perf_t2_latency`` (first vector after an idle period reported beside the target)
   * - A one-port raw vector buffer cannot feed 8-vector bundles.
     - moderate
     - Two macros interleaved by entry parity.
     - ``test-front`` (bank conflicts at full rate), ``perf_t4_switch`` (1x2), formal proof of the raw vector buffer
   * - A context with a real 16x16 R does not fit 16 words.
     - moderate
     - The context holds the complex R.
     - ``test-ctx`` (layout width check at elaboration, ring wrap), formal proof of the context store
   * - R2. Max-log LLRs from the regularised PED keep the MMSE bias. At 1x1
       16-QAM, σ² = 0.1 and a received 2.1/√10, the bit favours the inner
       level although the outer one is nearer.
     - serious
     - The LLR generator subtracts σ²‖s‖² from each final candidate and takes
       the hard decision and both bit minima over the whole corrected list.
     - ``case_bias`` at the top level and in ``model-check``, ``test-llr`` (negative corrected metrics), ``noise_free``
   * - R2. A header naming a set between two register writes captures a
       half-written set.
     - serious
     - Sets are written through staging registers and one COMMIT write, and
       a commit meeting a header on the same set is refused.
     - ``commit_race`` and ``regs_traffic``, ``test-front`` (commit in the header's acceptance cycle), formal proof of the configuration sets
   * - R2. A six-stream bundle behind an 8x8 bundle reaches engine 12's single
       pass-through register before the 8x8 bundle has left.
     - serious
     - Pass-through bundles use the engine's normal banks under the same
       start rule.
     - ``case_pass_through``, ``test-lvl`` (pass-through bundles behind full ones), ``shapes`` and ``random``
   * - R2. Subtracting σ² from a rough λ_min estimate makes a channel with a
       zero column look well conditioned (κ about 3.5).
     - serious
     - Both estimators run on R1 of H without σ², and a near-zero pivot
       forces the maximum κ.
     - ``case_zero_column`` at the top level and in ``model-check``, ``zero_column``, ``test-cond`` (singular flag and κ saturation)
   * - R2. Preprocessing budgeted at one channel per 160 cycles halves the
       4x4 rate with a new channel every 16 vectors.
     - serious
     - QR and the estimator sustain one channel of four streams or fewer every
       80 cycles.
     - ``test-qr`` and ``test-cond`` (interval at four streams against 80), ``perf_t1_4x4``
   * - R2. A 128-vector raw buffer cannot hide an 8x8 job's preprocessing
       behind a backlog of 1x2 jobs.
     - moderate
     - The raw vector buffer holds 512 vectors on two 256x256 macros.
     - ``case_backlog_full`` (48 jobs of 64 1x2 1024-QAM vectors sent back to
       back fill the buffer before the 8x8 job, then the tree idle bound),
       ``case_backlog`` (the same bound after eight such jobs, which leave 164
       vectors in the buffer), ``test-front`` (512-entry buffer full and wrapping)
   * - A rejected job's status beat can leave before its descriptor has passed
       QR and the estimator, so the context store frees a descriptor it does
       not hold yet and later frees a live context.
     - serious
     - The context store counts such early done pulses and drops the rejected
       descriptor when it arrives. An assertion allows this for rejected
       jobs only.
     - ``regs`` and ``errors`` at the top level, ``test-ctx``, formal proof of
       the context store
   * - A job with the prior option, run with test_en held high, leaves with
       wrong LLRs. The level engine's penalty-table and stored-prior flops
       have the clock gate as their only enable, so in test mode they load
       every cycle and the next bundle overwrites values that a bundle still
       being emitted needs.
     - serious
     - Every flop behind a clock gate whose value is needed while the gate
       is off also takes the gate's enable condition as its load enable.
     - ``prior_test_mode`` (flop and macro builds), ``test-lvl`` (test-mode
       runs)
   * - With scan inserted, a 0 shifted into the reset synchronizer's second
       flop clears the block in mid-shift. That flop drives every
       asynchronous clear and test_en never reaches it, so the internal
       reset cannot be controlled in test mode.
     - serious
     - While test_en is high, the synchronizer wrapper drives the internal
       reset from rst_ni directly.
     - ``test_mode_reset``, ``test-rst`` (unit bench of the wrapper)
   * - ``make pnr`` lays out the level engine only at position 0 (the flop
       build), never the register-file-macro build of positions 1 to 15,
       and runs at two positions write one folder.
     - moderate
     - ``make pnr`` lays out hx_lvl at positions 0, 1 and 15, each in a
       folder with its own summary, and fails if any of them fails.
     - ``make pnr``
   * - ``make synth`` passes with a negative slack estimate and when the
       constraint file has not fully applied, and it synthesizes without the
       layout's don't-use list.
     - moderate
     - ``make synth`` fails on any negative path and on any constraint that
       did not apply, and uses the layout's don't-use list.
     - ``make synth``

Quality reports
---------------

The plan for the per-stream SNR and EVM reports changed the architecture, so
it was reviewed the same way before its design started. Each case below held
for the plan as first written, and the plan was changed for each.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix
     - Test or run
   * - 8x8 16-QAM, K = 2, 16-vector jobs, m_axis_tready low for 400 cycles:
       every engine fills both banks, and after the release the last engine
       drains a bundle every 3.5 cycles. A quality unit that cannot refuse a
       bundle overwrites decisions or pairs one bundle's ŷ with another's
       decisions.
     - serious
     - The quality unit's room joins the LLR generator's leaf room, a short
       decision queue sits behind it, and the job sums are double-buffered.
       The ŷ FIFO's head is checked against the bundle being finished.
     - ``qual_stall`` (K = 2 and K = 10, reports bit-exact), the FIFO head
       assertion in every top-level test
   * - 8x8 1024-QAM at 40 dB: the tree's Q6.11 scaled R rounds to about
       0.0128 in unit energy, and row 0's fifteen terms add error energy of
       about 2.0e-4 against a true 1.0e-4, so EVM reads 4.8 dB high. A weak
       stream's SNR is 1.3 dB off the same way.
     - serious
     - The context carries four more fraction bits of the scaled R, which
       the loader broadcasts in one more beat within its budget.
     - ``make qual-accuracy`` (30 to 40 dB at 256- and 1024-QAM, weak streams
       near 0 dB SNR)
   * - 1x1 16-QAM, σ² = 1, y = 0.7 + j0.3: record 0 is (+1, +1), but the least
       bias-corrected metric picks (+3, +1), which the LLR signs encode.
     - moderate
     - The LLR generator hands the least-z candidate of every member to the
       quality unit.
     - ``qual_least_z`` (low-SNR 16-QAM jobs where the two differ, reports
       bit-exact), the model's own case in ``model-check``
   * - 8x8 QPSK, K = 10: the status beat leaves 17 cycles after the first
       vector, but 26 logarithms through one log unit finish near 38, so the
       next job's vectors wait behind a missing report.
     - moderate
     - SNR and the EVM offset are formed at slot load, the report option
       rides in the end-of-job record, and the status beat of a report job
       waits until its report is queued, so the two leave back to back.
     - ``qual_idle`` (at most 8 idle cycles at every shape), ``make perf``
       with reports on for every set
   * - One 8x8 report job with m_axis_tready low after the status beat:
       BUSY reads 0 while the report waits, and a reset taken then loses it.
     - moderate
     - A report job counts in STATUS until its report beat is accepted.
     - ``qual_busy`` (BUSY and the jobs-in-flight count read while the
       report beat is held)
   * - A priori input, 8x8 1024-QAM with priors, K = 10, a vector every 10
       cycles: a TLAST inside vector v + 1's prior beats makes v the job's
       last, so v waits for v + 1 and its first LLR comes at about 241
       cycles.
     - serious
     - A vector is released at its own last beat. A TLAST inside its prior
       beats delivers it with the missing priors zero, marks it last and
       reports TRUNCATED with the prior-cut flag.
     - ``prior_tlast`` (TLAST on every prior beat of the first, a middle
       and the last vector, bit-exact), ``perf_t2_latency`` and
       ``perf_t2_8x8_1024`` with ``+prior`` (latency from each vector's last
       prior beat, at 16-QAM and 1024-QAM), ``test-front``
   * - A priori input, 8x8 at K = 10 with one more cycle per engine: 223
       measured cycles plus sixteen engine cycles and an LLR stage leave no
       margin under 240, for jobs without priors too.
     - serious
     - No engine gains a stage and K + 3 holds. The penalty table is formed
       when a bundle arrives, π enters beside the square, and the side heads
       carry registered sums of increment and π.
     - ``perf_t2_latency`` with and without ``+prior``, ``test-lvl`` (the
       K + 3 assertion and the 200-cycle contract run with priors)
   * - A priori input, 2x2 QPSK, K = 16: a bit with channel evidence +90
       codes and L_A = +100 has an a posteriori value of 190, clipped to
       127, so an extrinsic value taken from it is 27. With L_A = +127 it
       is 0 for every bit the decoder trusts.
     - serious
     - The extrinsic value comes from the unsaturated difference of the
       minima less 16·L_A and is saturated once.
     - ``make prior-check`` (exhaustive max-log at K = 16 on 2x2 QPSK and
       1x2 16-QAM with strong priors), ``test-llr``, ``model-check``
   * - A priori input under m_axis backpressure with more than 128 prior
       vectors buffered: a separate 128-entry prior store wraps and gives
       vector e + 128's priors to vector e.
     - moderate
     - The prior beats are stored in the raw vector buffer as one to three
       more entries after their vector, so 512 entries hold 128 vectors at
       8x8 1024-QAM with no new storage.
     - ``prior_full_buffer`` (8x8 1024-QAM and 1x2 QPSK, bit-exact),
       ``test-front``, the raw buffer's order proof
   * - A priori input, found while the model was written: with the
       extrinsic option and every prior zero, a difference of minus half a
       code rounded half upward gives 0 where the a posteriori LLR is −1, so
       zero priors do not give the output of the job without priors.
     - moderate
     - The extrinsic value rounds the magnitude of its difference half away
       from zero, as the a posteriori LLR does.
     - ``prior_zero`` (all three jobs equal at every shape), ``test-llr``,
       ``model-check``
   * - Found while the front end's take path was moved off ``sets_i``: a
       header accepted in cycle T whose set is committed disabled in T must
       be rejected, while a header accepted in T before a commit of its
       set in T + 1 must hold the set so that the commit is refused. The
       front end sees a commit only through ``sets_i``, so a check
       registered inside it cannot tell the two apart.
     - serious
     - The configuration sets register each set's checks with the commit
       that writes the set (``set_ok_o``), and the take pulse is formed from
       those bits and the header's own registered rules.
     - ``commit_header`` (a header at every offset from −3 to +4 cycles
       around a commit of its set and of another set), ``commit_race``,
       ``test-front`` (commits in the header's cycle and the cycle before),
       ``a_set_ok`` in both units
