Reference model
===============

The block has one transaction-level, bit-exact C++ model in ``dv/model/``,
written from the documents in ``doc/`` and from ``rtl/hx_pkg.sv``. It is the
expected-value source for the top-level testbench and for the unit benches.
NumPy and SciPy scripts in ``dv/scripts/`` give the floating-point references
that the model itself is checked against.

Structure
---------

``hx_model.h`` declares one C++ struct for every packed struct of ``hx_pkg``,
the unit functions and the ``hx::Detector`` class. The sources are split by
unit:

==================  ===========================================================
file                contents
==================  ===========================================================
hx_pack.cpp         bit-field helpers, pack and unpack of every struct
hx_front.cpp        header rules, σ² clamp, set register layout
hx_detector.cpp     ``Detector``: APB registers, input parsing, job flow
hx_qr.cpp           ``qr()``, sorted MMSE QR of ``qr.rst``
hx_cond.cpp         ``cond()``, κ, channel K and column scaling of ``cond.rst``
hx_ctx.cpp          ``slot_desc()`` and the context broadcast beats
hx_rot.cpp          ``rotate()``, root record and bundle sideband
hx_tree.cpp         ``r_columns()`` and ``tree()`` of ``tree.rst``
hx_llr.cpp          ``llr()`` and ``hard_decisions()`` of ``llr.rst``
hx_out.cpp          m_axis vector packets and status beats
==================  ===========================================================

Packed structs
~~~~~~~~~~~~~~

Verilator gives a packed struct port of more than 64 bits as a little-endian
array of 32-bit words (``VlWide``), and a narrower one as a plain integer.
``pack()`` returns the words, first declared member most significant, and
``unpack()`` reads them back. ``to_u64()`` and ``from_u64()`` convert for
the narrow structs. Each struct is described once, field by field, and the
same description sizes, packs and unpacks it, so the three cannot drift
apart. Equality of two structs is equality of their packed words.

Unit functions
~~~~~~~~~~~~~~

The functions follow the unit boundaries of ``units.rst``, so a unit bench
can feed the model the same item it feeds the RTL:

.. code-block:: c++

    QrRes qr(const Channel&);
    Ctx cond(const QrRes&);
    SlotDesc slot_desc(const Ctx&);
    RColumns r_columns(const SlotDesc&, const RMat&);
    Record rotate(const Ctx&, const SlotDesc&, const std::vector<Vec>& members,
                  uint8_t slot, uint8_t first_index, bool job_end, Bundle&);
    std::vector<Record> tree(const SlotDesc&, const RColumns&, const Record& root,
                             const Bundle&, TreeStats* = nullptr);
    std::vector<LlrVec> llr(const SlotDesc&, const std::vector<Record>&, const Bundle&);

``tree()`` returns the records out of the last engine in order, with the
passenger fields of every member. ``TreeStats`` adds up the visited nodes,
K decisions and chosen K as ``stat_o`` would over the bundle.

Detector
~~~~~~~~

``Detector`` takes completed APB accesses (``apb_write``, ``apb_read``,
returning prdata and pslverr) and accepted s_axis beats (``in_beat``, eight
words and TLAST), and queues the m_axis beats it expects. ``pop_out()``
marks the head beat accepted. For a status beat this releases the set
reference and updates the counters, the error log and the interrupt
sources, as the done pulse does. ``irq()`` gives the interrupt line.

A job is detected when its packet ends, with full bundles of B members and
the last bundle part-filled. The results of a vector do not depend on its
bundle, so the model does not copy the closing rule of ``rotation.rst``,
which depends on timing. Visited nodes, K decisions and the K sum are also
independent of bundling, but the model adds them when the job is detected.
The node and K counters are therefore compared only after traffic has
drained.

Events of one cycle meet in the order input beat, APB access, output beat.
That order gives every outcome of the requests-that-meet table in
``interface.rst`` except CNT_CLR against an increment, for which the bench
calls ``next_cycle()`` once a clock.

Command-line driver
~~~~~~~~~~~~~~~~~~~

``dv/model/test/hx_model_cli.cpp`` reads jobs as integers on stdin and prints
the QR result, κ, channel K and, for every vector, the hard decision and the
LLRs. The Python checks use it through ``dv/scripts/hx_cli.py``.

Checks
------

``make model-check`` is part of the default test run and takes a few
seconds. Every step runs, and the target fails if any step fails.

========================  ======================================================
step                      what it checks
========================  ======================================================
pack_selftest             pack and unpack round trips of every struct and its
                          width against ``$bits``
