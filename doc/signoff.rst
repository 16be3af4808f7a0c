Sign-off
========

The detector synthesizes to about 3.3 million cells (``make synth``), far
past the 40,000 cells that the layout flow takes whole, so we take it through
layout unit by unit. Every unit is synthesized alone and placed and routed on
ASAP7 under the stock OpenROAD-flow-scripts from one config
(``pnr/config.mk``) and one SDC (``pnr/hx_unit.sdc``). Every unit is laid out
whole at its full size, because none has a parameter that shrinks it.
``hx_tree`` holds sixteen level engines (``hx_lvl``), which take three forms,
and the engine is laid out at positions 0, 1 and 15, one of each. Engine 0
keeps its arrays in flops and engines 1 to 15 in register-file macros, and
engine 15 has no next level to pass residuals and priors to. Positions 2 to
14 differ from 1 and 15 only in the widths of the macro arrays. Which tool runs each step is in ``tools/README.rst``.

Place and route
---------------

``make pnr`` runs outside CI. For each run of ``PNR_RUNS``, a unit or a unit
with parameters of its top, it synthesizes the unit with the RVT slow-corner libraries and the platform's don't-use list,
places and routes it to ``finish``, reads the figures below from the routed
design and proves the routed netlist equal to the RTL. A unit passes when
every signal net is routed, the router reports no DRC violation, setup and
hold slack are not negative at either corner and the equivalence check
passes. ``make pnr-UNIT`` runs one unit into ``build/pnr/UNIT``, and ``make
pnr-hx_lvl PNR_PARAMS=Position=N`` one engine position into
``build/pnr/hx_lvl.Position-N``. ``make pnr`` then reads the summary of
every run and fails if one is missing, incomplete or misses a limit. It
also runs ``make synth``, which fails on any path of the estimate below
zero and on a constraint that synthesis could not apply, and the
gate-level runs.

Constraints
~~~~~~~~~~~

Every unit gets the budgets of the top level (``syn/hx_detector.sdc``) at its
own ports. In the detector a port of a unit faces a register of another unit
on the same clock tree, so once the tree is built the ports are timed from
the clock pins of the unit's own tree, and not from the ideal clock at the
port. Time is in ps.

=====================  ===========  ================================================
constraint             value        applies to
=====================  ===========  ================================================
clock period           2500         ``clk``, and the virtual clock ``clk_io``
                                    before the clock tree
clock uncertainty      50           setup and hold, on both clocks
input delay, maximum   1000         every input but ``clk``, ``rst_ni`` included,
                                    from the latest clock pin of each corner
input delay, minimum   50           every input but ``clk``, from the earliest
                                    clock pin of each corner
output delay, maximum  1000         every output, to the earliest clock pin of
                                    each corner
output delay, minimum  50           every output, to the latest clock pin of
                                    each corner
driving cell           BUFx2        every input but ``clk``
output load            2 fF         every output
=====================  ===========  ================================================

While the clocks are ideal, the port delays are given on ``clk_io``, which
has no latency, so the ports see the ideal edge. After the clock tree is
built, ``pnr/hold_repair.tcl`` calls ``pnr/io_latency.tcl``, which reads the
arrival of ``clk`` at every register and macro clock pin at each corner and
finds each corner's earliest and latest pin. It then moves every port delay
to ``clk`` with ``-reference_pin``, keeping its value, and removes
``clk_io``. A delay referenced to a pin counts from the arrival of the clock
at that pin, which the timer takes at the corner of the check, so each corner
is timed against its own tree:

- an input is launched from the latest pin for setup and from the earliest
  for hold;
- an output is captured at the earliest pin for setup and at the latest for
  hold.

The extremes of the two corners need not be the same pins. Each delay is
therefore given once for each corner's pin, with ``-add_delay``, and at each
corner the worse of them holds, which is that corner's own extreme. Where
both corners share the pin it is given once.

The port delays keep the 40% and 50 ps of the top level and both clocks keep
its 50 ps of uncertainty, because the logic and wire on the far side of a
port and the jitter between two units are not in the unit's layout. A path
from an input straight to an output of a unit has 450 ps less the spread of
the tree at that corner (latest less earliest arrival) for setup, and needs
at least that spread less 50 ps for hold. There are no timing exceptions.
A port path shares the tree with its reference pin, so the timer takes off
the pessimism of their common clock path as it does between two registers.
In the final path reports of the runs below it is 0 on every port path, and
on ``hx_regs`` after CTS it was 1.2 ps on the hold check of ``pready``.

The flow writes the constraints after the clock tree into ``4_cts.sdc``,
which global routing reads and writes on, and detailed routing and the final
report read what global routing wrote. The reference pins are register clock
pins named by instance, and sizing keeps the instance name, so the delays
reach every later stage. With ``clk_io`` gone the flow's reference SDC step
after global routing (one clock only) defines ``clk`` anew twice and puts it
back. On ``hx_regs`` the constraints written by global routing, detailed
routing and the final report were the same as ``4_cts.sdc`` line for line.
The flow's own timing repair after the clock tree runs before the hook of
that step, so ``SKIP_CTS_REPAIR_TIMING`` turns it off and
``pnr/hold_repair.tcl`` moves the ports and then runs the same repair.

The pins are chosen on the tree after CTS, as the parasitics of placement
give it. After routing the arrivals move by a few ps, and the extremes can
move to other pins. The sign-off keeps the pins chosen after CTS, and the
report gives both.

``pnr/unit_report.tcl`` writes into the unit's ``signoff.txt``:

- every reference pin, read back from the constraints as they stand at the
  final report, with its early and late arrival at each corner
  (``io_reference_early`` and ``io_reference_late``);
- the latency that these give each corner, the earliest arrival of the early
  pins and the latest of the late ones (``io_latency_WC`` and
  ``io_latency_BC``, early/late);
- the range of the routed tree at each corner, its spread and its extreme
  pins (``tree_latency_*``, ``tree_spread_*`` and ``tree_pins_*``);
- the count of ports without both delays on a reference pin
  (``unreferenced_ports``), which must be 0 for the latency to be given;
- the count of hold buffers (``hold_buffers``).

The hold buffers are counted by name. ``repair_timing`` names every buffer
that it puts in for hold ``hold<N>`` and sizing keeps the name, so the count
is that of the routed instances with such a name, from every hold repair of
the run.

Until commit 762a3be the ports were timed from ``clk_io`` with a source
latency taken from the tree after CTS, the earliest arrival over both
corners as the early latency and the latest as the late one. One SDC latency
holds for every corner, so the early value came from ``BC`` and the late one
from ``WC``, and every port check paired a launch at one corner with a
capture at the other. The results of Port clock and A priori input below
were measured under that model.

Flow settings
~~~~~~~~~~~~~

- Corners ``WC`` (SS libraries, 0.63 V, 100 °C) and ``BC`` (FF libraries,
  0.77 V, 25 °C). The flow repairs and reports both.
- Core utilization 40%, aspect ratio 1, placement density 0.60. ``hx_kctl``
  has 1,202 port bits and 100 µm² of cells, so its die is sized for the pins
  at 10% utilization.
- The fakeram macros of ``hx_ctx`` and ``hx_front``, and the register-file
  macros of ``hx_lvl``, are placed by the flow with a halo of 2 µm.
- The clock tree is built to a skew limit of 60 ps. Without one the tree
  left the macro clocks at depth 3 and the registers at depth 6 to 13, 150
  to 350 ps apart at ``WC``, and every port path paid that spread through
  the latency of ``clk_io``, as the ports were then timed.
- Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), 40 ps for
  ``hx_ctx``, ``hx_rot`` and ``hx_llr`` (see Port clock and A priori input).
  After the clock tree, ``pnr/hold_repair.tcl`` moves the ports to the
  tree's clock pins, runs the flow's repair of setup and hold
  and then a second hold repair that may add buffers up to 60% of the
  instances, because the flow's pass stops at its buffer limit on the units
  with many inputs.
- ``hx_kctl`` is synthesized for speed (the options are in ``tools/tools.mk``).
- ``hx_qr`` is synthesized in seven parts, six of its modules alone and the
  rest with them as black boxes, and laid out with that hierarchy (see QR
  unit). It is placed at 30% core utilization and a placement density of
  0.50.
- ``hx_cond`` is synthesized in four parts, its three estimate units alone
  and the rest with them as black boxes, and laid out with that hierarchy
  (see Equivalence of hx_cond). Its synthesis keeps every register that is
  read, also constant and equal ones. Its core is placed at 38% utilization,
  because the 11,273 pins of the unit did not fit round the die at 40%, and
  at a placement density of 0.50, which gives room to the hold buffers on
  its inputs.
