Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second review of the plan added the
cases marked R2. Every case below held for the plan, and the plan was changed
for each. The last column names the test or run that covers the case, and
its state on the current design.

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
     - Job-end flag beside each raw vector buffer entry, in-order end-of-job
       queue with the delivered count, dispatch closes jobs on the flag.
     - TBD
   * - SIC at a single-parent level fires every time, so the final list
       collapses to one path and every LLR is clipped.
     - serious
     - SIC only at levels with at least two parents; a member's root level
       always enumerates.
     - TBD
   * - SIC survivors leave in parent order, so the LLR generator takes a
       larger PED as the hard decision.
     - serious
     - SIC survivors still go through the minimum finder without refill.
     - TBD
   * - H given for unit-energy 16-QAM makes a noise-free symbol 3 slice as 1
       on the integer grid.
     - serious
     - Each column of R is scaled by its stream's constellation constant after
       the condition-number estimate.
     - TBD
   * - The residual update on the per-level critical path misses the 240-cycle
       latency.
     - serious
     - Records leave with the next-level residual; deeper residuals follow a
       cycle or two behind; parallel subtractor bank in the slicer.
     - TBD
   * - Sorted Givens QR with the pivot choice after each round takes about
       296 cycles against 160.
     - serious
     - The order comes from a pivoted Cholesky of the Gram matrix running
       ahead of the rotations.
     - TBD
   * - Four detection slots stall 2x2 jobs alternating between two sets.
     - moderate
     - Eight slots.
     - TBD
   * - Clock gating stops the loading bank while the previous engine still
       sends parents.
     - moderate
     - The controller gates only the emit side.
     - TBD
   * - A QPSK root asked for ten survivors has only two children.
     - moderate
     - K_out is capped at K_in times the PAM size; the other records carry
       passengers only.
     - TBD
   * - σ² = 0 leaves σ and 1/σ² undefined.
     - moderate
     - σ² is clamped to a minimum code with a status flag.
     - TBD
   * - κ of the regularised matrix underestimates κ of the channel.
     - moderate
     - κ is formed for the channel itself (see the R2 case below).
     - TBD
   * - Passengers need a second parent-bank read per cycle.
     - moderate
     - Passengers sit in their own array, read in record order.
     - TBD
   * - A job's own preprocessing cannot fit the 240-cycle latency.
     - moderate
     - The latency target applies to vectors whose context is resident; the
       first vector after an idle period is reported beside it.
     - TBD
   * - A one-port raw vector buffer cannot feed 8-vector bundles.
     - moderate
     - Two macros interleaved by entry parity.
     - TBD
   * - A context with a real 16x16 R does not fit 16 words.
     - moderate
     - The context holds the complex R.
     - TBD
   * - R2. Max-log LLRs from the regularised PED keep the MMSE bias. At 1x1
       16-QAM, σ² = 0.1 and a received 2.1/√10, the bit favours the inner
       level although the outer one is nearer.
     - serious
     - The LLR generator subtracts σ²‖s‖² from each final candidate and takes
       the hard decision and both bit minima over the whole corrected list.
     - TBD
   * - R2. A header naming a set between two register writes captures a
       half-written set.
     - serious
     - Staging registers and one COMMIT write; a commit meeting a header on
       the same set is refused.
     - TBD
   * - R2. A six-stream bundle behind an 8x8 bundle reaches engine 12's single
       pass-through register before the 8x8 bundle has left.
     - serious
     - Pass-through bundles use the engine's normal banks under the same
       start rule.
     - TBD
   * - R2. Subtracting σ² from a rough λ_min estimate makes a channel with a
       zero column look well conditioned (κ about 3.5).
     - serious
     - Both estimators run on R1 of H without σ²; a near-zero pivot forces
       the maximum κ.
     - TBD
   * - R2. Preprocessing budgeted at one channel per 160 cycles halves the
       4x4 rate with a new channel every 16 vectors.
     - serious
     - QR and the estimator sustain one channel of four streams or fewer every
       80 cycles.
     - TBD
   * - R2. A 128-vector raw buffer cannot hide an 8x8 job's preprocessing
       behind a backlog of 1x2 jobs.
     - moderate
     - The raw vector buffer holds 512 vectors on two 256x256 macros.
     - TBD
