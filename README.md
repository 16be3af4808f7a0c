# Hexham-MIMO

Hexham-MIMO is a soft-output K-best MIMO detector in SystemVerilog for up to
eight spatial streams on eight receive antennas. It takes jobs (a channel, a
noise variance and 1 to 64 received vectors) on a 256-bit AXI4-Stream and
returns 8-bit max-log LLRs on a 128-bit AXI4-Stream, with registers on APB4
and one level interrupt. It targets about 400 MHz on ASAP7.

```
 s_axis ─► hx_front ─┬─► hx_qr ─► hx_cond ─► hx_ctx (64 contexts) ─┐ context broadcast
 (256b)              │                                             ▼
                     └─► raw vector buffer ─► hx_rot ─► hx_tree (16 × hx_lvl) ─► hx_llr ─► hx_out ─► m_axis
                                                                                                    (128b)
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

The ports, packets and registers are in `doc/interface.rst`, the unit
boundaries in `doc/units.rst` and the test plan in `doc/verification.rst`.

## Running

```
make lint test elab     # the quick checks
make coverage           # line and branch coverage, see doc/coverage.rst
make -j2 formal         # the proofs, see doc/formal.rst
make perf               # full-length target measurements
make test-sim           # the top-level testbench under the simulator
make synth              # full-size synthesis at the slow corner
make mutants            # deliberate RTL faults against their tests
make pnr                 # layout of each unit, outside CI, see doc/signoff.rst
```

CI runs `.ci/run`, which checks the packages and tools it needs and then runs
`make -k lint test elab coverage formal mutants`. Which tool runs each step,
and the versions, are in `tools/README.rst`. `make test` ends with a line
`N passed, M failed`; logs are under `build/`.

## Measured results

The rate, latency, switch and backlog figures below were measured on the RTL
at the commit that updated this table, each by the make target named beside
it, and come from port activity only. The BER and κ figures were measured on the model by
the targets named, and the synthesis figures by `make synth` on the RTL as
committed with this table. Coverage and proof results are in
`doc/coverage.rst` and `doc/formal.rst`.

| figure | target | measured | make target |
|---|---|---|---|
| 8x8 rate, fixed K = 10, new channel every 16 vectors, 10,000 vectors | ≥ 0.95 of one vector per 10 cycles | 1.000 | `make perf` (perf_t1_8x8) |
| 4x4 rate, same conditions | ≥ 0.95 of one vector per 5 cycles | 1.000 | `make perf` (perf_t1_4x4) |
| 8x8 first LLR after the vector's last input beat, context resident | ≤ 240 cycles | 222 cycles | `make perf` (perf_t2_latency) |
| first vector of a job after an idle period | reported | 500 cycles | `make perf` (perf_t2_latency) |
| bubble cycles per switch between two sets (8x8, 4x4, 2x2, 1x2) | ≤ 16 | 2.04 at most | `make perf` (perf_t4_switch) |
| QR latency from the channel handshake / channel interval, 8x8 | ≤ 160 / ≤ 160 cycles | 153 / 142 cycles | `make test-qr` |
| QR channel interval, 4 streams | ≤ 80 cycles | 74 cycles | `make test-qr` |
| κ estimator latency / interval, 8x8 | ≤ 160 / ≤ 160 cycles | 133 / 119 cycles | `make test-cond` |
| κ estimator interval, 4 streams | ≤ 80 cycles | 59 cycles | `make test-cond` |
| output bubbles after a short 1x2 1024-QAM backlog (164 vectors waiting), before an 8x8 job | ≤ 16 cycles | 8 cycles | `make test` (case_backlog) |
| output bubbles after a 1x2 1024-QAM backlog that fills the raw vector buffer, before an 8x8 job | ≤ 16 cycles | 0 cycles | `make test` (case_backlog_full) |
| whole CI run from a fresh clone, 8 cores | well within 120 min | not measured on this commit (lint to formal took 17 min in a run shared with other jobs) | `.ci/run` |
| model BER gap to double-precision K-best, 8x8 16-QAM, K = 10 | ≤ 0.5 dB at 10^-2 | 0.00 dB | `make ber` |
| model BER gap to double-precision K-best, 4x4 256-QAM, K = 10 | ≤ 0.5 dB at 10^-2 | 0.03 dB | `make ber` |
| κ within a factor of two of the SVD value, model | 95% of 10,000 8x8 channels | 99.76% | `make kappa` |
| κ within a factor of two of the SVD value, RTL | 95% of 10,000 8x8 channels | 99.79% | `make kappa-rtl` |
| cells after synthesis, ASAP7 RVT slow corner | | 2,996,088 (655,774 registers) | `make synth` |
| cell area after synthesis | | 430,034 µm² | `make synth` |
| worst setup slack at 2.5 ns, synthesis estimate of the layout | ≥ 0 | +38 ps | `make synth` |

The switch figure is the extra time of a run alternating between two sets
against the mean of runs that stay on each set, per switch. For 8x8 1024-QAM
alternating with 1x2 QPSK the alternating run is 10.6 cycles a switch faster
than that mean, because the two shapes overlap, so that pair bounds nothing.

## Known issues

Each failing test is listed with its reason in `dv/tests/known_issues.txt`.

- At fixed K = 16 one 2x2 16-QAM decision of the model at 14 dB differs from
  exhaustive ML by more than 0.25 σ² (make model-check-k16). The
  double-precision K-best makes the same decision.
- Two mutants survive their tests and are neither proved equivalent nor
  waived (rows 5 and 24). Each is listed in `dv/tests/known_issues.txt` with
  the reason we believe it is equivalent; the proofs tried did not finish.
  Two more are waived, six are proved equivalent and the rest are killed, as
  `doc/verification.rst` records.
- Place and route (`make pnr`, outside CI) was run unit by unit, each unit
  whole, as `doc/signoff.rst` records. Eight of eleven units route with no
  DRC, no negative slack at either corner and a proved equivalence.
  `hx_kctl` misses setup at its own ports by 62.6 ps on a path that in the
  detector runs between registers of `hx_lvl`. The `hx_qr` layout of the
  Givens design has not been run to the end. Its last run met setup and
  hold after global routing and finished detailed routing with no DRC
  violation, but ended before its final report because the disk was full. The
  equivalence check of `hx_cond` gave no answer. `hx_tree` and the whole
  detector are not laid out, so their slack is the synthesis
  estimate only.
- The gate-level runs (`make pnr-gls`, `make pnr-gls-top`) cover reset from
  X and register accesses only. No test of the top-level suite has been run
  on a netlist.
- A third of the gates are the level engines' parent banks, kept in flops
  because the PDK has no two-port macro.
- The elaboration check warns (SV-258) that registers of the rotation unit,
  the level engines, the K controllers and the LLR generator clock blocks
  that read registers of the same edge. These registers drive the enables of
  the engines' clock gates, which the check reads as black boxes, so it does
  not see the gates' latches. A two-flop case behind the gate model samples
  the value from before the edge in Verilator and in the simulator.
