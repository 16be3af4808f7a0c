Units and their boundaries
==========================

The detector is split into the units below. Every boundary is a valid/ready
pair carrying one struct from ``rtl/hx_pkg.sv``, except the context broadcast
and the tree's record streams, which cannot stall. Items (a channel, a
context, a bundle, a vector) cross a boundary whole, and a unit begins one
only when the receiver can take all of it. Backpressure from m_axis then
propagates back to s_axis with no deadlock.

.. code-block:: text

    s_axis ─► hx_front ─┬─ chan ─► hx_qr ─ qr_res ─► hx_cond ─ ctx ─► hx_ctx ─┬─ bcast ─► rot, tree, llr, qual
                        │                                                     └─ dispatch ─► hx_rot
                        ├─ vec (raw vector buffer, 512 entries) ─────────────────────────► hx_rot
                        └─ eoj ───────────────────────────────────────────────────────────► hx_out
    hx_rot ─ root ─► hx_tree (16 × hx_lvl + hx_kctl) ─ leaf ─► hx_llr ─ llr ─► hx_out ─► m_axis
    root (ŷ) and leaf (first record) ─► hx_qual ◄─ hard ─ hx_llr,  hx_qual ─ report ─► hx_out
    hx_out ─ done ─► hx_cfg (release), hx_ctx (free), hx_regs (counters, log, irq)
    APB ─► hx_regs ◄─► hx_cfg ─ sets, set_ok ─► hx_front

Boundaries
----------

==========  ================  ================  ==================================================
name        from              to                item and rule
==========  ================  ================  ==================================================
sets        hx_cfg            hx_front          the eight live sets, always visible
set_ok      hx_cfg            hx_front          one bit per set, set when the set is enabled and
                                                its shape is valid, written by the commit that
                                                writes the set, so it never lags it
take        hx_front          hx_cfg            pulse with set number when a header is accepted and
                                                takes a reference
chan        hx_front          hx_qr             hx_chan_t, one per job in order, rejected jobs too
                                                (status set, H zero)
vec         hx_front          hx_rot            hx_vec_t, one per accepted vector beat, job_end on
                                                the last vector the job delivered; a prior job's
                                                vector carries its a priori LLRs and is offered
                                                once its prior beats are in
eoj         hx_front          hx_out            hx_eoj_t, one per job in order, pushed when the job's
                                                TLAST (or the drop) is seen
qr_order    hx_qr             hx_cond           hx_qr_order_t (job, perm, gram), one per job in
                                                order, offered once the order is final
qr_res      hx_qr             hx_cond           hx_qr_res_t, one per job in order, offered after
                                                the job's qr_order and taken no earlier
ctx         hx_cond           hx_ctx            hx_ctx_t, one per job in order
bcast       hx_ctx            rot, tree, llr,   hx_bcast_t, one beat per cycle, no stall
                              qual
dispatch    hx_ctx            hx_rot            hx_dispatch_t, one per job that holds a context, in
                                                order, offered only after its slot is loaded
root        hx_rot            hx_tree           one root record, its bundle sideband and the
                                                converted priors (hx_prior_t) per bundle
la          hx_rot            hx_llr            the raw a priori LLRs of a prior bundle
                                                (hx_la_t), pushed into hx_llr's L_A FIFO when the
                                                tree takes the root
la_room     hx_llr            hx_rot, hx_tree   high while the L_A FIFO has a free entry; the tree
                                                takes the root of a prior bundle only then
y_room      hx_qual           hx_rot, hx_tree   high while the ŷ FIFO has a free entry, and only
                                                then does the tree take a root record or rotation
                                                see the root's ready
leaf        hx_tree           hx_llr            the last engine's records, one per cycle, no stall;
                                                a bundle starts only while hx_llr offers room
room        hx_qual           hx_llr            hx_qual can take one more report bundle, ANDed
                                                into hx_llr's leaf room
llr         hx_llr            hx_out            hx_llr_vec_t, one per vector in order
hard        hx_llr            hx_qual           hx_hard_t, one pulse per bundle in order, four
                                                cycles after its final leaf record, no stall
report      hx_qual           hx_out            hx_report_t, one per report job in order, first
                                                word fall-through, popped with its report beat