pack_probe                the packed words driven into a Verilator module that
                          reads named fields of every ``hx_pkg`` struct
detector_test             reset values, register access rules, staging and
                          commit, refusal, every status code and its
                          precedence, truncated and overlong jobs, counters,
                          CNT_CLR, error log and interrupts, CTRL.IN_EN,
                          output packing, noise-free detection at every stream
                          count and modulation
tree_test                 bundles against single vectors, K cap, SIC lists,
                          PED saturation, zero columns, LLR signs against the
                          hard decision, ascending PEDs out of the tree,
                          hand-computed distances and first children, a hard
                          decision between two negative metrics
model_check.py            the double-precision K-best at full K against
                          exhaustive ML, full-K decisions against exhaustive
                          ML on 2x2 QPSK
                          and 16-QAM, QR order and accuracy against
                          double-precision sorted MMSE QR on Rayleigh and
                          Kronecker-correlated channels, κ on 1,000 8x8
                          channels
========================  ======================================================

An ML decision counts as equal when the model picks the ML symbol vector, or
one whose ML metric ‖y − Hs‖² exceeds the minimum by at most 0.25σ². The
LLR metric resolves σ²/32 at the reset LLR scale, and the tree rounds each
PED increment to 2^-14, so exact ties below that cannot be resolved. For a
decision beyond the tolerance the check also reports whether the
double-precision K-best at the same K made it. Such a decision is a miss of
the search and not of the arithmetic, because 16 survivors cannot hold all
256 leaves of 2x2 16-QAM.
We hold R to 2^-9 and HP − Q1 R to 2^-8, the limits of ``qr.rst``, and
Q1^H to 2^-11, tighter than its 2^-10. Only channels where no two pivot
candidates lie within 2% of each other are compared.

``make kappa`` runs the κ estimate over 10,000 random 8x8 Rayleigh channels
against the SVD value. ``make ber`` measures uncoded BER of the fixed-point
model and of a double-precision K-best with the same K over Rayleigh channels,
1,000 channels of 16 vectors at each SNR point, in about three minutes. The double-precision
detector uses the same sorted MMSE QR, exact K-best with the same tie rule,
and the same bias correction over the final list. At full K it equals
exhaustive ML. SNR is n/σ² with unit-energy symbols.

Measured results
----------------

============================================  ===============  ==============  ===============
figure                                        target           measured        make target
============================================  ===============  ==============  ===============
κ within a factor of two of SVD, 10,000 8x8   95%              99.76%          ``kappa``
κ, 1,000 8x8 correlated (ρ = 0.7)             (none)           98.8%           ``kappa``
2x2 QPSK full K against ML, 3,200 vectors     equal            0 beyond        ``model-check``
                                                               0.25σ², 1 near
                                                               tie
2x2 16-QAM full K against ML, 3,200 vectors   equal            1 beyond        ``model-check``
                                                               0.25σ², worst
                                                               0.29σ², 14
                                                               near ties
QR R, worst error against floating point      2^-9             3.5e-4          ``model-check``
QR Q1^H, worst error against floating point   2^-11            2.4e-4          ``model-check``
QR, worst entry of HP − Q1 R                  2^-8             4.8e-4          ``model-check``
8x8 16-QAM, K = 10, gap at BER 10^-2          0.5 dB           0.00 dB         ``ber``
4x4 256-QAM, K = 10, gap at BER 10^-2         0.5 dB           0.03 dB         ``ber``
noise-free vectors, every shape, 300          all correct      all correct     ``model-check``
============================================  ===============  ==============  ===============

Failing check
-------------

The 2x2 16-QAM comparison with exhaustive ML fails on one vector of 3,200,
whose decision is 0.29σ² above the ML metric. The double-precision K-best at
K = 16 makes the same decision on the same quantized input, so the miss
belongs to the search and not to the fixed-point arithmetic. The check stays
as it is and fails.

Open points
-----------

These are places where the documents leave a choice, with the choice the
model makes.

* STATUS counts a job in flight from its header, rejected or not, until its
  status beat is accepted. BUSY is set while a job is in flight or a packet
  has started.
* ERR is raised for every status beat with a code other than OK, including
  one whose log push is dropped, which also raises LOG_OVF. This follows
  ``front.rst``, where ``interface.rst`` names only the log push.
* The detection slot in ``hx_bnd_t`` is taken in turn over accepted jobs,
  modulo 8. It changes no output.
