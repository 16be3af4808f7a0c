# Hexham-MIMO

Hexham-MIMO is a soft-output K-best MIMO detector in SystemVerilog for up to
eight spatial streams on eight receive antennas. It takes jobs (a channel, a
noise variance and 1 to 64 received vectors) on a 256-bit AXI4-Stream and
returns 8-bit max-log LLRs on a 128-bit AXI4-Stream, with registers on APB4
and one level interrupt. It targets about 400 MHz on ASAP7. This is version
1.2, release 1.0 with per-stream SNR and EVM reports for link adaptation and
an a priori LLR input for iterative detection and decoding, and the ID
register reads 0x48580102.

```
 s_axis ─► hx_front ─┬─► hx_qr ─► hx_cond ─► hx_ctx (64 contexts) ─┐ context broadcast
 (256b)              │                                             ▼
                     └─► raw vector buffer ─► hx_rot ─► hx_tree (16 × hx_lvl) ─► hx_llr ─► hx_out ─► m_axis
                                                │ ŷ                                │ hard    ▲     (128b)
                                                └─────────────────────────────► hx_qual ─────┘ reports
 APB4 ─► hx_regs ◄─► hx_cfg (8 configuration sets)                                          irq ◄──┘
```

## Features

- QPSK to 1024-QAM, chosen per stream, 1 to 8 streams on up to 8 antennas
- sorted MMSE QR by complex Givens rotations on the noise-augmented channel,
  with the column order from a pivoted Cholesky running ahead, and a
  QR-based condition-number estimate
- distributed K-best level engines with K up to 16, chosen from κ, the PED gap
  γ and an optional SIC shortcut
- max-log LLRs with MMSE bias correction, counter-hypothesis clipping and
  8-bit saturation
- eight configuration sets written through staging registers and one commit,
  with every vector detected under the set version its job was accepted with
- per-job status beats, counters, an error log and interrupts
- per-stream SNR and EVM reports, one beat after the status beat of every
  job whose set asks for them (SHAPE bit 17), formed by the quality unit
  from R, σ² and the detector's own hard decisions
- a priori LLRs for iterative detection and decoding: a job whose set has
  the prior option (SHAPE bit 18) carries each vector's a priori LLRs in one
  to three beats after it, the tree adds their max-log penalties to its
  distances, and the LLRs that leave are a posteriori LLRs or, with SHAPE
  bit 19, extrinsic LLRs; a job without the option is detected as in
  version 1.1
- RAMs on the PDK's one-port macros and register files above 4,096 bits on
  its 1R1W macros, with a test-mode input that opens the clock gates and
  takes the reset around its synchronizer for scan

The ports, packets and registers are in `doc/interface.rst`, the unit
boundaries in `doc/units.rst` and the test plan in `doc/verification.rst`.

## Running

```
make lint test elab     # the quick checks
make coverage           # line and branch coverage, see doc/coverage.rst
make -j2 formal         # the proofs, see doc/formal.rst
make perf               # full-length target measurements
make qual-accuracy      # the model's quality reports against double precision
make test-macro         # the top-level testbench on the macro models (part of make test)
make test-sim           # the top-level testbench under the simulator
make synth              # full-size synthesis at the slow corner
make mutants            # deliberate RTL faults against their tests
make pnr                # layout of each unit and the gate-level runs, outside CI, see doc/signoff.rst
```

CI runs `.ci/run`, which checks the packages and tools it needs and then runs
`make -k lint test elab coverage formal mutants`. Which tool runs each step,
and the versions, are in `tools/README.rst`. `make test` ends with a line
`N passed, M failed`; logs are under `build/`.

## Measured results