done        hx_out            cfg, ctx, regs    hx_done_t, one pulse per status beat accepted
report_evt  hx_out            hx_regs           one pulse per report beat accepted
==========  ================  ================  ==================================================

Rejected jobs travel the chan, qr_order, qr_res and ctx boundaries so that
every job keeps its place. QR and the estimator pass them in order without
computing, and the context store gives them a descriptor entry with no SRAM
words and no detection slot. They have no vectors and no dispatch.

The context store frees its oldest descriptor entry, and that job's context
and detection slot, on every done pulse. hx_cfg releases the job's reference
on the same pulse when ``holds_ref`` is set.

Context broadcast
-----------------

The loader reads a job's context once and sends it to every consumer as 18
beats on consecutive cycles: one BcDesc beat with the hx_slot_desc_t in the
low bits of the payload, eight BcQh beats (row i of Q1^H in the low 256 bits,
antenna a in bits [32a+31:32a]), eight BcRcol beats and one BcRfrac beat. The
BcRcol beat for complex column b holds r(b,b) in bits [17:0] and r(a,b) for
a < b in bits [36a+53:36a+18], with I in the low half. Bits for a ≥ b are
zero. The BcRfrac beat holds the four extra fraction bits of every scaled R
entry in payload[255:0], the nibble of field j of column b in bits
[4(b²+j)+3 : 4(b²+j)], and only the quality unit uses it. ``last`` marks the
final beat, the BcRfrac beat. Each consumer keeps its own part in the slot's copy. A slot's copy is
written only while that slot is being loaded, and a slot is loaded only after
its previous job's done pulse.

A priori LLRs
-------------

A prior job's vectors reach rotation with their raw L_A in output order
(``hx_vec_t.la``). Rotation converts the magnitude of each L_A into PED units with the
slot's factor, permutes the results into engine positions and hands them to
the tree with the root as ``hx_prior_t``: for each engine position, the
weights and signs of the label bits of that position's real level. Engine e
reads entry e and passes the entries below it on with the bundle's records.
It also hands the bundle's raw L_A, member m's position k at index m·B + k,
to the LLR generator, which keeps them in an in-order FIFO from the root
handshake until the bundle's LLRs are formed. Bundles of jobs without the
option push nothing and do not wait for that FIFO, so they keep the cycle
timing of a detector without the feature.

Tree records
------------

A bundle holds ``members`` vectors of one job, 1 for configurations of more
than four streams. Member m uses engine positions mL to mL+L−1, with L = 2n.
Engine position e of member m works on real level L−1−(e−mL) of that member,
counted from the bottom of its real R. Real level j belongs to detection
column j/2, the real part for even j and the imaginary part for odd j.

The root record carries, in ``res[e]``, the rotated vector component that
engine position e slices, for every member. ``path[e]`` receives the symbol
index chosen at position e. Records of a bundle leave an engine on
consecutive cycles, ascending in the current member's PED. Finished members
ride as passengers: the candidate at record index i of member m, for m below
the current member, is present when ``pass_live[m]`` is set, and its PED is
``pass_ped[m]``.

Out of the last engine, record i holds candidate i of every member: the last
member's candidate when ``live`` is set (its PED in ``ped``), and earlier
members' candidates as passengers. The symbols of member m's candidate are in
``path[mL]`` to ``path[mL+L−1]``. The last engine asserts first and last on
the bundle's first and final records.

Budgets
-------

