Coverage
========

We measure line and branch coverage of every file in ``rtl/`` with Verilator
(``--coverage-line --coverage-user``), over the top-level suite and the unit
benches that test a unit more deeply than the top level can. ``make coverage``
builds, runs, merges and checks in one step and fails when:

- the total line or branch coverage of ``rtl/`` is below 90%;
- a cover point of ``dv/tb/cover_points.txt`` is never hit;
- a data folder holds no data, the cover counts are missing, a run fails
  outside ``dv/tests/known_issues.txt``, or an exclusion no longer matches its
  source line.

How it runs
-----------

``dv/coverage/coverage.mk`` holds the target, and the Makefile includes it.

- ``coverage-build`` builds the top-level testbench into
  ``build/coverage/obj`` with the sources and options of ``tb-build``
  (``TB_VFLAGS``, ``TB_SRCS``, ``MODEL_SRCS``) plus the coverage options.
- The runner takes ``dv/tb/suite.txt`` followed by
  ``dv/coverage/suite_cov.txt``. Every run gets ``+coverage_dir=``, and the
  testbench writes ``build/coverage/data/TEST.SEED.dat`` after its final
  checks, so runs in parallel never share a file. A run listed as a known
  issue still writes its data and still counts.
- The QR, κ, LLR, context/rotation and quality port benches are rebuilt
  with the coverage options from the file lists of their own fragments, into
  ``build/coverage/unit/``, and run on the seeds their ``test-`` targets use.
  They build while the top-level testbench builds.
- ``dv/coverage/coverage_check.py`` merges every data file, keeps the points
  of ``rtl/``, applies ``dv/coverage/exclusions.txt`` and writes
  ``build/coverage/report.txt`` with the per-file table, the cover points,
  the excluded points with their reasons and every point left uncovered.

A point is counted once per source position, summed over instances and runs,
so a line in ``hx_lvl`` is covered when any of the sixteen engines reaches it.
The line figure counts source lines, and a line is covered when a block or
branch arm that contains it ran. The branch figure counts the arms of every
``if``, ``case`` and ``?:`` that Verilator instruments.

On 8 cores the whole target took between 6 and 10.5 minutes in three runs
before the unit benches were compiled in small files, most of it in the C++
compile of the instrumented top level (about 5 minutes alone).

Results
-------

The coverage stage of ``.ci/run`` on a fresh clone of commit e4f5917, whose RTL
is that of c204bca, gave 7,025 of 7,067 lines (99.4%) and 1,371 of 1,388
branches (98.8%), with 191 of 191 cover points, and the table below is from
that run. ``hx_lvl_prior.sv`` has 45 of 49 lines, and the four it misses are
the ``return`` arms of the case in ``pair_term``, the kind of arm that this
Verilator does not count (see the level engine package below). We did not
examine them further.