Every figure below was measured by the make target named beside it. The
rate, latency, switch and idle figures, with and without priors, were
measured on the RTL of commit 3e92753. Commit 157bf6f holds the RTL of the
closure of version 1.2 (rotation's third bundle buffer, the set checks
registered with each commit, the level engine without its prior output
register, and the split quality and LLR files), and `make perf` on it gave
every rate, latency, switch and input-rate figure of the table again. Its
RTL differs from that of 473f987 only in the QR rotation unit's root sum,
whose values are the same. Commit 87709c6 sums the level engine's penalty table in two steps with
the same values and cycles, and every measurement line of the top-level
suite came out the same on it. Commit c204bca gives every register behind a
clock gate a load enable of its own and takes the reset around its
synchronizer while test_en is high. With test_en low neither changes a value
or a cycle, and every measurement line of the top-level suite is the same on
it as on ad52d88. Without priors the figures are those of
version 1.1 to the cycle: every measurement line of `make test` is the same
on 3e92753 and on f76707a. The 1024-QAM rate and latency figures were
measured on commit efb0fd3, whose RTL is that of 87709c6, in a run of
`make perf` that gave every other figure of its lines as listed here. The
QR and κ figures were measured on 48ea858. The QR unit's root sum changed
in 157bf6f with the same values and cycles, and `make test-qr` over the same
ten seeds gave the same worst latency and intervals on it. The coverage, mutant and CI figures come from the runs
named in their rows. The accuracy of the reports was measured on the
model of commit 8a3ea77, the backlog figures on commit 6640b23 and the BER
and model κ figures on release 1.0, and the model's path without priors has not
changed since. The figures of the model with priors come from the model of
commit 6263c1b. The rate, latency, switch, backlog and idle figures come
from port activity only. Coverage and proof results are in `doc/coverage.rst` and
`doc/formal.rst`, and the layout of each unit in `doc/signoff.rst`.