The latency budget at 8x8, K = 10, with the job's context resident and no
backpressure, is the architecture's: 4 cycles for the front end and raw
vector buffer, 10 for rotation, 5 from ŷ to the top engine's first survivor
(one more than the architecture's, for the tree's root register), K + 3 per
further level (195), 9 for the remaining leaves, 5 for the LLR generator (one
more than the architecture's, for its input register) and 2 for the output
formatter, 230 in all against 240.

==========================  ===========================================================
unit                        throughput
==========================  ===========================================================
raw vector buffer           512 entries on two 256x256 one-port macros interleaved by
                            entry parity, one read and one write a cycle except on a
                            bank conflict, where the read wins
QR                          an 8x8 channel complete within 160 cycles of its noise beat
                            and a new one every 160 cycles; one channel of four streams
                            or fewer every 80 cycles
condition-number estimator  one 8x8 channel every 160 cycles; one channel of four
                            streams or fewer every 80 cycles
context loader              at most 24 cycles a job, overlapped with the previous job
rotation                    one vector or bundle in at most 8 cycles
level engine                one survivor a cycle, a new bundle every K cycles
LLR generator and output    one bundle every K cycles
==========================  ===========================================================

RAM wrappers
------------

Every RAM of the design sits behind one of two wrappers in ``rtl/hx_lib``.
With the macro guard ``HX_ASAP7_MACROS`` defined (the elaboration check,
synthesis, layout and the macro build of the testbench) they instantiate the
PDK's macros, and without it they are arrays of flops. The PDK has both
one-port RAMs (fakeram7) and register files with one write and one read port
(fakeregfile), so a RAM that is read while it is written needs no second
copy.

==========  ====================================  ==========================================
wrapper     ports                                 macro build
==========  ====================================  ==========================================
hx_sram_sp  one port (en, we, addr), registered   fakeram7_256x256 or fakeram7_64x256, by
            read data                             shape; any other shape fails elaboration
hx_rf_1r1w  one write port and one read port      above 4,096 bits, tiles of the
            (re, raddr), registered read data     fakeregfile of the smallest depth that
                                                  holds the array (32x46, 64x64 or 128x64),
                                                  side by side across the width; smaller
                                                  arrays stay in flops unless the
                                                  parameter ForceMacro is set
==========  ====================================  ==========================================

The read data of both wrappers is defined only in the cycle after a read:

* hx_sram_sp, after a cycle with en high and we low;
* hx_rf_1r1w, after a cycle with re high and no write to the address read.

In every other cycle it is undefined, and the macro models in ``dv/macros``
drive random bits there (X in a four-state simulator). The flop build keeps
the last word, but no caller may rely on that. The caller gives those cycles
a defined value: it uses rdata only in the cycle after its read, and where it
needs the word for longer it registers it. A caller never reads and writes
one address of a macro-mapped hx_rf_1r1w in the same cycle, and the wrapper
asserts this in both builds (``a_no_read_write_collision``).

=====================  ========================  ============  ===================================
unit                   array                     shape         macro build
=====================  ========================  ============  ===================================
hx_ctx                 context ring, 4 banks     256 x 256     fakeram7_256x256 each
hx_front (raw buffer)  vector samples, 2 banks   256 x 256     fakeram7_256x256 each
hx_front (raw buffer)  side bits, 2 banks        256 x 11      flops
hx_rot                 Q1^H table                64 x 256      4 fakeregfile_64x64
hx_lvl                 parent array              32 x 405-20e  3 to 9 fakeregfile_32x46 by
                                                               position e from 1 to 15, forced
                                                               onto macros (``tree.rst``)
hx_lvl                 passenger array           32 x 200+5e   5 or 6 fakeregfile_32x46 by
                                                               position e from 1 to 15
                                                               (``tree.rst``)
hx_lvl (position 0)    parent and passenger      2 x 405,      flops, because the root engine
                       arrays                    2 x 200       holds one record a bank
hx_llr                 L_A FIFO                  64 x 640      10 fakeregfile_64x64
hx_qual                ŷ FIFO                    64 x 337      6 fakeregfile_64x64
hx_qual                R store, columns 0 to 3   8 x 368       flops
hx_qual                R store, columns 4 to 7   24 x 368      8 fakeregfile_32x46
=====================  ========================  ============  ===================================

How each unit keeps to the contract is in its own document. ``make test-rf``
runs the wrapper against a plain array at the Q1^H table, the raw buffer's
side bits, the L_A FIFO, the ŷ FIFO and both parts of the R store of hx_qual
(64 x 337, 8 x 368 and 24 x 368), the parent and passenger arrays at their full
widths of 425 and 280 bits, and at the parent array of position 15 (32 x 105
with ForceMacro), in both builds, with random traffic that mixes idle
cycles, back-to-back reads and reads of the word written one cycle before.
It checks rdata only in the cycles where the contract defines it, and checks
that a planted collision stops the run with the wrapper's assertion. ``make test-macro``
builds the top-level testbench with the macro guard and the models of
``dv/macros`` and runs the tests of ``dv/tb/suite_macro.txt`` on it.