- ``hx_lvl`` is placed at 30% core utilization and a placement density of
  0.50. With its arrays in macros it has 15,661 µm² of cells, and its 1,264
  input bits need hold buffers (73,445 of its 366,369 routed instances with
  the ports on the ideal clock). At 40% these buffers packed the rows (see
  the engine's entry below).

Results
~~~~~~~

Each row was measured by ``make pnr-UNIT`` for its unit (``hx_qr`` by
``make pnr-layout-hx_qr`` and ``make pnr-equiv-hx_qr``, see QR unit), and
``make pnr`` runs them all. These rows were measured with the ports timed
from the ideal clock at the port, before the port clock above. The units
laid out again since have their figures in Port clock, A priori input and
Per-corner port clock below, which replace their rows here. Cells are after synthesis, instances after layout
(buffers, clock tree, tap and fill cells included). Slack is in ps, the worst
over all path groups, asynchronous recovery and removal included.

========  =======  =========  ======  ===  ========  =======  ========  =======  ===========
unit      cells    instances  routed  DRC  setup WC  hold WC  setup BC  hold BC  equivalence
========  =======  =========  ======  ===  ========  =======  ========  =======  ===========
hx_kctl   776      4,884      all     0    -62.6     52.7     141.5     7.0      pass
hx_regs   2,933    9,524      all     0    76.3      58.5     271.2     19.5     pass
hx_cfg    5,035    18,971     all     0    56.1      86.1     248.8     16.1     pass
hx_out    10,634   34,264     all     0    123.0     66.5     293.7     19.7     pass
hx_ctx    7,477    83,343     all     0    136.2     58.8     294.5     17.9     pass
hx_front  45,590   167,294    all     0    37.9      40.1     247.8     16.9     pass
hx_rot    23,961   73,032     all     0    49.9      44.5     271.1     15.7     pass
hx_llr    85,178   228,001    all     0    181.6     92.0     324.0     16.3     pass
hx_qual   105,587  308,447    all     0    60.8      27.4     264.2     13.3     pass
hx_lvl    97,689   366,369    all     0    -23.9     41.1     218.9     11.4     pass
hx_cond   223,445  659,103    all     0    54.2      75.8     377.5     14.4     pass
hx_qr     921,038  3,069,684  all     0    25.8      58.6     832.6     10.7     pass
========  =======  =========  ======  ===  ========  =======  ========  =======  ===========

``hx_ctx`` holds four fakeram7_256x256 macros, ``hx_front`` two,
``hx_rot`` four fakeregfile_64x64, ``hx_qual`` six fakeregfile_64x64 for
the ŷ FIFO and 32 fakeregfile_32x46 for the R store, and ``hx_lvl``
(position 0) fourteen fakeregfile_32x46 macros, nine for the parent array
and five for the passengers, in the RTL of these rows. In the final RTL the
R store of ``hx_qual`` takes eight fakeregfile_32x46 and flops, and engine 0
keeps its two-word arrays in flops, while positions 1 to 15 keep theirs on
macros (``doc/units.rst``). The equivalence
check compares them at their pins.

The RTL changed while these runs were made. The quality reports changed
``hx_regs``, ``hx_cfg``, ``hx_out``, ``hx_ctx``, ``hx_front``, ``hx_llr``
and ``hx_cond`` and added ``hx_qual``. The rows of the first six were
measured again on commit 5c722a7, whose sources of those units are those of
the final commit, and the row of ``hx_qual`` on 842d476, whose quality unit
is final. The row of ``hx_cond`` was measured on 5c722a7 at a placement
density of 0.50. Its first layout on that commit, at the default density of
0.60, missed setup at the slow corner by 17.8 ps, on paths from
``order_valid_i`` through about 24 hold buffers into the load enable of the
slot register, so ``pnr/config.mk`` now lowers the unit's density.

The other rows come from the work before the reports, and the files those
units are built from have not changed since. The row of ``hx_kctl`` was
measured on commit 1cd3617, the row of ``hx_lvl`` on fae2ba6, the row of
``hx_qr`` on fff521f (whose QR sources are those of e8c2df4) and the row of
``hx_rot`` on 02769e0, with comments and formatting in the RAM wrappers
changed since e16e230 and a parameter of the register-file wrapper that
only ``hx_lvl`` sets. ``hx_lvl`` on fae2ba6 announces the slot a cycle
ahead, forces the slicer's comparisons to the constellation and sizes the
parent array by position (``doc/tree.rst``). The run of ``hx_rot`` on
02769e0 gave the same figures as the one before it on 046d021, because the
RTL between them only gives the read enable of the Q1^H table a name.

Port clock
~~~~~~~~~~

The table gives each unit laid out with its ports on the ideal clock (ideal)
and on ``clk_io`` (port clock). Every figure was measured by the target in
the third column on the commit beside it. The ideal rows of commit a2b707f
were laid out from that commit with the constraints and settings it had, and
give the same slacks as the Results above. The ideal row of ``hx_lvl`` at
position 1 was laid out in the same way, with the parameter passed by the
scripts of ed6dd48. Hold buffers are counted by name as in Constraints,
from the routed netlist for the ideal rows. Both rows of ``hx_lvl`` at
position 0 are on the trimmed engine (see below). The latency is the early
and late source latency of ``clk_io`` in ps.

========  ==========  =====================================  =======  ============  ===========  ========  =======  ========  =======
unit      ports       measured by                            commit   hold buffers  latency      setup WC  hold WC  setup BC  hold BC
========  ==========  =====================================  =======  ============  ===========  ========  =======  ========  =======
hx_regs   ideal       make pnr-hx_regs                       a2b707f  1,613                      76.3      58.5     271.2     19.5
          port clock  make pnr-hx_regs                       0d90cc4  1,199         49.7/100.8   73.4      27.2     241.1     18.4
hx_cfg    ideal       make pnr-hx_cfg                        a2b707f  2,138                      56.1      86.1     248.8     16.1
          port clock  make pnr-hx_cfg                        0d90cc4  2,196         56.0/108.6   8.1       29.9     198.6     14.5
hx_out    ideal       make pnr-hx_out                        a2b707f  10,692                     123.0     66.5     293.7     19.7
          port clock  make pnr-hx_out                        ed6dd48  6,062         70.9/138.9   134.8     38.0     262.1     9.6
hx_ctx    ideal       make pnr-hx_ctx                        a2b707f  5,641                      136.2     58.8     294.5     17.9
          port clock  make pnr-hx_ctx                        ed6dd48  7,309         117.3/249.4  11.3      91.4     168.1     11.8
hx_front  ideal       make pnr-hx_front                      a2b707f  37,770                     37.9      40.1     247.8     16.9
          port clock  make pnr-hx_front                      0d90cc4  44,210        125.8/284.5  -87.2     69.7     104.9     -19.6
hx_rot    ideal       make pnr-hx_rot                        a2b707f  9,582                      49.9      44.5     271.1     15.7
          port clock  make pnr-hx_rot                        ed6dd48  4,780         83.5/187.2   53.6      35.3     203.4     10.2
hx_llr    ideal       make pnr-hx_llr                        a2b707f  17,855                     181.6     92.0     324.0     16.3
          port clock  make pnr-hx_llr                        ed6dd48  15,658        120.4/230.1  54.7      51.5     207.1     5.8
hx_lvl    ideal       make pnr-hx_lvl PNR_PARAMS=Position=1  a2b707f  80,614                     -36.8     38.3     246.2     15.8
(pos. 1)  port clock  make pnr-hx_lvl PNR_PARAMS=Position=1  ed6dd48  45,249        170.1/345.8  9.7       61.6     145.6     -20.4
hx_lvl    ideal       make pnr-hx_lvl PNR_PARAMS=Position=0  208d779  34,316                     32.1      90.7     296.1     15.9
(pos. 0)  port clock  make pnr-hx_lvl PNR_PARAMS=Position=0  208d779  28,864        141.3/272.3  65.4      49.0     199.7     -3.5
hx_qual   port clock  make pnr-hx_qual                       e98ec10  35,583        153.1/307.9  7.6       55.9     158.5     -50.3
hx_cond   port clock  make pnr-hx_cond                       e98ec10  107,121       235.6/437.6  11.5      35.1     135.2     -90.6
========  ==========  =====================================  =======  ============  ===========  ========  =======  ========  =======

The latency spans both corners, the early value from ``BC`` and the late
one from ``WC``. At ``WC`` an input is therefore launched before any
register of the unit is clocked, and at ``BC`` an output is captured after
every register has launched. Inputs therefore still need hold buffers at
``WC``, and outputs, which needed none on the ideal clock, now need them at
``BC``. The count fell on ``hx_regs``, ``hx_out``, ``hx_rot``, ``hx_llr``
and ``hx_lvl`` at position 1 and rose on ``hx_cfg``, ``hx_ctx`` and
``hx_front``. Setup slack fell on most units, because an input is now
launched at the late latency rather than at zero, while an output gains
only the early latency.
The tightest paths run from an input straight to an output, which has 450
ps less the spread of the tree for setup and needs at least the spread less
50 ps for hold. On ``hx_cfg`` the APB path from ``cfg_req_i`` to
``cfg_rsp_o`` has 8.1 ps of setup slack at ``WC``, and on ``hx_ctx`` the
path from ``ctx_valid_i`` to ``ctx_ready_o`` has 11.3 ps.

Two settings were changed during these runs, each with its reason in
``pnr/config.mk``:

- The skew limit of the clock tree. Without it, ``hx_ctx`` and ``hx_rot``
  (commit d35ce93) had their macro clocks at depth 3, 82.8/334.8 and
  69.2/265.0 ps of latency, and missed hold at ``BC`` by 145.4 ps from
  ``ctx_valid_i`` to ``ctx_ready_o`` and by 60.1 ps from ``vec_i`` to
  ``dispatch_ready_o``.
- The hold margin of ``hx_ctx``. With the skew limit and the margin of
  20 ps (commit cdc2fed) it missed hold at ``BC`` by 7.3 ps from the
  register ``bcast_o[177]`` to its port. The register launches at 125 ps of
  the fast tree and the port is captured at 249.4 ps, and the path lost
  about 27 ps between global routing and the routed design.

Earlier runs under the port clock made one repair pass after the clock
tree, the flow's repair with the larger buffer allowance. They gave the same
figures for ``hx_regs`` (commit 6a934f3), ``hx_rot`` and ``hx_llr`` (commit
cdc2fed) and figures within 10.5 ps of the rows above for ``hx_cfg`` and
``hx_out`` (commit 6a934f3, without the skew limit). ``hx_front`` on cdc2fed
stopped when that pass reached its buffer limit, so the flow's repair and
the second hold repair run as two passes again, as they did on the ideal
clock.

Four units miss under the port clock. ``hx_front`` and ``hx_lvl`` are
described here, and ``hx_qual`` and ``hx_cond`` after them.

- ``hx_front`` misses setup at ``WC`` by 87.2 ps from ``sets_i[138]``
  through the shape check of the named set to ``take_valid_o``. The path
  has 379 ps of logic from port to port against the 291 ps that the port
  clock leaves (450 ps less the spread of 158.7 ps), where it met with
  37.9 ps to spare on the ideal clock. It also misses hold at ``BC`` by
  19.6 ps from the register ``bank_job_q[381]`` to ``chan_o[2219]``. The
  setup path needs a register in the RTL.
- ``hx_lvl`` at position 1 missed setup at ``WC`` on the ideal clock by
  36.8 ps, from ``in_rec_i[23]`` to the slicer register ``u_fc.near_q``,
  with 80,614 hold buffers in the layout. Under the port clock it meets
  setup and misses hold at ``BC`` by 20.4 ps from ``emitting_q`` to
  ``out_next_valid_o`` (row of the table). The register launches
  at 163 ps of the fast tree and the port is captured at 345.8 ps. The same
  output ends the path from ``out_free_i`` through the start decision, which
  has 9.7 ps of setup slack at ``WC``, so the hold repair cannot pad the
  output further. Two other register outputs miss hold at ``BC``, by 15.1 ps
  (``out_cand_q[5]`` to ``out_rec_o[45]``) and 5.4 ps (``info_q`` to
  ``out_next_slot_o``). The first layout under the port clock (commit
  6a934f3, without the skew limit) had a tree of 112 to 464 ps at ``WC``,
  the register-file clocks at depth 3 and the registers behind the bank
  clock gates at depth 13, and a latency of 63.3/464.2 ps. It missed every
  check, worst on the path from ``out_free_i[2]`` to ``out_next_valid_o``
  (setup -98.8 ps at ``WC``, hold -285.5 ps at ``BC``), which then had at
  most 49 ps for setup and needed at least 351 ps for hold. The second
  layout, with the skew limit (commit d35ce93, one repair pass), gave
  45,350 hold buffers, 11.8 and 63.2 ps at ``WC``, 145.9 and -22.8 ps at
  ``BC``, on the same path as the row of the table, which was laid out
  with the two repair passes.

``hx_lvl`` at position 0 was laid out on the sources of commit 208d779,
whose engine 0 keeps a single slot in each parent bank and its arrays in
flops, once with the constraints and settings of a2b707f (ideal) and once
with those of ed6dd48 (port clock). The synthesis gave 55,059 and 55,646
cells and the layout 199,535 and 198,103 routed instances. On the ideal
clock the engine passes. Under the port clock it misses hold at ``BC`` by
3.5 ps from the passenger array's read register
``u_pass_rf.g_flops.rdata_padded`` to ``out_rec_o[334]``, another register
output captured at the late latency.

``hx_qual`` and ``hx_cond`` were laid out once under the port clock on
commit e98ec10, whose sources of both units are final (the split R store of
the quality unit, and the registered column scale factors and solve operands
of the estimator). Their ideal rows in Results are on the earlier RTL, so no
ideal figure of the final RTL and no ideal hold buffer count is given for
them. Both route with no DRC and a proved equivalence (``hx_cond`` in its
four parts and the layout step) and both miss hold at ``BC`` on the same
kind of path as ``hx_lvl``:

- ``hx_qual`` misses by 50.3 ps from ``active_q`` to ``room_o``. The same
  output ends the path from ``leaf_bnd_i`` to ``room_o``, which has 7.6 ps
  of setup slack at ``WC``, so the output cannot take more hold buffers.
- ``hx_cond`` misses by 90.6 ps from ``live_q`` to ``res_ready_o``, whose
  path from ``order_valid_i`` has 11.5 ps of setup slack at ``WC``, and by
  up to 74.7 ps from ``out_q`` to ``ctx_o``, paths with over 170 ps of setup
  slack that a larger hold margin would pad. The spread of its port clock
  is 202 ps, the widest of the units.

Every remaining miss under the port clock is on an output that a path from
an input also reaches (``take_valid_o``, ``out_next_valid_o``, ``room_o``,
``res_ready_o``), or on a register output next to one. Such an output must
meet setup within 450 ps less the spread and hold at least the spread less
50 ps after the fast tree launches, and the spread counts the slow tree
against the fast one. Registering these handshake outputs in the RTL, or a
latency for each corner (the early and late arrival of that corner's own
tree), would remove the conflict. Neither was done here, and the misses are
listed with the figures above.

``hx_qr``, whose RTL changed for the full-size timing (the norm sums of the
parameter unit, a register on the node mantissas of the Givens array, and
sums split into a low and a high part in the rotation pipeline), was laid
out once under the port clock on commit f76707a with ``make pnr-hx_qr
PNR_CORES=4``, and the run did not finish. Its seven parts synthesized to
935,499 cells and each passed the synthesis step of the equivalence check.
The flow then ran for about 100 minutes in clock-tree synthesis on a machine
shared with other work. Its hold repair found 87,486 endpoints with hold
violations, inserted 16,477 hold buffers and reported that 6,455 more fixes
had no room in the packed rows, and it stopped there with a worst hold slack
of −158 ps. At that point the flow held 15 GB and starved a CI run of
memory, so it was stopped. The unit's row in Results is still on the earlier
RTL and the ideal clock. The same port-clock conflict as in the units above
is likely, on a unit whose port latency spans the widest tree of the design,
and this attempt is listed as a miss.
``hx_kctl`` was not laid out again either, and its RTL has not changed.

A priori input
~~~~~~~~~~~~~~

The a priori input changed ``hx_front``, ``hx_rot``, ``hx_lvl`` (with
``hx_kctl``), ``hx_llr``, and the fields of ``hx_cfg``, ``hx_regs``,
``hx_ctx`` and ``hx_out``. We laid out each of them under the port clock,
and the table gives one row per run. A run's commit is the one that its
summary names, and its settings are those of ``pnr/config.mk`` at that
commit. ``hx_lvl (0)`` and ``hx_lvl (1)`` are the engines at positions 0 and
1 (``PNR_PARAMS=Position=0`` and ``1``).

The first attempts of ``hx_front``, ``hx_rot``, ``hx_llr`` and ``hx_lvl
(1)`` ran with the settings above. That of ``hx_lvl (1)`` ran on eb54fd5,
whose ``hx_lvl_prior.sv`` still summed the penalty table in one step (87709c6
sums the low label weights in pairs on arrival), and that of ``hx_rot`` on
5a0374b, whose rotation sources are those of 87709c6. Every later run is on
the final RTL and ran as ``make pnr-UNIT PNR_CORES=6``. Cells are after
synthesis, latency is the early and late source latency of ``clk_io`` and
slack is in ps.

===========  =======  =======  =======  =======  ===========  ========  =======  ========  =======  ===  ===========  ============================================
unit         attempt  commit   cells    hold     port         setup WC  hold WC  setup BC  hold BC  DRC  equivalence  make target
                                        buffers  latency
===========  =======  =======  =======  =======  ===========  ========  =======  ========  =======  ===  ===========  ============================================
hx_front     1        87709c6  62,862   56,089   140.8/289.9  −58.2     45.8     121.2     −27.1    0    pass         ``make pnr-hx_front``
hx_front     2        b400488  62,862   69,605   140.8/289.9                                                 not run      ``make pnr-hx_front``
hx_rot       1        5a0374b  62,990   37,934   129.3/272.5  2.7       56.3     164.3     −5.1     0    pass         ``make pnr-hx_rot``
hx_rot       2        b400488  62,990   56,912   129.3/272.5  5.0       74.4     166.4     14.3     0    pass         ``make pnr-hx_rot``
hx_llr       1        87709c6  97,836   21,398   148.9/312.1  3.0       57.2     152.6     −56.4    0    pass         ``make pnr-hx_llr``
hx_llr       2        b400488  97,836   34,648   148.9/312.1  6.8       56.7     155.3     −48.8    0    pass         ``make pnr-hx_llr``
hx_lvl (1)   1        eb54fd5  128,916  94,795   218.1/428.1  −21.5     13.0     143.9     −121.2   0    pass         ``make pnr-hx_lvl PNR_PARAMS=Position=1``
hx_lvl (1)   2        dd10236  129,289  93,914   243.1/456.4  −19.0     41.1     118.8     −93.9    0    pass         ``make pnr-hx_lvl PNR_PARAMS=Position=1``
hx_cfg       1        b400488  5,097    2,077    57.0/108.1   11.4      33.6     197.8     16.2     0    pass         ``make pnr-hx_cfg``
hx_regs      1        b400488  2,918    1,188    49.7/100.4   130.3     31.6     268.7     16.8     0    pass         ``make pnr-hx_regs``
hx_ctx       1        b400488  7,499    6,180    111.9/230.2  32.6      89.2     189.6     7.1      0    pass         ``make pnr-hx_ctx``
hx_out       1        b400488  10,647   5,936    71.8/139.4   144.7     41.0     266.6     8.2      0    pass         ``make pnr-hx_out``
hx_lvl (0)   1        b400488  76,335   69,798   189.7/365.6  −2.7      64.9     155.6     −25.2    0    pass         ``make pnr-hx_lvl PNR_PARAMS=Position=0``
hx_lvl (0)   2        b43b818  76,335   83,845   189.7/365.6                                                 not run      ``make pnr-hx_lvl PNR_PARAMS=Position=0``
===========  =======  =======  =======  =======  ===========  ========  =======  ========  =======  ===  ===========  ============================================

The second attempts of ``hx_front`` and ``hx_lvl (0)`` stopped in the
clock-tree step (see below), so their rows give the hold buffers inserted up
to that point and no routed figures.

Each unit at its best:

- ``hx_cfg``, ``hx_regs``, ``hx_ctx`` and ``hx_out`` meet both corners at
  their first attempt on the new RTL, with the settings above. The tightest
  paths are the APB path from ``cfg_req_i`` to ``cfg_rsp_o`` of ``hx_cfg``
  (11.4 ps of setup at ``WC``) and the register outputs ``bcast_o`` of
  ``hx_ctx`` and ``m_axis_tdata`` of ``hx_out`` (7.1 and 8.2 ps of hold at
  ``BC``).
- ``hx_rot`` meets both corners at its second attempt, with 5.0 ps of setup
  at ``WC`` (``root_ready_i`` to ``u_row.prod_q``) and 14.3 ps of hold at
  ``BC`` (``buf_pri_q`` to ``root_pri_o``).
- ``hx_llr`` misses hold at ``BC`` by 48.8 ps (second attempt), from
  ``held_q[1]`` to ``leaf_room_o``. The output ends the path from
  ``llr_ready_i``, which runs through the same gate and hold buffers with
  6.8 ps of setup slack at ``WC``, so no further buffer fits. Every path to
  ``llr_o`` now meets, with 4.8 ps of hold at worst.
- ``hx_front`` misses setup at ``WC`` by 58.2 ps and hold at ``BC`` by
  27.1 ps (first attempt), both at ``take_valid_o``, from ``sets_i`` and
  from ``header_q``.
- ``hx_lvl (1)`` misses setup at ``WC`` by 19.0 ps and hold at ``BC`` by
  93.9 ps (second attempt). The setup path runs from ``in_rec_i[21]``
  through a carry chain of the slicer into ``u_fc.near_q``, and it ends in
  six hold buffers (178 ps) that the register's short paths need. The hold
  path runs from ``emitting_q`` to ``out_next_valid_o`` through the gate
  that ``out_free_i`` also drives, and that input's path to the output has
  11.5 ps of setup slack at ``WC``. Register outputs to ``out_rec_o`` miss
  hold by up to 23.8 ps.
- ``hx_lvl (0)`` misses setup at ``WC`` by 2.7 ps (first attempt), from ``in_res_i`` to the
  bank register ``g_bank[0].u_bank.nxt_q``, and hold at ``BC`` by 25.2 ps
  on register outputs, from the prior store's output register
  ``u_prior.g_pass.out_q`` to ``out_pri_o`` and from ``out_ctl_q`` to
  ``out_rec_o`` (24.1 ps). Both ends of its port latency are registers of
  ``u_prior.g_pass.out_q``, which sit behind one clock gate. The path from
  ``out_free_i`` to ``out_next_valid_o`` meets, with 38.7 ps of setup at
  ``WC``.

The spread of the port clock (late less early latency) decides both the
hold buffers of every input and the room left on an output that an input
also reaches. For ``hx_lvl (1)`` we tried to narrow it with a tree of fewer
levels. Commit dd10236 let the tree use BUFx16f and BUFx24 beside BUFx10,
which drive longer wires and more pins at the same slew, and put the
non-default rule on every level above the registers. The tree came out 8 to
10 levels deep, with a latency of 243.1/456.4 ps against 218.1/428.1 ps, so
the spread stayed at 213 ps (210 ps before).

The tree report shows why. The latest clock pin is a register of the prior
store (``u_prior.g_pass.g_store[b].store_q``, two banks of 1,750 bits), and
each bank sits behind one clock gate. The report gives 280.7 ps at ``WC``
from a clock gate to the last of its registers, and the tree delays every
other register to match that branch. The spread therefore follows the depth
behind the gate and not the cells that build the tree. The same registers are
loaded straight from ``prior_i``, so they were also the worst hold endpoints
before repair (−206 ps), and the first hold pass stopped at its buffer limit
(30,968 buffers for 32,275 endpoints) before the second added 60,354.
The hold miss at ``BC`` fell from 121.2 to 93.9 ps and the setup miss from
21.5 to 19.0 ps, but the first attempt was on other RTL, so we do not credit
the tree with that. The setting was taken back in cd78f55, and position 0
was laid out without it.

The second attempts of ``hx_rot``, ``hx_llr`` and ``hx_front`` repaired hold
with a margin of 40 ps, as ``hx_ctx`` does (30e2414, b400488), to pad the
register outputs. Their trees came out as in the first attempts, with the
same latency. The margin closed ``hx_rot`` and every ``llr_o`` path of
``hx_llr``, while ``leaf_room_o`` stayed short as described above. On
``hx_front`` it did not fit. The rows were packed where the hold buffers
had to go, the first hold pass stopped at its limit after 15,131 buffers and
took the worst setup slack from −95.9 to −111.9 ps, and the second pass
reached its limit of 60% of the instances after another 54,474 buffers.
That limit stops the flow, so the run ended there. The front end's margin
was taken back to 20 ps in bad843e, and its first attempt stays the unit's best.
The second attempt of ``hx_lvl (0)`` took the same margin of 40 ps (b43b818)
for its register outputs and ended in the same way: the first hold pass
stopped at its limit after 18,237 buffers and the second reached the limit of
60% of the instances after another 65,608. The margin was taken back in
b1cc310, and the first attempt stays the best of position 0.

Narrowing the spread of the level engine needs a shallower branch behind the
prior store's clock gates at both positions, for example one gate for each
level of stored priors, or copies of the gate placed among its registers.
The first is tried in Per-corner port clock. The outputs that an input also
reaches (``take_valid_o``, ``leaf_room_o``, ``out_next_valid_o``) keep the
conflict described in Port clock.

Per-corner port clock
~~~~~~~~~~~~~~~~~~~~~

From commit 762a3be the ports are referenced to the clock pins of the unit's
own tree at each corner (see Constraints). No check in the detector launches
at one corner and captures at the other, so the spread that a port path pays
is now that of one corner's tree, and no longer the late arrival at ``WC``
less the early one at ``BC``. The hold buffers of the inputs and the room
left on an output that an input also reaches both follow that spread.

The table gives one row per run. A run's commit is the one that its summary
names, and its settings are those of ``pnr/config.mk`` at that commit.
Cells are after synthesis and slack is in ps. The latency is the early and
late arrival of the reference pins at each corner in the routed design, as
the final timing takes them. The spread before is that of the port clock in
the unit's last row under the earlier model (late less early latency), and
the spread at ``WC`` and ``BC`` is that of the routed tree at that corner.

============  =======  =======  =======  =======  ===========  ===========  ======  ======  ======  ========  =======  ========  =======  ===  ===========  ===================================================
unit          attempt  commit   cells    hold     latency WC   latency BC   spread  spread  spread  setup WC  hold WC  setup BC  hold BC  DRC  equivalence  make target
                                         buffers                            before  WC      BC
============  =======  =======  =======  =======  ===========  ===========  ======  ======  ======  ========  =======  ========  =======  ===  ===========  ===================================================
hx_regs       1        670989b  2,918    1,154    85.6/95.3    47.1/52.9    50.7    11.2    6.9     124.4     39.0     318.6     18.8     0    pass         ``make pnr-hx_regs``
hx_cfg        1        670989b  5,097    2,019    85.8/102.0   52.8/64.2    51.1    17.7    12.5    44.0      48.4     237.3     17.7     0    pass         ``make pnr-hx_cfg``
hx_cfg        2        31cd029  5,184    1,884    86.8/104.1   54.6/67.0    51.1    18.9    13.4    39.2      53.6     231.6     17.7     0    pass         ``make pnr-hx_cfg``
hx_out        1        670989b  10,647   5,628    105.7/126.2  63.8/80.2    67.6    23.5    18.4    216.3     62.0     328.9     18.5     0    pass         ``make pnr-hx_out``
hx_ctx        1        5176347  7,499    3,462    156.2/215.6  99.5/136.1   118.3   59.4    36.5    160.5     78.1     300.1     27.2     0    pass         ``make pnr-hx_ctx``
hx_cond       1        5176347  207,997  44,451   366.9/398.8  216.0/242.4  202.0   44.4    30.0    167.7     38.8     341.5     13.7     0    not proved   ``make pnr-layout-hx_cond``
hx_cond       2        492c19d  220,364  46,682   305.2/342.8  175.2/211.4  202.0   54.0    45.0    85.3      56.4     338.2     14.6     0    pass         ``make pnr-hx_cond``
hx_qr         1        670989b  934,792  154,078  667.8/713.9  378.9/429.8  n/a     108.7   60.4    89.2      37.0     825.9     3.6      0    pass         ``make pnr-layout-hx_qr``, ``make pnr-equiv-hx_qr``
hx_qr         2        157bf6f  936,257  151,837  785.8/825.1  472.0/520.0  n/a     89.6    52.9    129.9     20.6     812.2     4.8      0    pass         ``make pnr-layout-hx_qr``, ``make pnr-equiv-hx_qr``
hx_rot        1        c4fb21c  72,244   42,534   173.1/235.7  111.0/149.1  143.2   67.0    39.3    63.3      73.6     263.9     34.2     0    pass         ``make pnr-hx_rot``
hx_llr        1        31b80a1  97,836   29,852   226.5/289.9  122.8/173.5  163.2   74.6    54.8    159.0     93.7     292.0     32.0     0    pass         ``make pnr-hx_llr``
hx_qual       1        31b80a1  116,629  31,737   202.4/270.6  124.3/166.1  154.8   68.3    41.8    64.7      57.6     254.3     14.6     0    pass         ``make pnr-hx_qual``
hx_front      1        edc0f74  62,981   32,900   199.6/266.5  124.6/169.7  149.1   69.5    45.1    16.8      58.3     227.3     17.5     0    pass         ``make pnr-hx_front``
hx_front      2        2c67936  62,469   32,549   220.2/254.2  129.6/156.7  149.1   43.6    27.4    262.2     45.6     349.3     17.1     0    pass         ``make pnr-hx_front``
hx_lvl (1)    1        0a82dc9  125,579  56,938   322.6/378.0  181.4/219.9  213.3   61.1    42.6    94.6      52.9     299.5     10.1     0    pass         ``make pnr-hx_lvl PNR_PARAMS=Position=1``
hx_lvl (0)    1        0a82dc9  74,570   30,150   321.1/357.3  176.6/210.2  175.9   49.2    35.9    112.7     40.5     304.9     16.6     0    pass         ``make pnr-hx_lvl PNR_PARAMS=Position=0``
hx_lvl (0)    1        c204bca  83,937   37,056   309.3/350.1  175.4/211.8  n/a     59.1    38.7    105.0     59.9     294.7     11.8     0    pass         ``make pnr-hx_lvl PNR_PARAMS=Position=0``
hx_lvl (1)    1        c204bca  136,900  58,223   347.3/405.9  204.1/231.7  n/a     61.1    33.6    129.5     36.7     308.9     14.7     0    pass         ``make pnr-hx_lvl PNR_PARAMS=Position=1``
hx_lvl (15)   1        c204bca  95,047   33,629   258.6/288.5  148.8/172.3  n/a     55.7    30.7    125.4     58.2     292.1     16.5     0    pass         ``make pnr-hx_lvl PNR_PARAMS=Position=15``
============  =======  =======  =======  =======  ===========  ===========  ======  ======  ======  ========  =======  ========  =======  ===  ===========  ===================================================

Every unit in the table meets both corners with no DRC and, but for the first
attempt of ``hx_cond``, a proved equivalence. The spread at one corner is a
seventh to a half of the spread that the earlier port clock carried, and the
hold buffers fell on every unit that had a row before (``hx_ctx`` from 6,180
to 3,462, ``hx_cond`` from 107,121 to 46,682).

``hx_regs`` was laid out first, on the same RTL, once with the earlier
constraints (commit f6fe64b, which gave the figures of its row in A priori
input again: 1,188 hold buffers, 49.7/100.4 ps of latency, 130.3 and
31.6 ps at ``WC``, 268.7 and 16.8 ps at ``BC``) and once with the new ones.
After CTS the earliest pin of both corners was ``errors_q[5]`` and the
latest ``access_wdata_q[6]``, at 90.5 and 100.4 ps at ``WC`` and 49.7 and
55.8 ps at ``BC``. The final path report shows the launch of an input at
``WC`` for setup at 95.26 ps on ``access_wdata_q[6]`` and for hold at
85.56 ps on ``errors_q[5]``, and at ``BC`` for setup at 52.94 ps, each
that corner's own arrival at the pin. Setup slack at ``WC`` is 5.9 ps
lower, on the path from ``paddr[8]`` to ``ksum_q[63]``, and hold slack is
7.4 ps higher at ``WC`` and 2.0 ps higher at ``BC``, with 34 fewer hold
buffers.

On ``hx_cfg`` the extremes differ between the corners. After CTS the
earliest pin was ``sets_q[443]`` at ``WC`` and ``sets_q[86]`` at ``BC``,
and the latest ``sets_q[1129]`` and ``sets_q[194]``, so each delay was
given for two pins. In the final report the hold check of an input at
``BC`` launches from ``sets_q[86]`` at 52.84 ps and the setup check at
``WC`` from ``sets_q[1129]`` at 102.03 ps. The APB path from ``cfg_req_i``
to ``cfg_rsp_o``, which had 11.4 ps of setup slack at ``WC`` under the
earlier model, now has 44.0 ps.

The worst hold paths at ``BC`` are now between registers on every unit
(on ``hx_out`` from the output FIFO into the ``m_axis_tdata`` register,
18.5 ps), and the handshake outputs that an input also reaches meet: on
``hx_cond`` the path from ``order_valid_i`` to ``res_ready_o``, which missed
hold at ``BC`` by 90.6 ps under the earlier model, is the worst setup path
at ``BC`` with 338.2 ps, and its hold check meets.

Pins after routing
^^^^^^^^^^^^^^^^^^

The pins are chosen after CTS, on the parasitics of placement, and keep
their place through routing, so the routed tree can reach past them. We
timed the routed designs once more by hand (not part of ``make pnr``), with
the ports moved to the extremes of the routed tree at each corner, and
compare the worst port path with that of the flow's constraints:

==========  ===============================  ===============================
unit        routed extremes past the pins    worst port slack, flow / routed
            (early, late; WC and BC)         (setup WC, hold BC)
==========  ===============================  ===============================
hx_regs     0.0, 1.4; 0.0, 1.0               124.4 / 123.0, 19.8 / 19.8
hx_cfg      0.3, 1.2; 0.3, 0.7               44.0 / 42.5, 20.1 / 19.7
hx_out      1.1, 1.9; 1.0, 1.0               216.3 / 213.3, 23.7 / 22.8
hx_ctx      0.0, 0.0; 0.0, 0.0               160.5 / 160.5, 34.8 / 34.8
hx_cond     9.8, 6.6; 1.3, 7.6               257.0 / 240.6, 16.1 / 14.9
hx_qr       15.8, 46.8; 0.2, 9.4             228.2 / 181.4, 16.0 / 15.9
==========  ===============================  ===============================

Every port path still meets. The largest move is at the slow corner of
``hx_qr``, whose routed tree is 108.7 ps wide against 36.3 ps after CTS.
There the output hold at ``WC`` falls from 85.3 to 38.5 ps. A final report
that moves the ports to the routed extremes before it times would close this
gap. It is not in the flow, so the table above gives the figures of the
pins chosen after CTS.

Condition-number estimator
^^^^^^^^^^^^^^^^^^^^^^^^^^

The first attempt of ``hx_cond`` ran as ``make pnr-layout-hx_cond`` and
then ``make pnr-equiv-hx_cond``. The layout-only target did not give the
unit its kept modules and synthesis options, so the unit was synthesized
and laid out flat (207,997 cells). Its timing is in the table, but the
equivalence run of the parts found no netlists to prove, and the flat
routed netlist was not proved. Commit 492c19d gives that target the same
modules and options as ``make pnr-hx_cond``. The second attempt ran as
``make pnr-hx_cond`` and proved every part after synthesis (``hx_cond_power``
85 s, ``hx_cond_chol`` 124 s, ``hx_cond_kappa`` 11 s, the rest 27 s, one
thread each) and the layout against the four netlists (7 s on two threads).
Its worst setup path at ``WC`` is between registers of the estimate unit
(``u_kappa.ty2_q`` to ``u_kappa.ny3_q``, 85.3 ps) and its worst hold path
at ``BC`` is in the Cholesky unit (``u_chol.square_q`` to ``u_chol.qy_o``,
14.6 ps).

QR unit
^^^^^^^

``hx_qr`` was laid out whole twice under the per-corner port clock, each time
with ``make pnr-layout-hx_qr PNR_CORES=3``. The first attempt ran on commit
670989b, whose QR sources are those of f76707a. The second ran on commit
157bf6f, where the rotation unit (``hx_qr_grot``) keeps the second low carry
of the root beside its sum instead of compressing it into the high words in
the same stage. In both, the synthesis step of the equivalence check was run
with ``tools/pnr_equiv.sh`` beside the layout, as soon as synthesis had
written the part netlists: the rotation unit on two threads, and the other
six parts one after the other on one thread. ``make pnr-equiv-hx_qr`` then
took those results, proved the routed netlist against the seven netlists and
wrote the summary of the row.

==========================================  =================  =================
figure                                      attempt 1          attempt 2
==========================================  =================  =================
commit                                      670989b            157bf6f
cells after synthesis                       934,792            936,257
instances after routing                     3,076,302          3,069,305
hold endpoints and buffers after CTS        96,569 / 137,876   97,714 / 138,807
hold buffers after routing                  154,078            151,837
global placement (min)                      13.6               8.3
clock-tree step (min)                       5.4                4.6
layout stages in all (min)                  34                 28
detailed routing peak (GB)                  13.1               13.0
tree spread after CTS, WC (ps)              36.3               38.6
routed tree spread, WC / BC (ps)            108.7 / 60.4       89.6 / 52.9
==========================================  =================  =================

Under the earlier port clock the clock-tree step of this unit was stopped
after about 100 minutes. In the first attempt detailed routing ended with no
violation after five iterations.

In the second attempt the second hold pass after CTS found no violation, and
the repair after global routing added the other 13,030 hold buffers (3,789
endpoints). Detailed routing had no violation after its sixth iteration, and
its closing pass found six (spacing and shorts on M2 and M3) and cleared them, so
the routed design has no DRC or antenna violation. After CTS the reference
pins were 904.2 and 942.8 ps at ``WC`` and 523.0 and 597.1 ps at ``BC``. In
the routed design the tree reaches 50.0 ps past the late pin at ``WC`` (875.1
against 825.1 ps) and 4.7 ps at ``BC``, and the hand timing of Pins after
routing was not repeated for this attempt.

The first start of the second attempt was ended in global placement by the
kernel's out-of-memory killer, beside a CI build on the shared machine, and
the proofs running beside it were stopped. The same make call was started
again from synthesis, and the figures here are those of that run. While the
flow wrote its final stages the free disk fell below 8 GB, so the databases
of the stages before routing were deleted from the results folder, and the
flow finished. The first attempt stopped in the fill stage when the disk
filled, and its stages from fill onwards were run again from the complete
routed database with the flow's own ``do-finish`` and ``do-gds`` targets
under the same config and netlists. After the second attempt passed, its
``.odb`` and ``.gds`` files were deleted.

Times of the proofs are wall clock on the shared machine. The layout step of
the second attempt ran as ``make pnr-equiv-hx_qr PNR_CORES=2``. The time of
the layout step of the first attempt was not recorded.

================  =========  =======  =========  =========
part              step       threads  attempt 1  attempt 2
================  =========  =======  =========  =========
``hx_qr_grot``    synthesis  2        602 s      396 s
``hx_qr_gparam``  synthesis  1        567 s      317 s
``hx_qr_schur``   synthesis  1        237 s      217 s
``hx_qr_gram``    synthesis  1        132 s      107 s
``hx_qr_factor``  synthesis  1        122 s      83 s
``hx_qr``         synthesis  1        57 s       64 s
``hx_qr_givens``  synthesis  1        35 s       43 s
``hx_qr``         layout     2        n/a        34 s
================  =========  =======  =========  =========

Every proof passed in both attempts.

The worst paths of the second attempt come from the path report of the final
report (``signoff_paths.rpt``). The setup figure of the row at ``BC`` is the
recovery check of the reset.

=========  ======  =====  ======================================================
check      corner  slack  path
=========  ======  =====  ======================================================
setup      WC      129.9  ``u_norm.pair_q[150]`` to ``u_norm.norm_q[725]`` in
                          ``u_givens.u_gparam``
hold       WC      20.6   ``low_low_q[3]`` to ``prod_o[3]`` of
                          ``g_group[8].u_ir_mul`` in ``u_factor.u_schur``
recovery   WC      337.2  ``rst_ni`` to the valid flop of the multiplier
                          ``g_slot[7].g_kind[5].u_mul`` in ``u_givens.u_grot``
removal    WC      176.3  ``rst_ni`` to the valid flop of
                          ``g_slot[11].g_kind[3].u_mul`` in ``u_givens.u_grot``
setup      BC      868.0  ``res_ready_i`` to ``u_givens.state_q[1]``
hold       BC      4.8    the same path as hold at ``WC``
recovery   BC      812.2  ``rst_ni`` to ``order_owed_q``
removal    BC      70.6   the same path as removal at ``WC``
=========  ======  =====  ======================================================

The worst input hold path is ``chan_i[1390]`` into ``port_chan_q[1390]``
(26.3 ps at ``WC``, 8.1 ps at ``BC``). The Gram stage path that limited setup
at ``WC`` in the first attempt (``sum_im_q[0]`` to ``sum_im_q[35]``, then of
``g_row[3].g_col[5].g_upper`` at 89.2 ps) is now at 134.2 ps in
``g_row[3].g_col[4].g_upper``. In the first attempt hold at ``WC`` was worst in
the rotation unit (``leaf_p_q[3][50]`` to ``node_p_q[3][53]``, 37.0 ps), hold
at ``BC`` in the Gram stage (``h_q[1606]`` to ``h_q[1574]``, 3.6 ps), and the
worst port paths were the reset at ``WC`` for setup (228.2 ps) and ``chan_i``
into the port register at ``BC`` for hold (16.0 ps).

LLR generator, quality unit and rotation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``hx_llr`` and ``hx_qual`` were laid out on commit 31b80a1, whose RTL has the
bundle buffers, emitter and leaf room of the LLR generator in
``hx_llr_emit`` and the job sums and report queue of the quality unit in
``hx_qual_report``. The synthesis step of the layout, run by hand on the
sources of f6fe64b before the split, gives the same cells type for type
(97,836 and 116,629).

Both units meet both corners at their first attempt, with every net routed
and the routed netlist proved equal to the RTL. The spread that a port path
pays fell from the span of both corners to that of one:

- ``hx_llr``: 163.2 ps before (148.9/312.1, second attempt above), 63.4 ps
  at ``WC`` and 50.7 ps at ``BC`` now. The routed tree spans 74.6 and
  54.8 ps.
- ``hx_qual``: 154.8 ps before (153.1/307.9, commit e98ec10), 68.2 ps at
  ``WC`` and 41.8 ps at ``BC`` now. The routed tree spans 68.3 and 41.8 ps.

The hold misses at ``BC`` of the earlier runs, from ``held_q`` (now
``u_emit.held_q``) to ``leaf_room_o`` and from ``active_q`` to ``room_o``,
are gone. The paths from an input to these outputs now have 159.0 and
64.7 ps of setup slack at ``WC``, against 6.8 and 7.6 ps before. The
tightest paths are:

- ``hx_llr``: setup from ``llr_ready_i`` to ``leaf_room_o`` (159.0 ps at
  ``WC``), and hold between the stage registers ``s1_labels_q`` and
  ``s2_labels_q`` (32.0 ps at ``BC``).
- ``hx_qual``: setup from ``leaf_bnd_i`` to ``room_o`` (64.7 ps at ``WC``),
  and hold on the enable loops of the registers ``u_err.s1_term_q`` and
  ``u_report.u_code.e_offset_q`` (14.6 and 14.7 ps at ``BC``).

``hx_rot`` was laid out on the RTL of 4129b6f, which gives rotation a third
bundle buffer, with the settings of ``pnr/config.mk`` at c4fb21c (a hold
margin of 40 ps for the unit). It meets both corners at its first attempt.

- The spread of its tree is 67.0 ps at ``WC`` and 39.3 ps at ``BC``. The
  one latency of its A priori input rows (129.3/272.5 ps) spanned 143.2 ps.
- The latest setup path runs from ``root_ready_i`` to ``u_row.prod_q``
  (63.3 ps at ``WC``), where the second attempt of A priori input had
  5.0 ps. The tightest hold path runs from ``bcast_i`` to ``load_perm_q``
  (34.2 ps at ``BC``).
- Synthesis gave 72,244 cells against 62,990 with two bundle buffers, and
  the routed design has 224,881 instances.

Front end and configuration sets
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The first attempt of ``hx_front`` ran on the RTL of 0ee1768, whose take
pulse is the AND-OR of a one-hot flag of the header's own rules with the set
checks on ``sets_i``. The second attempt and that of ``hx_cfg`` ran once
``hx_cfg`` registered the set checks with each commit (``set_ok_o``, see
``doc/front.rst``). The sources of ``hx_cfg`` at 31cd029 are those of
2c67936.

``hx_front`` meets both corners at its first attempt, with every net routed
and 222,749 routed instances. Its tree spreads 69.5 ps at ``WC`` and 45.1 ps
at ``BC``, where the single latency of its A priori input run spanned
149.1 ps (140.8/289.9 ps over both corners). The tightest setup path is still
``sets_i[437]`` to ``take_valid_o``, with 366 ps from port to port against
the 383 ps that ``WC`` leaves. The tightest hold paths at ``BC`` are the
loops of ``bank_job_q`` onto themselves (17.5 ps), and ``take_valid_o`` is no
longer among the three worst hold paths of either corner. The run does not
separate the new constraints from the new RTL, because the RTL of 87709c6 was
not laid out under them.

The second attempt of ``hx_front`` meets both corners, with every net routed
and 220,323 routed instances. The take path now runs from ``set_ok_i[7]`` to
``take_valid_o`` through one input buffer, three cells and one output
buffer, 153.8 ps from port to port, and it is still the tightest setup path
at ``WC`` (262.2 ps, against 16.8 ps in the first attempt). The next are
``in_en_i`` to ``s_axis_tready`` (336.9 ps) and ``sets_i[289]`` to the
status field of the end-of-job queue (``u_eoj.mem_q``, 376.7 ps). At ``BC``
the tightest hold paths are the loop of ``bank_job_q[374]`` onto itself and
``job_q[171]`` to ``bank_job_q[171]`` (17.1 ps), and at ``WC``
``s_axis_tdata[16]`` to ``header_q[2]`` (45.6 ps). The tree came out
narrower than in the first attempt, but the RTL and the cell draw differ
between the two runs, so we do not credit the RTL with that. A first start
of this attempt, on 31cd029, was stopped in detailed routing once the unit
estimate had shown the path from ``sets_i`` into ``bank_h_q`` that 2c67936
removes, and no figures were taken from it.

``hx_cfg`` meets both corners at its second attempt under this model. The
check bits and their logic add 87 cells to the 5,097 of its first attempt
(670989b, 2,019 hold buffers, 44.0 and 48.4 ps at ``WC``, 237.3 and 17.7 ps
at ``BC``, spread 17.7 and 12.5 ps). The tightest setup path is still the
APB read-back from ``cfg_req_i[4]`` to ``cfg_rsp_o[12]`` (39.2 ps at
``WC``), and the tightest hold path is the loop of ``staging_q[101]`` onto
itself (17.7 ps at ``BC``).

Level engine
^^^^^^^^^^^^

The engine is laid out at positions 0, 1 and 15 by ``make pnr-hx_lvl
PNR_PARAMS=Position=N PNR_CORES=2``, the runs of ``make pnr``. On commit
c204bca, whose registers behind the clock gates load only on their gate's
enable (``doc/tree.rst``), the three runs pass at their first attempt with
the settings of ``pnr/config.mk``. They ran side by side on the same machine
and took 3 min 46 s, 6 min 36 s and 5 min 9 s, and the largest process of
each held 2.6, 3.2 and 2.7 GB.

- The latest path at ``WC`` runs from ``in_rec_i`` to the slicer register
  ``u_fc.near_q`` at every position (105.0, 129.5 and 125.4 ps at positions
  0, 1 and 15).
- The tightest hold at ``BC`` is between registers: from ``stage2_q`` into
  the passenger array's flops at position 0 (11.8 ps), a loop of
  ``u_out.product_q`` onto itself at position 1 (14.7 ps) and from one bit
  of ``out_ctl_q`` to another at position 15 (16.5 ps).
- The output ``out_next_valid_o``, which ``out_free_i`` also reaches, keeps
  292 to 309 ps of setup slack at ``BC``.

The load enables add 9,367 cells at position 0 and 11,321 at position 1 in
the layout's synthesis, one select for each register behind a gate, and
6,906 and 1,285 hold buffers against the runs on 0a82dc9.

On commit 0a82dc9, whose clock gates are those of c204bca, we read the
clock arrival of every clock gate and register of the two routed designs at
``WC``, from ``6_final.odb`` with placement parasitics, which is
not part of ``make pnr-hx_lvl``. It gives the depth of the tree behind each
gate, from the gate's clock pin to its last register:

============================  ========  ==========  ==========
gates                         position  registers   behind the
                                        per gate    gate (ps)
============================  ========  ==========  ==========
bank gates of ``u_kctl``      1         7,838       259
stored priors (28 gates)      1         125         143
penalty tables (16 gates)     1         96          134
winning survivor              1         54          105
stored priors (30 gates)      0         125         245
bank gates of ``u_kctl``      0         463         173
penalty tables (16 gates)     0         96          131
winning survivor              0         54          120
============================  ========  ==========  ==========

At position 1 the two bank gates are now the deepest branch, and the tree is
balanced to them (the clock-tree step reports 264.6 ps from a gate to its
last register, against 280.7 ps before). Splitting them needs a clock for
each group of slots in ``hx_lvl_bank``. At position 0 the gates of the stored
priors keep up to 245 ps behind them with 125 registers each (251.9 ps in the
clock-tree step), because the placement spreads the registers of some levels
over the whole die. The 125 registers of ``g_store[1].g_level[1]`` span 189
by 191 µm of the 198 µm die there, while at position 1 those of a level lie
within about 60 by 50 µm.


K controller
~~~~~~~~~~~~

``hx_kctl`` is signed off through the ``hx_lvl`` layouts and is not in
``PNR_RUNS``. Every engine holds one, and its paths run from registers of
``hx_lvl`` through ``hx_kctl`` back into ``hx_lvl``, so the engine's layout
times them register to register. Laid out alone (``make pnr-hx_kctl``), it
misses setup at the slow corner by 62.6 ps on its paths from ``win_ped_i`` to
``kout_o`` and ``decision_k_o``. Such a path compares the PED with the two
registered γ bounds, picks K and drives it out without a register, and at the
unit's own ports it gets only the 450 ps of a path from input to output. That
row is kept in the table above for reference. In the routed ``hx_lvl`` of the
table, which holds it, the latest of these paths runs from the minimum
finder's comparison registers to ``emit_bank_q`` with 138.2 ps to spare. The
latest path between registers of the whole engine, from ``out_ctl_q`` to
``u_out.product_q``, has 84.2 ps.

On the ideal clock nine of the ten units of the unit list of that time passed. The one
that missed is listed below with its best figures on that model (see Port
clock for the model now in use).

- ``hx_lvl`` misses setup at the slow corner by 23.9 ps (TNS -188.8 ps),
  from the residual input ``in_res_i`` to the side register ``down_q`` of
  the second parent bank (``g_bank[1].u_bank``). The residual arrives at
  1,000 ps, and the path then has 1,203 ps of logic, 29 ps of wire and 21
  hold buffers of 703 ps, into a register that sits behind 459 ps of clock
  tree and the bank's clock gate. These buffers are more than the routed
  design needs. Every group of them but the last, which the register's own
  feedback path needs, has 73 ps or more of hold slack at the fast corner.
  Most of them were put in by the hold repair after the clock tree, which
  reported rows packed where its buffers had to go, and making room for
  them took the worst setup slack from -0.4 to -35.8 ps. In the detector
  the residual comes from a register of the previous engine. The slicer
  register ``u_fc.near_q``, where release 1.0 missed by 50.6 ps, now meets
  setup with 52.7 ps to spare from ``in_rec_i`` and 63.4 ps from
  ``in_bnd_i``. The latest path from a macro's read data ends at
  ``out_rec_o`` with 689.3 ps to spare. The hold slack of the buffers, the
  slicer paths and the macro path come from timing reports read from the
  routed design's files, not part of ``make pnr-hx_lvl``.
  A run of the same RTL at a placement density of 0.40 (commit b69bdff)
  routed with no DRC and a proved equivalence, but missed setup by 144.7
  ps, from ``in_valid_i`` to the arrival register ``stage1_q`` through 42
  hold buffers of 1,617 ps. After global routing 6,997 endpoints missed hold
  against 3,565 at 0.50, so the density stays at 0.50.
  Earlier layouts missed on the slicer register, by 50.6 ps in release 1.0
  (commit e16e230, at 30% and 0.50), by 54.0 ps at 35% and 0.55 and by
  5.2 ps on a run whose equivalence check gave no answer. At 40% and 0.60
  the hold repair did not finish. With both arrays in flops the layout met
  setup with 6.3 ps to spare.

Equivalence of hx_cond
~~~~~~~~~~~~~~~~~~~~~~

The routed netlist of ``hx_cond`` laid out flat (217,181 cells, 593,155
instances, on commit a3e9f50) was never proved equal to the RTL. One check
was stopped before its budget ran out. On the sources before commit 8dd58f3
a check ended without an answer within its budget of 1,800 s, and a second
one with the reset named (``rst_ni`` low for two cycles) and a budget of
1,500 s also ended without an answer.

We now prove it in parts and in two steps. ``hx_cond_power``,
``hx_cond_chol`` and ``hx_cond_kappa`` are each synthesized alone from
``pnr/hx_unit.sdc``, and the rest of ``hx_cond`` with the three as black
boxes. The four netlists are laid out together as one unit.

- After synthesis, each estimate unit's netlist is proved equal to its own
  RTL, and the netlist of the rest is proved equal to the RTL of ``hx_cond``
  with the three units as black boxes on both sides. That run compares every
  pin where an estimate unit meets the rest, so the four runs together prove
  the synthesized unit equal to its RTL.
- After layout, the four synthesized netlists, read as one design, are
  proved equal to the whole routed netlist. The layout gave the estimate
  units new ports (the buffered reset, and register outputs shared with the
  rest), so this step does not go unit by unit.

The unit passes only when every run passes. Synthesis keeps every register
that is read, because the power method holds both triangles of its Hermitian
matrix and synthesis had joined the equal words of the two. The check then
had to pair 733 registers over time, and on the synthesized netlist of
``hx_cond_power`` alone it gave no answer within 900 s. With the registers
kept it passed.

``make pnr-hx_cond`` synthesized and laid out the unit on commit 773992b.
The runs of the first step were made with ``tools/pnr_equiv.sh`` on those
netlists while the layout ran, and ``make pnr-equiv-hx_cond`` then ran the
second step on the layout, took the results of the first and wrote the
unit's summary. Times are wall clock on a machine shared with other layouts.

==============  =========  =========================================  =======  =======  ======
run             step       golden / candidate                         threads  time     result
==============  =========  =========================================  =======  =======  ======
hx_cond_power   synthesis  RTL / 41,203 cells                         1        435 s    pass
hx_cond_chol    synthesis  RTL / 108,688 cells                        1        1,454 s  pass
hx_cond_kappa   synthesis  RTL / 16,939 cells                         1        29 s     pass
hx_cond         synthesis  RTL, units as black boxes / 54,858 cells   1        209 s    pass
hx_cond         layout     the four netlists / 623,684 instances      3        22 s     pass
==============  =========  =========================================  =======  =======  ======

QR unit
~~~~~~~

The channel enters a port register in ``hx_qr``, so the inputs drive only
register inputs (``doc/qr.rst``). The unit has no macros. Synthesized whole
it gives 884,510 cells, 109,049 of them flops, and the equivalence check of
that layout against the RTL gave no answer within its budget of 1,800 s (see
below). We therefore prove it in parts and in two steps, as ``hx_cond``.

The parts are modules that the unit instantiates once and without
parameters. Synthesis writes a black box with the parameters of its instance,
which the layout may refuse, and the multipliers, reciprocal square roots and
scaling units come with several sets of them. The result assembly
(``hx_qr_out``) has no clock, so the unit's constraints cannot be applied to
it alone, and it stays with the rest. Each part is synthesized with the other
parts as black boxes, so the ordering engine is proved without its Schur
complement unit and the Givens array without its parameter and rotation
units. Cells are as synthesis counts them, the instances of other parts
included.

================  ====================  =======  ======
part              module                cells    flops
================  ====================  =======  ======
Gram stage        ``hx_qr_gram``        88,892   9,260
ordering engine   ``hx_qr_factor``      93,729   13,409
Schur complement  ``hx_qr_schur``       104,999  10,059
Givens array      ``hx_qr_givens``      76,790   20,643
parameter unit    ``hx_qr_gparam``      124,466  13,454
rotation unit     ``hx_qr_grot``        349,738  35,366
rest              ``hx_qr``             82,424   9,921
================  ====================  =======  ======

The rest holds the port register, the result assembly and the order and
result registers.

The parts add up to 921,038 cells and 112,112 flops, 36,528 cells more than
the unit synthesized whole, because synthesis does not optimize across their
borders. The rotation unit is three times the size of ``hx_cond_chol``. Most
of it is its 128 multipliers, which share one module with parameters, so it
is proved whole, on two threads.

``make pnr-layout-hx_qr PNR_CORES=4`` synthesized and laid out the unit on
commit fff521f. The runs of the first step were made with
``tools/pnr_equiv.sh`` while the layout ran, on the two cores beside it, and
``make pnr-equiv-hx_qr`` then ran the second step on the layout, took the
results of the first and wrote the unit's summary. The runs of
``hx_qr_schur`` and ``hx_qr_gparam`` read the netlists of a synthesis run of
the same sources a few minutes before, which are the same byte for byte as
those of the layout. Runs that were stopped to keep memory for the layout or
cores for the rotation unit started again from the beginning, and the table
gives the runs that ended. The layout step ran twice, because the layout run
wrote its own summary after the first, and passed both times (100 s and
107 s). Times are wall clock on a machine shared with other layouts and
builds, where each run of the first step got a quarter to a third of a core
(the rotation unit 0.43 of a core on its two threads).

================  =========  ===============================================  =======  ========  ======
run               step       golden / candidate                               threads  time      result
================  =========  ===============================================  =======  ========  ======
hx_qr_gram        synthesis  RTL / 88,892 cells                               1        789 s     pass
hx_qr_factor      synthesis  RTL, Schur unit as black box / 93,729 cells      1        1,056 s   pass
hx_qr_schur       synthesis  RTL / 104,999 cells                              1        1,260 s   pass
hx_qr_givens      synthesis  RTL, two units as black boxes / 76,790 cells     1        320 s     pass
hx_qr_gparam      synthesis  RTL / 124,466 cells                              1        1,606 s   pass
hx_qr_grot        synthesis  RTL / 349,738 cells                              2        2,199 s   pass
hx_qr             synthesis  RTL, six parts as black boxes / 82,424 cells     1        552 s     pass
hx_qr             layout     the seven netlists / 3,069,684 instances         4        107 s     pass
================  =========  ===============================================  =======  ========  ======

Global routing gave all 1,406,309 nets a route, and after the timing repair
three gcell edges stayed three tracks over their adjusted capacity. Detailed
routing then cleared every DRC and antenna violation. The flow took 110
minutes on the shared machine, against 64 for the whole unit, and detailed
routing peaked at 13.2 GB. The flow keeps the database of every stage, and
its results folder held 28 GB, so a run needs that much free disk.

The worst paths below come from the path report that the same run writes
after the flow's final report.

=========  ======  =====  ======================================================
check      corner  slack  path
=========  ======  =====  ======================================================
recovery   WC      25.8   ``rst_ni`` to the valid flop of the Newton multiplier
                          in the reciprocal square root of node 1 of
                          ``u_givens.u_gparam``
setup      WC      44.3   ``order_ready_i`` to the enable of the order register
                          ``order_q``
hold       WC      58.6   ``diff_re_q`` to ``a_re_q`` in ``u_factor``
recovery   BC      832.6  ``rst_ni`` to the same flop as at WC
hold       BC      10.7   ``diff_re_q`` to ``a_re_q`` in ``u_factor``
=========  ======  =====  ======================================================

The reset reaches that flop through 84 buffers (1,983 ps after its input
delay), because it is timed from the ideal clock at the port and is only
buffered in the layout.

The layout of the unit synthesized whole (``make pnr-hx_qr PNR_CORES=4`` on
commit e8c2df4, before the unit was proved in parts) routed every net with no
DRC violation and gave 2,985,213 instances, 151.6 ps of setup and 63.8 ps of
hold slack at WC and 863.6 and 9.4 ps at BC. Its worst setup path ran from
``res_ready_i`` through 24 hold buffers (839 ps) to the enable of ``res_q``.
The layout took 64 minutes and detailed routing peaked at 13.2 GB. The
equivalence check of that routed netlist against the RTL, on four threads,
gave no answer within its budget of 1,800 s.

Three earlier runs of the Givens design ended before their final report.
On commit fe5d12d the layout missed setup after the clock tree at
``chan_ready_o``, which was then formed from the state of the Gram stage
and the Givens array and now comes straight from a flop. On 00d2ede, whose
QR sources are those of e8c2df4, detailed routing ended with no violation,
and the disk filled while the routed database was written. Up to global
routing that run gave the same figures as the one above. On 30ced35 the run was
ended in global placement when the machine ran out of memory beside a
gate-level run of the whole detector. The layout of the QR design before
commit 8dd58f3 (435,005 cells) routed with no DRC and missed setup at the
slow corner by 5.8 ps from ``chan_valid_i`` into the channel register, which
then loaded all of H at once.

First attempt
~~~~~~~~~~~~~

The first run of the first six units used the same constraints with the
flow's own hold repair alone, no hold margin and the default synthesis of
``hx_kctl``, and the first run of the earlier ``hx_qr`` design used the
default core size. The
units below missed and were run once more with the settings above, which
change no RTL and no constraint. ``hx_cfg`` and ``hx_ctx`` passed in both
runs, and ``hx_rot``, ``hx_llr``, ``hx_lvl`` and ``hx_cond`` were laid out
with the settings above only.

========  ========  =======  ========  =======  ===========================================
unit      setup WC  hold WC  setup BC  hold BC  worst path
========  ========  =======  ========  =======  ===========================================
hx_kctl   -151.2    24.8     134.1     8.1      ``kin_i`` to ``kout_o``
hx_regs   111.0     46.9     291.1     -0.4     ``nodes_q`` to ``nodes_hi_q`` (hold)
hx_out    244.7     -97.9    350.8     -60.9    ``llr_i`` to the vector FIFO (hold), with
                                                the flow's hold repair stopped at its
                                                buffer limit
hx_front  11.8      -49.5    244.9     -55.8    ``s_axis_tdata`` to ``bank_h_q`` (hold)
========  ========  =======  ========  =======  ===========================================

The first run of the earlier ``hx_qr`` design stopped in global routing,
congested with a total overflow of 69,730 tracks. After its clock tree the
worst setup slack was 7.0 ps and the worst hold slack 2.0 ps.

Not laid out
~~~~~~~~~~~~

``hx_tree`` (sixteen ``hx_lvl`` engines) and ``hx_detector`` (about 2.4
million cells by ``make synth``) are not laid out. Their timing is the synthesis estimate
of ``make synth``.

Constant registers
~~~~~~~~~~~~~~~~~~

On the RTL of release 1.0, ``make synth`` turned 31,105 register bits into
constants. None of them has a reset. Synthesis gave each one the power-up
value that equals its constant, so it needs no flop. We traced them by
synthesizing each unit alone at the lowest effort, then the design without
``hx_tree``, and the level engines as chains of two to eight positions fed
like ``hx_tree``. The chains add the same count for each engine from
position 2 to 7, and we took that count for positions 8 to 15 as well
rather than build the whole tree.

========================  ==========  ================  ======
part                      unit alone  added in the top  total
========================  ==========  ================  ======
``hx_tree`` (16 engines)  16,030      9,489             25,519
other units               5,441       36                5,477
========================  ==========  ================  ======

Of the other units, ``hx_qr`` has 4,225 such bits alone, ``hx_cond`` 1,189,
``hx_llr`` 23, and ``hx_front`` and ``hx_rot`` 2 each. The two parts add up
to 30,996. The other 109 bits were not traced, and the units were built at
a lower effort than ``make synth`` uses.

The bits fall into the groups below. We read the RTL of the larger groups,
and each of their registers is written only with values that are constant
in its place in the design:

- bits that the arithmetic never sets, such as the high and low bits of
  ``rr * k`` and the low bits of ``8 rr^2`` in the slot table of each
  engine, the rounding addends of the QR multipliers, and partial products
  of operand bits that are constant;
- fields of the slot table that depend only on the engine position
  (member, base, first, level and the deeper entries of ``rcol``);
- the lower triangle of the Hermitian matrices in the QR factor stage and
  the Cholesky unit, and the imaginary diagonal of these, of the Gram stage
  and of the power method, which are loaded or summed as zero;
- the residuals in the record of the two arrival stages of ``hx_lvl``
  (``stage1_q`` and ``stage2_q``). The engine never read them, because the
  residuals travel on ``in_res_i``, and every engine after position 0
  received them as zero but for its own entry. These made up most of the
  bits added in the top, and the stages no longer carry them;
- at position 0, the path, PED and passenger fields of the root record,
  which rotation sends as zero;
- the imaginary part of the last row slot of the Givens array (576 bits of
  ``w_q``, and its copies in the rotation pipeline), which is loaded as zero.
  A rotation moves the column up by one slot and writes zero into the last.

On the RTL of commit 6640b23, with the arrival stages' residuals removed and
the parent arrays sized by position, ``make synth`` turned 27,872 register
bits into constants. We have not traced that count group by group.

None of the registers that we read is left unwritten. In RTL simulation
such a register is unknown until its first load and holds its constant from
then on, while the netlist holds the constant from power-up. The two can
differ only where the RTL would read a value that it never wrote.

Gate-level simulation
---------------------

We simulate the synthesized netlists with the kit's RVT cell models
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``, ``empty.v`` for the physical
cells), timing off. The macros run on our own models in ``dv/macros/``,
because the platform's models OR each write into the old word. Two runs start
from X and one runs the top-level C++ testbench on the detector netlist.