========================  ==============  =============
file                      lines           branches
========================  ==============  =============
hx_cfg.sv                 94/94           10/10
hx_cond.sv                157/162         58/58
hx_cond_chol.sv           216/216         74/74
hx_cond_kappa.sv          125/125         44/44
hx_cond_power.sv          144/144         42/42
hx_cond_rsqrt.sv          28/28           6/6
hx_cond_seed.sv           149/149         0/0
hx_ctx.sv                 204/204         48/48
hx_front.sv               244/244         76/76
hx_front_rawbuf.sv        42/42           24/24
hx_kctl.sv                56/56           14/14
hx_lib/hx_clkgate.sv      3/3             2/2
hx_lib/hx_fifo.sv         16/16           10/10
hx_lib/hx_rf_1r1w.sv      6/6             4/4
hx_lib/hx_rst_sync.sv     6/6             4/4
hx_lib/hx_sram_sp.sv      6/6             4/4
hx_llr.sv                 223/223         44/44
hx_llr_emit.sv            50/50           16/16
hx_llr_extrinsic.sv       14/14           6/6
hx_llr_hard.sv            57/57           18/18
hx_llr_prior.sv           18/18           8/8
hx_llr_slot.sv            55/55           14/14
hx_lvl.sv                 140/140         52/52
hx_lvl_bank.sv            69/70           32/33
hx_lvl_fc.sv              142/142         32/32
hx_lvl_free.sv            26/26           20/20
hx_lvl_out.sv             45/45           24/24
hx_lvl_param.sv           74/74           20/20
hx_lvl_pkg.sv             69/76           11/18
hx_lvl_prior.sv           45/49           20/20
hx_out.sv                 89/89           22/22
hx_qr.sv                  73/73           32/32
hx_qr_factor.sv           156/159         54/56
hx_qr_givens.sv           190/198         71/74
hx_qr_gparam.sv           19/19           6/6
hx_qr_gparam_coef.sv      11/11           6/6
hx_qr_gparam_mul.sv       9/9             0/0
hx_qr_gparam_node.sv      29/29           8/8
hx_qr_gparam_norm.sv      37/37           0/0
hx_qr_gram.sv             70/70           29/29
hx_qr_grot.sv             207/218         11/14
hx_qr_grot_scale.sv       27/27           8/8
hx_qr_mul.sv              16/16           6/6
hx_qr_out.sv              52/52           10/10
hx_qr_rsqrt.sv            26/26           4/4
hx_qr_schur.sv            15/15           10/10
hx_qr_tables.sv           2309/2309       0/0
hx_qual.sv                181/181         74/74
hx_qual_code.sv           135/138         39/40
hx_qual_err.sv            125/125         26/26
hx_qual_log2.sv           19/19           8/8
hx_qual_report.sv         43/43           14/14
hx_regs.sv                156/156         46/46
hx_rot.sv                 208/208         90/90
hx_rot_prior.sv           57/57           18/18
hx_rot_recip.sv           31/31           18/18
hx_rot_row.sv             40/40           8/8
hx_rot_seed.sv            130/130         0/0
hx_tree.sv                42/42           16/16
**total**                 7025/7067       1371/1388
                          (99.4%)         (98.8%)
========================  ==============  =============

Earlier runs gave these figures. The coverage stage of ``.ci/run`` on a fresh clone of commit 157bf6f, the
final RTL, gave 7,021 of 7,063 lines (99.4%) and 1,363 of 1,380 branches
(98.8%), with 178 of 178 cover points.
The coverage stage of ``.ci/run`` on a fresh clone of commit 473f987, with
rotation's third bundle buffer, the set checks registered in ``hx_cfg``, the
level engine without its prior output register and the split of
``hx_qual.sv`` and ``hx_llr.sv``, gave 7,016 of 7,058 lines (99.4%) and
1,363 of 1,380 branches (98.8%), with 178 of 178 cover points. Every line and
branch of ``hx_cfg.sv``, ``hx_front.sv``, ``hx_rot.sv``, ``hx_lvl_fc.sv``,
``hx_llr.sv``, ``hx_llr_emit.sv``, ``hx_qual.sv`` and ``hx_qual_report.sv``
is covered there. ``hx_lvl_prior.sv`` has 43 of 47 lines, and the four it
misses (77 to 80) are the ``return`` arms of the case in ``pair_term``, the
kind of arm that this Verilator does not count (see the level engine
package below). We did not examine them further.