| figure | target | measured | make target |
|---|---|---|---|
| 8x8 rate, fixed K = 10, new channel every 16 vectors, 10,000 vectors | ≥ 0.95 of one vector per 10 cycles | 1.000 | `make perf` (perf_t1_8x8) |
| 4x4 rate, same conditions | ≥ 0.95 of one vector per 5 cycles | 1.000 | `make perf` (perf_t1_4x4) |
| 8x8 first LLR after the vector's last input beat, K = 10, context resident, no vector waiting ahead | ≤ 240 cycles | 223 cycles | `make perf` (perf_t2_latency) |
| first vector of a job after an idle period. At target 1's input rate every vector waits for its job's preprocessing and sees about this figure | reported | 502 cycles | `make perf` (perf_t2_latency) |
| bubble cycles per switch between two sets (8x8, 4x4, 2x2, 1x2) | ≤ 16 | 2.04 at most | `make perf` (perf_t4_switch) |
| targets 1, 2 and 4 with the report option on in every set | as above | 1.000 (8x8), 1.000 (4x4), 223 cycles (502 after idle), 2.04 at most | `make perf` (the `+report` runs) |
| targets 1, 2 and 4 with priors on in every set, latency from the vector's last prior beat | as above | 1.000 (8x8), 1.000 (4x4), 223 cycles (501 after idle), 2.46 at most | `make perf` (the `+prior` runs) |
| targets 1 and 2 at 1024-QAM, without / with priors on in every set, latency from the vector's last input beat | as above | 1.000 / 1.000 (8x8), 1.000 / 1.000 (4x4), 229 / 229 cycles (508 / 505 after idle) | `make perf` (perf_t1_8x8_1024, perf_t1_4x4_1024, perf_t2_8x8_1024) |
| input beats a cycle in the 1024-QAM target 1 runs, from the first header to the last vector's last beat, without / with priors | reported (the port takes one a cycle) | 0.170 / 0.467 (8x8), 0.287 / 0.676 (4x4) | `make perf` (perf_t1_8x8_1024, perf_t1_4x4_1024) |
| output of jobs without priors, against version 1.1 | bit-identical | every beat of every test without priors equal to the model, whose path without priors is unchanged, and every measurement unchanged | `make test` |
| output with all priors zero, against the same job without the option, a posteriori and extrinsic | bit-identical at every shape | equal at every shape | `make test` (prior_zero) |
| prior jobs of the RTL against the model, both output options | bit-exact | every beat of the prior tests equal | `make test` (prior_*) |
| idle cycles before a report job's status beat, m_axis ready, every shape | ≤ 8 | 7 (8x8 QPSK) | `make test` (qual_idle) |
| report beats of the RTL against the model | bit-exact | every report beat of `make test` equal | `make test` |
| model SNR against double precision, 8x8 and 4x4 streams in range | ≥ 99% within 0.5 dB, none beyond 1 dB | 100.00% of 12,766 within 0.5 dB, worst 0.324 dB | `make qual-accuracy` |
| model EVM against double precision, same decisions, streams in range | ≥ 99% within 0.5 dB, none beyond 1 dB | 99.99% of 12,768 within 0.5 dB, worst 0.730 dB | `make qual-accuracy` |
| QR latency from the channel handshake / channel interval, 8x8 | ≤ 160 / ≤ 160 cycles | 153 / 142 cycles | `make test-qr QR_SEEDS="1 2 3 4 5 6 7 8 9 10"` |
| QR channel interval, 4 streams | ≤ 80 cycles | 74 cycles | `make test-qr QR_SEEDS="1 2 3 4 5 6 7 8 9 10"` |
| κ estimator latency / interval, 8x8 | ≤ 160 / ≤ 160 cycles | 133 / 119 cycles | `make test-cond` |
| κ estimator interval, 4 streams | ≤ 80 cycles | 59 cycles | `make test-cond` |
| output bubbles after a short 1x2 1024-QAM backlog (164 vectors waiting), before an 8x8 job | ≤ 16 cycles | 9 cycles | `make test` (case_backlog) |
| output bubbles after a 1x2 1024-QAM backlog that fills the raw vector buffer, before an 8x8 job | ≤ 16 cycles | 0 cycles | `make test` (case_backlog_full) |
| rotation's offer of a two-stream bundle after the one-row bundle that ends a one-stream job | ≤ 8 cycles, rotation's budget for a bundle | within the budget at seeds 1 to 40 (4129b6f); version 1.2 9 cycles | `make test-ctx-tail` |
| model BER gap to double-precision K-best, 8x8 16-QAM, K = 10 | ≤ 0.5 dB at 10^-2 | 0.00 dB | `make ber` |
| model BER gap to double-precision K-best, 4x4 256-QAM, K = 10 | ≤ 0.5 dB at 10^-2 | 0.03 dB | `make ber` |
| model BER with a priori LLRs of mutual information 0.5 against none, 8x8 16-QAM / 4x4 256-QAM, K = 10 | lower SNR at 10^-2 | 2.50 dB / 4.25 dB lower | `make ber` |
| model BER gap to the double-precision prior-mode search, same priors, 8x8 16-QAM / 4x4 256-QAM, K = 10 | ≤ 0.5 dB at 10^-2 | 0.00 dB / 0.03 dB | `make ber` |
| model L_APP and extrinsic LLRs at full K against exhaustive max-log, 2x2 QPSK and 1x2 16-QAM, 0 to 20 dB | within the derived bound, at most 1 code | worst 0.564 codes, none beyond | `make prior-check` |
| model vectors with a PED saturated by penalties, at the points of `make ber` with its priors and with priors of 127 with and against every bit | reported; the LLRs of such a vector are stated in `doc/tree.rst` | none at any point of `make ber`; against every bit, 53% of vectors 2 dB below them; both minima saturated gave at most 3 codes | `make prior-saturation` |
| κ within a factor of two of the SVD value, model | 95% of 10,000 8x8 channels | 99.76% | `make kappa` |
| κ within a factor of two of the SVD value, RTL | 95% of 10,000 8x8 channels | 99.79% | `make kappa-rtl` |
| line / branch coverage of `rtl/` | ≥ 90% / ≥ 90% | 99.4% / 98.8% (7,025 of 7,067 lines, 1,371 of 1,388 branches, fresh clone of e4f5917) | `make coverage` |
| cover points of the test plan hit | all | 191 of 191 (fresh clone of e4f5917), 13 of them for the test-mode tests | `make coverage` |
| mutants killed, proved equivalent, waived, listed | 30 rows, at most 2 waived | 48 rows (30 across the units, 8 over the quality unit, 10 over the files of the a priori input): 34 killed, 12 proved equivalent, 2 waived, none listed (fresh clone of e4f5917) | `make mutants` |
| cells after synthesis, ASAP7 RVT slow corner, with the layout's don't-use list | | 3,301,299 (589,067 registers) on c204bca | `make synth` |
| cell area after synthesis, macros included | | 510,101 µm² (c204bca) | `make synth` |
| SRAM and register-file macros after synthesis | | 6 fakeram7_256x256, 179 fakeregfile_32x46 (8 of them the quality unit's R store, none in engine 0) and 19 fakeregfile_64x64 (10 of them the LLR generator's L_A FIFO), the same as version 1.2 (c204bca) | `make synth` |
| worst setup slack at 2.5 ns, synthesis estimate of the layout | ≥ 0 | +4.6 ps (`hx_lvl_bank`), no listed path below zero; the flattened detector +52 ps (c204bca) | `make synth` |
| cells of the level engine at positions 0 / 1 / 15 and of the rotation unit, synthesized for layout | | 83,937 / 136,900 / 95,047 (c204bca) and 72,244 (4129b6f) | `make pnr-hx_lvl PNR_PARAMS=Position=N`, `make pnr-hx_rot` |
| layout of every run of `PNR_RUNS`, the level engine at positions 0, 1 and 15, ports referenced to each corner's own tree | every net routed, no router DRC, setup and hold ≥ 0 at WC and BC, routed netlist proved equal | the level engine passes at positions 0, 1 and 15 on c204bca, each at its first attempt (worst setup 105.0 ps at WC and worst hold 11.8 ps at BC, both at position 0); every other unit passes on its final RTL, which c204bca does not change, each at its first or second attempt (worst setup 39.2 ps, `hx_cfg` at WC; worst hold 4.8 ps, `hx_qr` at BC); `doc/signoff.rst`, Per-corner port clock | `make pnr-UNIT`, `make pnr-hx_lvl PNR_PARAMS=Position=N` |
| gate-level: the detector netlist through the top-level tests of `pnr/gls/suite.txt`, the test-mode tests among them | pass | 8 of 8 passed on the netlist of c204bca, with a swap file of 16 GB (Known issues) | `make gls-top-test` |
| gate-level: the detector netlist from X through reset and register reads | pass | pass (netlist of c204bca, 6 s, 4.5 GB) | `make pnr-gls-top` |
| gate-level: the register block netlist from X through reset and APB accesses | pass | pass (c204bca) | `make pnr-gls` |
| raw vector buffer: items of a vector and up to three prior entries leave in order, whole, once, and within the stated waits | proved | proved unbounded by induction at RawDepth 4 and 8 (commit 65ca163) | `make formal` (hx_front_rawbuf, hx_front_rawbuf_order) |
| every property of the proof harnesses as concurrent SVA in the simulator, 20,000 random cycles each | no failure | no failure in the four harnesses | `make formal` (formal-sim-4state) |
| whole CI run from a fresh clone, 8 cores | about 30 min (aim), 120 min (limit) | 22 min 59 s, every stage passed (commit e4f5917, with the machine otherwise idle: lint 0.2, test 3.7, elab 0.0, coverage 3.4, formal 0.8, mutants 14.9 min) | `.ci/run` |
| whole CI run from a fresh clone, pinned to 2 cores | under 100 min | 84 min 39 s on commit f6cf808, every stage passed (lint 0.4, test 20.7, elab 0.1, coverage 13.0, formal 3.4, mutants 47.2 min), with a testbench build and two tests on the other cores in its first minutes and those cores idle after | `taskset -c 0,1 .ci/run` |