===============  ===============  =============================================  ======
target           netlist          checks                                         result
===============  ===============  =============================================  ======
pnr-gls          ``hx_regs`` as   ``pready``, ``pslverr``, ``irq_o``,            pass
                 ``make pnr``     ``in_en_o`` and the strobes ``stg_write``,
                 synthesizes it   ``commit`` and ``rd_set`` known, reset
                                  values, slave errors, writes, one good and
                                  one failed job through the counters,
                                  interrupt and error log
pnr-gls-top      ``hx_detector``  ``s_axis_tready``, ``m_axis_tvalid``,          pass
                 of ``make        ``m_axis_tlast``, ``pready``, ``pslverr``
                 synth``          and ``irq`` known, reset values of ID, CTRL,
                                  STATUS, STG_SHAPE, STG_K, STG_LLR,
                                  SET0_SHAPE and SET7_LLR
gls-top-test     ``hx_detector``  every output beat, LLR, status beat, register  pass
                 of ``make        read and the interrupt against the C++ model,
                 synth``          in the tests of ``pnr/gls/suite.txt``
===============  ===============  =============================================  ======

Start from X
~~~~~~~~~~~~

``pnr-gls`` and ``pnr-gls-top`` run in four states with the cells' timing
checks off and seed 1. Each testbench clocks the netlist for two cycles before reset and
checks that its control outputs are still unknown, so the run really starts
from X. It then asserts ``rst_ni`` for four cycles, releases it and checks the
control outputs in reset and in every cycle after it, and ends with register
accesses whose expected values come from ``doc/interface.rst``.

