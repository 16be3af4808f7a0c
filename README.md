# Hexham-MIMO

Hexham-MIMO is a soft-output K-best MIMO detector in SystemVerilog for up to
eight spatial streams on eight receive antennas. It takes jobs (a channel, a
noise variance and 1 to 64 received vectors) on a 256-bit AXI4-Stream and
returns 8-bit max-log LLRs on a 128-bit AXI4-Stream, with registers on APB4
and one level interrupt. It targets about 400 MHz on ASAP7. This is version
1.1, release 1.0 with per-stream SNR and EVM reports for link adaptation,
and the ID register reads 0x48580101.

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
- RAMs on the PDK's one-port macros and register files above 4,096 bits on
  its 1R1W macros, with a test-mode input for the clock gates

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
rate, latency, switch, report, coverage and synthesis figures were measured
on the RTL of version 1.1 (commits 867d1cd and c6dd29b, whose RTL is the
same), and the accuracy of the reports on the model of commit 8a3ea77, which
forms them as 1.1 does. The backlog and gate-level figures were measured on
commit 6640b23, before the reports. The QR, κ and BER figures were measured
on release 1.0, whose QR RTL, κ estimate and model of the detection path
are unchanged since. The rate, latency, switch, backlog and idle figures come
from port activity only. Coverage and proof results are in
`doc/coverage.rst` and `doc/formal.rst`, and the layout of each unit in
`doc/signoff.rst`.