`make synth` synthesizes the whole detector at the slow corner without the
cells that the layout's don't-use list bars, and ends with the worst estimate
slack of every module that the estimate lists. It fails on any listed path
below zero and on a constraint that synthesis could not apply. On commit
c204bca the flattened detector meets 2.5 ns with 52 ps to spare, on an
engine's table write (`u_prior.level_q` to `group_q`), and the modules that
synthesis builds apart keep 4.6 ps (`hx_lvl_bank`, `before_q` to
`before_q`), 18.9 ps (`hx_lvl_fc`) and 55.0 ps (`hx_qr_mul`), every other
module 105 ps or more. Synthesis sizes each path of these modules down
until it just meets the clock, so they sit a few ps above zero in every
run. Without the don't-use list the RTL of ad52d88 synthesized to 3,125,918
cells and 448,368 µm², against 3,236,863 cells and 502,043 µm² with it, and
63% of the cells of that netlist were sizes that the layout may not use.

The switch figure is the extra time of a run alternating between two sets
against the mean of runs that stay on each set, per switch. For 8x8 1024-QAM
alternating with 1x2 QPSK the alternating run is 10.6 cycles a switch faster
than that mean, because the two shapes overlap, so that pair bounds nothing.

## Known issues

Each failing test is listed with its reason in `dv/tests/known_issues.txt`.
None of these is a data corruption or a hang.