On the RTL of the a priori input (commit 3e92753) ``make coverage`` gave
149 of 149 cover points. The coverage stage of ``.ci/run`` on a fresh
clone of commit 47370d8, whose level engine sums its penalty table in two
steps, gave 6,947 of 6,989 lines (99.4%) and 1,341 of 1,358 branches
(98.7%), with 149 of 149 cover points. On a fresh clone of b89f296, with the
same RTL and the ``prior_saturate`` test, it gave the same line and branch
figures with 155 of 155 cover points. Before that input, the coverage stage of
``.ci/run`` on a fresh clone of commit a1662bc gave 6,387 of 6,417 lines and
1,193 of 1,202 branches with 80 of 80 cover points. On commit 867d1cd, the
quality reports as they landed, ``make coverage`` gave 6,172 of 6,202 lines
and 1,159 of 1,168 branches. Before the reports, the
coverage stage of ``.ci/run`` on a fresh clone of commit 049f2b9 (RTL of
6640b23) gave 5,602 of 5,629 lines and 1,000 of 1,008 branches with 58 of
58 cover points. On release 1.0
(commit 30ced35) ``make coverage`` gave 5,575 of 5,602 lines and 980 of 988
branches with 54 cover points, and the same figures came from fresh clones
of commits fd86968 and b3bb7e4. On fd86968 the coverage build and run of the
QR bench took 740 s of the runner's 900 s limit for a unit target, and on a
machine loaded with layouts it ran past that limit. The unit benches are now
compiled in small files, and on b3bb7e4 the same target took 147 s.

The generated QR table, the κ seed table and the reciprocal seed table of
rotation are 2,588 of the counted lines. Without them the line figure is
4,437 of 4,479 (99.1%). Among the points left uncovered are seven lines and
seven branches of functions in ``hx_lvl_pkg.sv`` and one line and branch of
``hx_lvl_bank.sv``, listed in ``build/coverage/report.txt``. Those of
``hx_lvl_pkg.sv`` are described below. In a coverage build of the engine
benches, the only point of ``hx_lvl_bank.sv`` left at zero is line 223, the
arm of the assertion helper ``win_least`` that finds a contender ahead of the
winner. It was not examined further.

Most of what is left uncovered in the QR unit is the saturation of the
Givens array's rotated rows and rounded sums (``hx_qr_grot.sv``), which no
channel of the tests reaches, and the default arms of its state machines.
The points are listed in ``build/coverage/report.txt``. In the quality
unit, three lines and one branch of the code clamp in ``hx_qual_code.sv``
are counted as not run. The code bench of ``make test-qual``, which drives
both ends of the clamp, is not part of the coverage run. The port bench of
the same target joined the run as ``cov-unit-qual`` after the figures above
were taken, and on its own it does not reach those points either.

Exclusions
----------

``dv/coverage/exclusions.txt`` names each excluded point by file, line,
optionally the arm (``else``, ``cond_then``), and the exact text of that
line. The check fails when the text has moved, so an exclusion cannot
silently cover new code. Every exclusion is unreachable:

======================================  ===============================================
point                                   reason
======================================  ===============================================
``hx_cond_chol`` state default          reset to StIdle, only enum values assigned,
                                        one of four encodings unused
``hx_cond_power`` state default         four enum values fill the 2-bit state
``hx_front`` parser default             reset to PkHeader, only enum values assigned
``hx_qr_factor`` state default          reset to FcIdle, only enum values assigned
``hx_qr_gram`` state default            four enum values fill the 2-bit state
``hx_lvl_bank`` idle arm                the bank clock is gated by load or win, so
                                        the flops never clock with both low
``hx_llr`` ``term_entry``,              evaluated only at elaboration for the
``term_table``                          localparam TermTable
``hx_qr_schur`` ``entry_row``,          evaluated only at elaboration for generate
``entry_col``                           localparams
``hx_qr_gram`` 1/σ² clamp               only the smallest noise code could reach it,
                                        and ``sigma_zero`` runs that code without
                                        reaching it
======================================  ===============================================

Points left uncovered
---------------------

These points stay in the figures as uncovered:

- ``hx_cond.sv`` ``grid_scale``, every arm. The function runs for every
  scaled column, but each arm ends in ``return``. On a small probe module,
  Verilator 5.052 counted no arm of a ``case`` or ``if``/``else if`` that
  ends in ``return`` inside a function, although the arms ran. It did count
  such arms in ``hx_rot_row`` under the context bench, so we do not exclude
  these points as a tool limit.