The first run of ``pnr-gls-top`` failed because ``m_axis_tlast`` stayed
unknown in reset and after it, until the first beat was sent. ``hx_out``
loaded ``m_axis_tlast``, ``m_axis_tkeep`` and ``m_axis_tuser`` in a register
without a reset, beside the data. ``m_axis_tvalid`` was low throughout, so an
AXI4-Stream receiver ignores the value, but the output is a control output
that left reset unknown. These three now have a reset value.

Top-level testbench on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gls-top-test`` builds the C++ testbench of ``make test`` on the detector
netlist and runs it with the same checks as on the RTL. The simulator builds
the C++ testbench in two states only, so these runs start from random values
in every register and macro word, drawn from the seed of the run, and the
start from X is covered by ``pnr-gls-top``. The netlist has no assertions. The
tests are:

- ``smoke``, seeds 1 and 2: three 2x2 16-QAM jobs of four vectors (542
  cycles);
- ``kfixed``, seed 1: sixteen jobs at fixed K from 1 to 16, on four and
  eight streams with eight antennas, with input gaps and output backpressure
  (2,356 cycles);
- ``shapes``, seed 1: two jobs for each of up to three antenna counts at
  every stream count from 1 to 8, with input gaps and output backpressure
  (4,407 cycles);
- ``prior_alternate``, seed 7: sets without priors, with a posteriori and
  with extrinsic output alternating between adjacent jobs under output
  backpressure (5,985 cycles);