- At fixed K = 16 one 2x2 16-QAM decision of the model at 14 dB differs from
  exhaustive ML by more than 0.25 σ² (make model-check-k16). The
  double-precision K-best makes the same decision.
- Place and route (`make pnr`, outside CI) is run unit by unit, each unit
  whole, as `doc/signoff.rst` records, and `hx_kctl` is signed off inside
  the `hx_lvl` layout. After the clock tree the ports of a unit are
  referenced to the earliest and latest register clock pins of its own tree
  at each corner. Under these constraints every run of `PNR_RUNS` (the
  level engine at positions 0, 1 and 15) routes with no DRC, no negative setup
  or hold slack at either corner and a proved equivalence, each at its
  first or second attempt. The reference pins are chosen after the clock
  tree, and the routed tree reaches up to 47 ps past them (`hx_qr` at the
  slow corner). Timed again by hand with the ports on the routed extremes,
  every port path still meets, but `make pnr` does not make that check.
  `hx_tree` and the whole detector are not laid out.
- With no set using the report option the output is that of release 1.0 bit
  for bit, and the cycles are those of release 1.0 except that the context
  store's writer can take one cycle more for a context when it meets the
  loader's read of the new fraction word, which shows at the ports only
  while the context ring or its queue is full (`doc/quality.rst`).
- The simulator's build of the top-level testbench on the detector netlist
  (`make gls-top-test`) does not fit the machine's 23 GB without swap. It
  peaks in the simulator's own process, which elaborates and plans the
  netlist before any code is compiled, and no build option lowers that
  peak by more than about a fifth. With a swap file of 16 GB the build on
  the netlist of c204bca passed, and the memory and swap in use on the
  machine peaked at 24.7 GB (`doc/signoff.rst`, Gate-level results).
- No DRC deck was run beyond the router's own checks, because the platform
  has none for ASAP7.
- The top-level tests on the detector netlist (`make gls-top-test`) run in a
  two-state build, from random register and macro contents, because the
  simulator's build of the C++ testbench has no X. The start from X is
  covered by `make pnr-gls-top`, through reset and register reads only.
- The elaboration check warns that the tree's root register and registers
  of the level engines, the K controllers, the LLR generator, the quality
  unit, the output formatter and the FIFO wrapper clock blocks that read
  registers of the same edge. These registers reach the enables of
  the engines' clock gates, which the check reads as black boxes, so it does
  not see the gates' latches. A two-flop case behind the gate model samples
  the value from before the edge in Verilator and in the simulator.