| figure | target | measured | make target |
|---|---|---|---|
| 8x8 rate, fixed K = 10, new channel every 16 vectors, 10,000 vectors | ≥ 0.95 of one vector per 10 cycles | 1.000 | `make perf` (perf_t1_8x8) |
| 4x4 rate, same conditions | ≥ 0.95 of one vector per 5 cycles | 1.000 | `make perf` (perf_t1_4x4) |
| 8x8 first LLR after the vector's last input beat, context resident | ≤ 240 cycles | 223 cycles | `make perf` (perf_t2_latency) |
| first vector of a job after an idle period | reported | 502 cycles | `make perf` (perf_t2_latency) |
| bubble cycles per switch between two sets (8x8, 4x4, 2x2, 1x2) | ≤ 16 | 2.04 at most | `make perf` (perf_t4_switch) |
| targets 1, 2 and 4 with the report option on in every set | as above | 1.000 (8x8), 1.000 (4x4), 223 cycles (502 after idle), 2.04 at most | `make perf` (the `+report` runs) |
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
| model BER gap to double-precision K-best, 8x8 16-QAM, K = 10 | ≤ 0.5 dB at 10^-2 | 0.00 dB | `make ber` |
| model BER gap to double-precision K-best, 4x4 256-QAM, K = 10 | ≤ 0.5 dB at 10^-2 | 0.03 dB | `make ber` |
| κ within a factor of two of the SVD value, model | 95% of 10,000 8x8 channels | 99.76% | `make kappa` |
| κ within a factor of two of the SVD value, RTL | 95% of 10,000 8x8 channels | 99.79% | `make kappa-rtl` |
| line / branch coverage of `rtl/` | ≥ 90% / ≥ 90% | 99.5% / 99.2% (6,172 of 6,202 lines, 1,159 of 1,168 branches) | `make coverage` |
| cover points of the test plan hit | all | 80 of 80 | `make coverage` |
| mutants killed, proved equivalent, waived, listed | 30 rows, at most 2 waived | 38 rows (30 across the units, 8 more over the quality unit): 26 killed, 10 proved equivalent, 2 waived, none listed (commit be0d220) | `make mutants` |
| cells after synthesis, ASAP7 RVT slow corner | | 2,584,333 (473,528 registers); before the reports (6640b23) 2,461,838 (461,669 registers) | `make synth` |
| cell area after synthesis, macros included | | 377,043 µm²; before the reports 360,340 µm² | `make synth` |
| register-file macros after synthesis | | 217 fakeregfile_32x46 (32 of them the quality unit's R store) and 9 fakeregfile_64x64; before the reports 185 and 4 | `make synth` |
| worst setup slack at 2.5 ns, synthesis estimate of the layout | ≥ 0 | −67 ps (see known issues) | `make synth` |
| cells of one level engine (position 0) / of the rotation unit / of the quality unit | | 97,689 (fae2ba6) / 23,961 (02769e0) / 105,587 (842d476) | `make pnr-hx_lvl`, `make pnr-hx_rot`, `make pnr-hx_qual` |
| gate-level: the detector netlist through the top-level tests of `pnr/gls/suite.txt` | pass | 4 of 4 pass (smoke 1–2, kfixed 1, shapes 1 in 595 s) | `make gls-top-test` |
| gate-level: the detector netlist from X through reset and register reads | pass | pass | `make pnr-gls-top` |
| gate-level: the register block netlist from X through reset and APB accesses | pass | pass | `make pnr-gls` |
| every property of the proof harnesses as concurrent SVA in the simulator, 20,000 random cycles each | no failure | no failure in the four harnesses | `make formal` (formal-sim-4state) |
| whole CI run from a fresh clone, 8 cores | about 30 min (aim), 120 min (limit) | 15 min 31 s, every stage passed (commit be0d220: lint 0.3, test 2.8, elab 0.0, coverage 2.5, formal 0.8, mutants 9.2 min); release 1.0 41 min (8adeeb4) | `.ci/run` |
| whole CI run from a fresh clone, pinned to 2 cores | under 100 min | 72 min 22 s, every stage passed (commit 9b7ccb3: lint 0.4, test 21.8, elab 0.1, coverage 10.2, formal 2.8, mutants 37.1 min); release 1.0 109 min 18 s (845eddf, mutants 67 min) | `taskset -c 0,1 .ci/run` |

Both runs pinned to two cores shared the machine with layouts and builds on
its other six cores. Commit 9b7ccb3 holds the build and test changes on the
RTL and tests of release 1.0. Version 1.1 was not timed on two cores. Its
8-core run from a fresh clone (be0d220) had the machine to itself.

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
- Place and route (`make pnr`, outside CI) was run unit by unit, each unit
  whole, as `doc/signoff.rst` records. `hx_qr` is proved equal to its RTL
  in seven parts. `hx_kctl` is signed off inside the `hx_lvl` layout.
  The ports of a unit are timed from a virtual clock that takes the earliest
  and latest clock arrival of the unit's own tree as its latency. Under it
  `hx_regs`, `hx_cfg`, `hx_out`, `hx_ctx`, `hx_rot` and `hx_llr` route with
  no DRC, no negative slack at either corner and a proved equivalence.
  `hx_front` misses setup at the slow corner by 87.2 ps, from `sets_i`
  through the shape check to `take_valid_o`, a path from input to output for
  which the port clock leaves 291 ps, and hold at the fast corner by 19.6 ps
  on a register output. `hx_lvl` misses hold at the fast corner on register
  outputs, by 20.4 ps at position 1 (`emitting_q` to `out_next_valid_o`) and
  by 3.5 ps at position 0. `hx_qual`, `hx_cond` and `hx_qr` were laid out
  with their ports on the ideal clock, where they passed.
  `hx_tree` and the whole detector are not laid out.
- The synthesis estimate of the whole detector misses 2.5 ns by 67 ps on
  version 1.1 (commit 867d1cd), on a path inside the QR unit's Givens
  parameter stage (`u_qr.u_givens.u_gparam.u_norm.leaf_q` to `norm_q`),
  whose RTL the reports did not change and whose layout meets setup. The
  latest path moves between units from one RTL change to the next: 610d90d
  met the clock with 2 ps to spare (a path in the QR unit), fae2ba6 missed
  by 96 ps (`m_axis_tready` into the vector counter, since fixed), 6640b23
  missed by 76 ps (the condition-number unit's column scaling) and 867d1cd
  by 67 ps. After these attempts the miss is listed with the figure of the
  final RTL.
- The gate-level runs (`make pnr-gls`, `make pnr-gls-top`, `make
  gls-top-test`) were not repeated on the netlist of version 1.1. Their
  figures are those of 6640b23, before the reports.
- With no set using the report option the output is that of release 1.0 bit
  for bit, and the cycles are those of release 1.0 except that the context
  store's writer can take one cycle more for a context when it meets the
  loader's read of the new fraction word, which shows at the ports only
  while the context ring or its queue is full (`doc/quality.rst`).
- `make gls-top-test` passed on the netlist of 6640b23 beside other runs
  (a layout and test builds). The simulator's build of the testbench on the
  netlist peaked at 20.4 GB. `shapes` seed 1 took 595 s, so the netlist
  tests have a wall-clock limit of their own, twice that time.
- No DRC deck was run beyond the router's own checks, because the platform
  has none for ASAP7.
- The top-level tests on the detector netlist (`make gls-top-test`) run in a
  two-state build, from random register and macro contents, because the
  simulator's build of the C++ testbench has no X. The start from X is
  covered by `make pnr-gls-top`, through reset and register reads only.
- The elaboration check warns that the tree's root register and registers
  of the level engines, the K controllers, the LLR generator, the output
  formatter and the FIFO wrapper clock blocks that read registers of the
  same edge. These registers reach the enables of
  the engines' clock gates, which the check reads as black boxes, so it does
  not see the gates' latches. A two-flop case behind the gate model samples
  the value from before the edge in Verilator and in the simulator.
