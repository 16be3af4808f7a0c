Sign-off
========

The detector synthesizes to about 2.57 million cells (``make synth``), far
past the 40,000 cells that the layout flow takes whole, so we take it through
layout unit by unit. Every unit is synthesized alone and placed and routed on
ASAP7 under the stock OpenROAD-flow-scripts from one config
(``pnr/config.mk``) and one SDC (``pnr/hx_unit.sdc``). The small units are laid
out whole. The large units have no parameter that shrinks them, so they are
synthesized for their cell counts and not laid out. Which tool runs each step
is in ``tools/README.rst``.

Place and route
---------------

``make pnr`` runs outside CI. For each unit of ``PNR_UNITS`` it synthesizes
the unit with the RVT slow-corner libraries and the platform's don't-use list,
places and routes it to ``finish``, reads the figures below from the routed
design and proves the routed netlist equal to the RTL. A unit passes when
every signal net is routed, the router reports no DRC violation, setup and
hold slack are not negative at either corner and the equivalence check
passes. ``make pnr-UNIT`` runs one unit.

Constraints
~~~~~~~~~~~

Every unit gets the same constraints as the top level (``syn/hx_detector.sdc``),
applied at its own ports. Time is in ps.

=====================  =========  ==================================================
constraint             value      applies to
=====================  =========  ==================================================
clock period           2500       ``clk``
clock uncertainty      50         setup and hold
input delay, maximum   1000       every input but ``clk``, ``rst_ni`` included
input delay, minimum   50         every input but ``clk``
output delay, maximum  1000       every output
output delay, minimum  50         every output
driving cell           BUFx2      every input but ``clk``
output load            2 fF       every output
=====================  =========  ==================================================

A path from an input straight to an output of a unit therefore has 450 ps.
There are no timing exceptions.

Flow settings
~~~~~~~~~~~~~

- Corners ``WC`` (SS libraries, 0.63 V, 100 °C) and ``BC`` (FF libraries,
  0.77 V, 25 °C). The flow repairs and reports both.
- Core utilization 40%, aspect ratio 1, placement density 0.60. ``hx_kctl``
  has 1,202 port bits and 100 µm² of cells, so its die is sized for the pins
  at 10% utilization.
- The fakeram macros of ``hx_ctx`` and ``hx_front`` are placed by the flow
  with a halo of 2 µm.
- Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), and
  ``pnr/hold_repair.tcl`` runs a second hold repair after the clock tree that
  may add buffers up to 60% of the instances. Every input of a unit is timed
  from the ideal clock at its port while the flops sit behind about 140 ps of
  clock tree, so nearly every input path needs hold buffers, and the flow's
  own pass stops at its buffer limit on the units with many inputs.
- ``hx_kctl`` is synthesized for speed (``--goal speed --effort 3``).

Results
~~~~~~~

Measured by ``make pnr`` (the row's unit by ``make pnr-UNIT``). Cells are
after synthesis, instances after layout (buffers, clock tree, tap and fill
cells included). Slack is the worst over all path groups, asynchronous
recovery and removal included.

========  ======  =========  =======  =====  ========  =======  ========  =======  ===========
unit      cells   instances  routed   DRC    setup WC  hold WC  setup BC  hold BC  equivalence
========  ======  =========  =======  =====  ========  =======  ========  =======  ===========
hx_kctl   776     4,884      all      0      -62.6     52.7     141.5     7.0      pass
hx_regs   2,937   9,654      all      0      78.1      71.3     272.9     19.6     pass
hx_cfg    5,018   18,942     all      0      49.4      82.6     247.8     15.8     pass
hx_out    10,385  34,341     all      0      53.0      82.6     261.4     19.2     pass
hx_ctx    5,672   74,565     all      0      187.2     36.7     321.1     17.0     pass
hx_front  45,430  169,577    all      0      47.6      56.1     252.2     17.3     pass
========  ======  =========  =======  =====  ========  =======  ========  =======  ===========

``hx_ctx`` holds four fakeram7_256x256 macros and ``hx_front`` two. The
equivalence check compares them at their pins.

Five of the six units pass. ``hx_kctl`` misses setup at the slow corner by
62.6 ps on its paths from ``win_ped_i`` to ``kout_o`` and ``decision_k_o``.
The path compares the PED with the two registered γ bounds, picks K and
drives it out without a register, and at the unit's ports it gets the 450 ps
of a path from input to output. In the detector the same path runs from
registers of ``hx_lvl`` through ``hx_kctl`` back into ``hx_lvl``, which this
layout does not model.

First attempt
~~~~~~~~~~~~~

The first run used the same constraints with the flow's own hold repair
alone, no hold margin and the default synthesis of ``hx_kctl``. The units
below missed and were run once more with the settings above, which change no
RTL and no constraint. The others passed in both runs.

========  ========  =======  ========  =======  ===========================================
unit      setup WC  hold WC  setup BC  hold BC  cause
========  ========  =======  ========  =======  ===========================================
hx_kctl   -151.2    24.8     134.1     8.1      path from ``kin_i`` to ``kout_o``
hx_regs   111.0     46.9     291.1     -0.4     removal check from ``rst_ni``
hx_out    244.7     -97.9    350.8     -60.9    hold repair stopped at its buffer limit
hx_front  11.8      -49.5    244.9     -55.8    hold repair stopped at its buffer limit
========  ========  =======  ========  =======  ===========================================

Units not laid out
~~~~~~~~~~~~~~~~~~

These units have no parameter that reduces their size, so ``make pnr-cells``
synthesizes each one alone for its cell count and nothing more. The level
engine count is that of one engine; ``hx_tree`` holds sixteen.

========  ========
unit      cells
========  ========
hx_lvl    172,185
hx_llr    86,101
hx_rot    82,663
hx_cond   216,031
hx_qr     435,005
========  ========

Gate-level simulation
---------------------

``make pnr-gls`` synthesizes ``hx_regs`` as ``make pnr`` does and runs the
netlist in the simulator with the kit's RVT cell models
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``, ``empty.v`` for the physical
cells) and ``-nospecify``, four-state, seed 1. The testbench
``pnr/gls/tb_regs_gate.sv``:

- clocks the netlist for two cycles with ``rst_ni`` high and checks that the
  control outputs are still unknown, so the run really starts from X;
- asserts ``rst_ni`` for four cycles and checks that ``pready``, ``pslverr``,
  ``irq_o``, ``in_en_o`` and the request strobes ``stg_write``, ``commit``
  and ``rd_set`` are known, with ``pready`` and ``irq_o`` low;
- releases reset and checks those outputs are known in each of the next eight
  cycles, with ``pready`` high and ``in_en_o`` high;
- reads the reset values of ID, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE and
  CNT_JOBS, checks the slave errors of an unmapped read, a write to ID and a
  partial-strobe write, writes IRQ_ENABLE and CTRL, and sends one good and
  one failed job through ``hdr_evt_i`` and ``done_i``, checking IRQ_STATUS,
  ``irq_o``, CNT_JOBS, CNT_ERRORS and the error log against
  ``doc/interface.rst``.

It passes.

Not run
-------

- Layout of ``hx_lvl``, ``hx_llr``, ``hx_rot``, ``hx_cond``, ``hx_qr``,
  ``hx_tree`` and ``hx_detector``, for the reason above. Their timing is the
  synthesis estimate of ``make synth`` only.
- The top-level test on the synthesized netlist of ``hx_detector``. The
  netlist is 2.57 million cells, and a gate-level run of the top-level
  testbench was not attempted. The gate-level run above covers ``hx_regs``
  alone.
- A DRC deck beyond the router's own checks. The platform has none for
  ASAP7.