- ``prior_report``, seed 5: prior jobs with the report option, a posteriori
  and extrinsic, with truncated, prior-cut and overlong jobs among them
  (3,168 cycles);
- ``prior_test_mode``, seed 1: prior jobs back to back with test_en held
  high, which opens every clock gate (8,943 cycles);
- ``test_mode_reset``, seed 1: APB accesses in the first cycles after resets
  released with test_en high and low, and resets in mid-traffic with test_en
  high (8,546 cycles).

On the netlist of commit 773992b, every other test of ``dv/tb/suite.txt``
of that time was also run by hand at seed 1 alone, the short target
measurements included, and every one passed. That was not repeated on the
netlist of 6640b23. Further seeds and the ``+full`` runs of ``shapes`` have not
been run on the netlist.

Gate-level results
~~~~~~~~~~~~~~~~~~

On commit c204bca ``make synth``, with the layout's don't-use list, gave
3,301,299 cells, 589,067 of them registers, 510,101 µm² with the same macros
as version 1.2 (six fakeram7_256x256, 179 fakeregfile_32x46 and 19
fakeregfile_64x64) and 544 clock gates, and no listed path below zero. The
flattened detector met the clock with 52 ps to spare, and the modules that
synthesis builds apart kept 4.6 ps (``hx_lvl_bank``) or more. It took 2 min
26 s on eight threads with a peak of 8.3 GB. ``make pnr-gls`` and ``make
pnr-gls-top`` passed on its netlist, the second in 6 s at 4.5 GB.