- The saturation arms of the rounding functions in ``hx_qr_givens.sv``
  (``round_r``, ``round_q``, ``round_diag``), ``hx_qr_grot.sv``
  (``rotate``) and ``hx_qr_factor.sv`` (``round_row``, ``saturate_a``), and
  the generate-time function ``first_slot`` of ``hx_qr_grot.sv``. They end
  in ``return`` as well. We have not shown whether the QR value ranges can
  reach the saturation arms, so they are neither excluded nor claimed as
  reached.
- The default arm of the Givens array's state machine (``hx_qr_givens.sv``),
  which is reset to its idle state and only assigned its three enum values.
  It is not excluded.
- Seven ``if`` arms that end in ``return`` in ``hx_lvl_pkg.sv``, one line
  and one branch each: the saturation of ``child_ped`` (line 130), both
  early returns of ``cand_before`` (195, 198), both bounds of ``sat_res``
  (230, 233) and both ends of ``clamp_k`` (240, 243). Every one of them
  runs, but no test can make its count rise. In the C++ that Verilator
  generated for the engine benches, such an arm sets the result and jumps
  to the end of the function, and the arm's counter is incremented nowhere
  in the model. The ``if`` arm of ``symbol_penalty``, which has no
  ``return``, is counted. These points are not excluded, and the RTL is not
  rewritten for the tool.

We showed that the seven arms run from the same coverage data. A function's
block point counts its calls and the ``else`` arm counts the calls that go
past the ``if``, so the difference is the number of times the arm ran. We
built the engine benches at positions 1, 6 and 15 with the coverage options
of the top level (with ``--x-assign unique --x-initial unique``, without
which the data held no point of the package) and ran the seeds of
``test-lvl``. The differences are evaluations of the combinational logic,
not bundles:

==========================  ====  ===============  ===========================
arm                         line  evaluations      runs
==========================  ====  ===============  ===========================
``child_ped`` saturation    130   246,036          random and reset
``cand_before`` validity    195   1,585,658        random and reset
``cand_before`` PED         198   1,357,265        random and reset
``sat_res`` upper bound     230   1,343            random and reset
``sat_res`` lower bound     233   1,529            random and reset
``clamp_k`` from 0          240   11,129           ``+kclamp``
``clamp_k`` above 16        243   18,634           ``+kclamp``
==========================  ====  ===============  ===========================

The front end rejects a set with a K field of 0 or above 16, and the
condition-number unit gives ``chan_k`` of 0 only to a rejected job, so no
detected bundle of the top level reaches the two arms of ``clamp_k``. The
``+kclamp`` runs of ``test-lvl`` drive such K fields into the engines and
the chain and compare every record with the model (``tree.rst``).

Added test
----------

``cov_collinear`` (``dv/tb/tb_cov_tests.cpp``, four seeds in
``dv/coverage/suite_cov.txt``) sends full-scale channels whose columns repeat
column 0 with alternating sign, at 2x2 QPSK, 4x8 16-QAM and 8x8 64-QAM, with
noise codes 16, 17, 4096 and 0xFFFFFF, under output backpressure, and compares
every beat with the model. It was written for the QR saturation arms above.
It passes, and it reached no point that the rest of the suite does not.
It is compiled into every build of the testbench, but only the coverage
suite runs it.

What is not measured
--------------------

- Toggle, expression and FSM coverage are not collected.
- Continuous assignments carry no points in Verilator's line coverage, so
  ``hx_detector.sv`` and the pure wiring of other files do not appear.
- Assertions are enabled in every run and fail it, but they are not coverage
  points. ``--coverage-user`` would count ``cover property`` statements, and
  the RTL has none.
- The tree bench (``test-lvl``) is not merged. Its coverage build takes
  about 8 minutes on 4 cores, and merged with the top level it added no
  point. ``doc/tree.rst`` gives its per-engine figures.
- The front-end bench (``test-front``) is not merged. The top level already
  reaches every point of ``hx_front``, ``hx_cfg`` and ``hx_regs``.