``make gls-top-test`` passed on the same netlist, 8 of 8, with the test-mode
tests ``prior_test_mode`` seed 1 and ``test_mode_reset`` seed 1 added to
``pnr/gls/suite.txt``. It ran with a swap file of 16 GB. The simulator built
its slower program by itself, memory and swap in use on the machine peaked
at 24.7 GB during the build, and the whole target took 37 min 46 s with
nothing else running but a short model check and, in its last quarter
hour, one build and run of the top-level suite on two cores. The tests took:

=====================  ===========
test                   time
=====================  ===========
``smoke`` seed 1       27.1 s
``smoke`` seed 2       26.4 s
``kfixed`` seed 1      144.4 s
``shapes`` seed 1      272.6 s
``prior_alternate`` 7  339.7 s
``prior_report`` 5     178.2 s
``prior_test_mode`` 1  689.7 s
``test_mode_reset`` 1  506.2 s
=====================  ===========

The runs below are earlier, without the don't-use list in the full-size
synthesis.

On commit 157bf6f, the final RTL of this closure, ``make synth`` gave
3,125,918 cells, 589,070 of them registers, 448,368 µm² with the same macros
as version 1.2, and no listed path below zero. The flattened detector met
the clock with 49.8 ps to spare, and the modules that synthesis builds apart
kept their few ps (0.2 ps in ``hx_qr_grot_scale``). The run on 473f987
before it missed by 34.7 ps on four endpoints of the QR rotation unit's
root sum (``pair_p_split_q`` to ``root_p_split_q``), which 157bf6f mends
(``doc/qr.rst``). ``make pnr-gls`` and ``make pnr-gls-top`` passed on the
netlist of 157bf6f, the second in 17 s at 4.2 GB. ``make gls-top-test`` was
not run on it, for the reason below.

On commit 7d908b2, ``make synth`` took 3 min 30 s on eight threads with a
peak of 8.3 GiB. It gave 3,116,290 cells, 602,740 of them registers, and met
the clock with 21 ps to spare by the synthesis estimate, with no listed path
below zero. We ran the build command of ``make gls-top-test`` by hand on this
netlist, on a machine without swap and with nothing else of size running
(23.2 GB available at the start). The resident memory of the build's whole
process group was sampled every 2 s, under a watchdog that stopped the build
when the machine's available memory fell below 1.5 GB.

- With no option, the simulator takes the machine's 24,103 MB as too little
  for its normal build and builds its slower program by itself. The target
  therefore gets the slower program on this machine, and the runs of version
  1.2 below most likely did too.
- The slower program, forced by a resident-memory limit in the shell
  (``ulimit -m``), held 6.8 GiB at the end of elaboration (16 s) and 14.5
  GiB after 42 s. It was stopped at 22.5 GiB after 51 s, still rising.
- The build without optimization, which the simulator again made as its
  slower program, was stopped at 21.3 GiB after 58 s, also still rising.

=====================================  ==========  =========  ========
build on the netlist of 7d908b2        stopped at  after      finished
=====================================  ==========  =========  ========
slower program                         22.5 GiB    51 s       no
slower program without optimization    21.3 GiB    58 s       no
=====================================  ==========  =========  ========

Neither build finished, so each figure is only a lower bound on its peak. No
way of building the testbench on the detector netlist fits the machine's
23.5 GiB without swap, so no test was run on this netlist and the target keeps
its default build.

On commit f6fe64b, ``make synth`` took 2 min 35 s on eight threads with a
peak of 8.6 GiB and gave the figures of 87709c6 again (3,089,727 cells). The
simulator's build of ``make gls-top-test`` on this netlist does not fit the
machine's 23.5 GiB without swap, and we found no build option that makes it
fit. We ran the build command of the target by hand and measured each build
with ``/usr/bin/time -v`` (maximum resident set size) and by sampling the
resident memory of the build's whole process group every 2 s, under a watchdog
that stopped the build when the machine's available memory fell below 3 GB.

- The peak is in the simulator's own process. It elaborates the netlist,
  plans it and writes its machine code directly, so no C++ of the netlist is
  compiled. The C++ compiles are those of the testbench and the model, at
  most 216 MiB each, and they start once elaboration ends.
- On the detector netlist the elaboration held 6.7 GiB after 36 s and the
  planning 13.8 GiB after 65 s. The build was stopped at 17.4 GiB after 73 s,
  when the machine ran short beside other work, so no test was run.
- Unit netlists, built in the same way without the testbench, peaked at 1.7
  to 1.9 times their size after planning. That puts the detector build at
  about 24 to 26 GiB, in line with the 23.3 GB seen with swap on version 1.2.

The unit netlists were synthesized as ``make pnr-UNIT`` synthesizes them, on
f6fe64b. The table gives the peaks of the default build, of the build without
optimization and of the slower program that the simulator builds when its
memory estimate exceeds what it sees available.

======================  =========  ========  ===============  ==============
netlist                 cells      default   no optimization  slower program
======================  =========  ========  ===============  ==============
``hx_lvl`` position 1   129,289    1.33 GiB  1.06 GiB         1.03 GiB
``hx_cond``             207,997    2.05 GiB  1.69 GiB         1.75 GiB
``hx_qr``               888,346    8.32 GiB  7.77 GiB         not run
======================  =========  ========  ===============  ==============

The number of compile jobs (1, 2 and 8), the number of front-end jobs, the
output split sizes from 100 to 100,000, optimization levels 2 and 3 and each
of the 24 single optimizations turned off all moved the peak of ``hx_lvl`` by
under 5%. On ``hx_cond`` we tried the compile and front-end jobs, the split
sizes, four of the optimizations and a limit of two cores, with the same
result. Optimization level 1 raised the peak by a quarter on both. The two
smaller builds held about as much as the default one at the end of planning
(``hx_cond``), so they save only in the later steps, and they run far slower.
A small C++ driver that clocks ``hx_cond`` with random inputs ran 2,870 cycles
a second on the default build, 187 without optimization and 192 on the slower
program.

The target now compiles the testbench and the model two files at a time, and
it prints a note when the simulator has built its slower program. The runs of
version 1.2 below went at 13 to 15 cycles a second (``shapes`` seed 1 ran 4,407
cycles in 331 s). Their build log was not kept, so we cannot tell which program
they ran on.

On commit 9889eee (the RTL of 87709c6, version 1.2), ``make synth``, ``make
pnr-gls``, ``make pnr-gls-top`` and ``make gls-top-test`` passed, with the two
prior tests added to ``pnr/gls/suite.txt``. The synthesis took 2 min 59 s and
gave the figures of 87709c6 again (3,089,727 cells, 599,745 of them
registers, no listed path below zero). The simulator's build of the testbench
on the larger netlist no longer fits in the machine's 23 GB. Two builds were
stopped by the kernel when the machine ran out of memory, one of them with
nothing else running. The third build ran with a swap file of 16 GB and
peaked at 23.3 GB. Unit proofs and layouts ran beside the six tests, which
took 1,271 s one after the other:

=====================  ===========
test                   run time
=====================  ===========
``smoke`` seed 1       37.5 s
``smoke`` seed 2       37.3 s
``kfixed`` seed 1      179.2 s
``shapes`` seed 1      331.4 s
``prior_alternate`` 7  452.7 s
``prior_report`` 5     232.8 s
=====================  ===========

The whole target took 23 min 12 s with the build. The netlist of 87709c6 is
the final one of version 1.2.

On commit f76707a (the RTL of 48ea858, version 1.1), ``make synth``, ``make pnr-gls``,
``make pnr-gls-top`` and ``make gls-top-test`` passed. The synthesis (3 min
34 s on eight threads), the two register-level runs and the simulator's
build of the testbench on the netlist ran with nothing else on the machine,
and the build held about 20 GB. The four tests then took 817 s one after the
other: ``shapes`` seed 1 449 s, ``kfixed`` seed 1 275 s and the two
``smoke`` seeds 48 s and 45 s. During them a lint and a model build ran on
two other cores for about two minutes, and unrelated builds started in the
last nine minutes. The whole target took 16 min 29 s. The synthesis gave the
figures of 48ea858 again (2,577,789 cells, no listed path below zero).

The runs below are earlier.

``make synth``, ``make pnr-gls``, ``make pnr-gls-top`` and ``make
gls-top-test`` were run on commit 6640b23 and passed. The simulator's build
of the testbench on the netlist peaked at 20.4 GB, and the build and the four
tests took 27 minutes. They ran on a machine shared with a layout, test
builds and unit synthesis runs, with about 19 GB free when the build began.
``shapes`` seed 1 took 595 s, ``kfixed`` seed 1 356 s and each ``smoke``
seed 70 s. The runner's limit of 600 s per test was set for RTL runs, so the
netlist tests have their own limit of 1,200 s (``GLS_TEST_TIMEOUT``), twice
what ``shapes`` seed 1 took.

==========================  ==================================================
figure                      ``make synth`` on 6640b23
==========================  ==================================================
cells                       2,461,838 (461,669 registers)
cell area, macros included  360,340 µm²
macros                      six fakeram7_256x256, 185 fakeregfile_32x46 and
                            four fakeregfile_64x64
worst setup slack           −76 ps by the synthesis estimate of the layout,
                            from ``u_cond.scale_col_q`` to
                            ``u_cond.scale_im_q``
==========================  ==================================================

The same synthesis of release 1.0 (commit 02769e0) gave 2,395,935 cells
(452,293 registers), 354,373 µm², 197 fakeregfile_32x46 of the 249 that its
RTL instantiated, and −15 ps from ``u_fc.square_q`` to a bank's ``down_q`` in
engine 0. ``make gls-top-test`` ran no test on that netlist, because the
machine ran out of memory during the build beside a layout's equivalence
check, and on the netlist of 046d021 ``shapes`` seed 1 ran past 600 s twice.

The RTL of 6640b23 sizes the parent arrays by position and registers the
root record, and synthesized alone each engine is smaller than on release
1.0 (position 0 97,689 against 102,571 cells, position 15 67,150 against
72,513, in the layout's synthesis). Full-size synthesis nevertheless gave
about 66,000 more cells and 9,400 more registers. We traced 3,430 of those
registers to the next-level residual fields of engine 15's banks, which the
last position never reads. Unit and chain synthesis remove them on both
commits, and full-size synthesis of the new RTL keeps them. The rest of the
rise has not been traced.

Two further runs of ``make synth`` came before the final one. Commit 610d90d,
before the slicer's one-hot select, met the clock with 2 ps to spare, on a
path in the QR unit's parameter unit. Commit fae2ba6 missed by 96 ps from
``m_axis_tready`` into the vector counter of ``hx_regs``, which added the
output handshake as its carry-in. In 6640b23 the events only enable the
counters.

Not run
-------

- Layout of ``hx_tree`` and ``hx_detector`` whole.
- The top-level testbench on the netlist from X, and the top-level suite on
  the netlist at seeds other than those named above.
- ``gls-top-test`` with nothing else running for its whole length (see
  Gate-level results).
- The top-level suite on the netlists of f6fe64b and 7d908b2, because the
  simulator's build of the testbench does not fit the machine (see Gate-level
  results).
- A DRC deck beyond the router's own checks. The platform has none for
  ASAP7.
