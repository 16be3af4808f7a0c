Context store
=============

hx_ctx keeps the tone contexts that QR and the condition-number estimator
produce until their jobs have left the detector. It holds them in a ring of
64 contexts on four one-port SRAM macros, keeps every job (rejected ones
too) in an in-order descriptor queue, loads each accepted job's context into
one of eight detection slots through the context broadcast, and then offers
the job to rotation on the dispatch port.

Design
------

The unit has five parts:

* the writer, which stores an accepted context as 15 words, 14 of them one
  word a cycle straight from ``ctx_i`` and the last from a holding register;
* the descriptor queue, 64 entries of one bit (rejected or not) with a
  tail, a load pointer and a head;
* the ring pointers: the write index, the load index and the free index,
  all advancing in ring order;
* the loader, a fixed 20-step sequence that reads one context and sends its
  18 broadcast beats;
* the dispatch FIFO of eight entries, one per loaded job not yet taken by
  rotation.

Jobs, contexts and slots are all allocated and freed in order, so no entry
holds a ring index or a slot number. The k-th accepted job uses ring index
k mod 64 and slot k mod 8, and every done pulse frees the oldest entry.

Ports
-----

================  ===  ==============  ============================================
port              dir  type            meaning
================  ===  ==============  ============================================
clk               in   logic
rst_ni            in   logic           asynchronous reset, active low
ctx_valid_i       in   logic           a context is offered, one per job in order
ctx_ready_o       out  logic           the context is taken when both are high
ctx_i             in   hx_ctx_t        job descriptor and context
bcast_o           out  hx_bcast_t      context broadcast, one beat a cycle, no stall
dispatch_valid_o  out  logic           a loaded job is offered
dispatch_ready_i  in   logic           the job is taken when both are high
dispatch_o        out  hx_dispatch_t   slot, tag and ring index of the job
done_i            in   hx_done_t       one pulse per status beat sent, in job order
================  ===  ==============  ============================================

ctx_i must stay stable from the cycle ctx_valid_i rises until it is taken.
While rst_ni is low and in the first cycle after it rises, ctx_ready_o and
dispatch_valid_o are low and bcast_o carries no beat.

Context layout
--------------

A context takes words 0 to 14 of its 16 words. Ring index c is placed in
macro c mod 4, at addresses 16·⌊c/4⌋ to 16·⌊c/4⌋ + 15, so consecutive
contexts sit in different macros.

========  ==================================================================
word      content
========  ==================================================================
0         the slot descriptor (hx_slot_desc_t) in bits [206:0], zero above
1 to 8    row i − 1 of Q1^H, antenna a in bits [32a+31:32a], Q above I
9 to 13   the eight columns of R in their broadcast format, column b in
          bits [18b², 18(b+1)²) counted from bit 0 of word 9, zero above
          bit 1151
14        the extra fraction bits of R (``r_frac``), the nibble of field j of
          column b in bits [4(b²+j)+3 : 4(b²+j)]
15        unused
========  ==================================================================

The descriptor is formed when the context is written: mod_det[i] =
cfg.mod[perm[i]] for detection columns i below the stream count and zero
above, chan_k and inv_sigma2 from the context, sigma2 from the job, and the
remaining fields from the job's configuration snapshot. κ and
the singular flag are not stored, because no consumer of the broadcast uses
them.

The column format is the one of the BcRcol beat: r(b,b) in bits [17:0], and
r(a,b) for a < b in bits [36a+53:36a+18], with the I part in bits
[36a+35:36a+18] and the Q part in bits [36a+53:36a+36]. Column b is
18(2b+1) bits wide. Word 14 packs the four fraction bits of every entry in
the same order, so each nibble sits at a quarter of the bit offset that its
18-bit field has in words 9 to 13. The 64 nibbles fill the word.

Elaboration fails if the layout needs more than 16 words, if the
descriptor, a Q1^H row or the fraction bits do not fit one word, if a word
does not fit a beat's payload, if an R column spans more than two words, or
if an R word would be read at or after the fraction word.

Writing and the ring
--------------------

An accepted context (status below StDisabled) is written one word a cycle
at the write index, word 0 first, and is taken in the cycle word 13 is
written. Word 14 is copied into a holding register in that cycle and written
in the first later cycle in which the loader does not read its macro. The
loader reads a macro for at most ten cycles in a row (steps 0 to 9, and
consecutive loads use different macros), and the word's own load reads it in
step 17, at least 18 cycles after the take, so the word is always in place
before it is read. The next context is in another
macro and its writes go on in parallel. A rejected context is taken at once
and writes nothing. Both push one queue entry.

ctx_ready_o is low while the queue holds 64 entries or the ring holds 64
contexts. Every held context has a queue entry, so the ring is only full
when the queue is. A context is held from its first word until the done pulse of its
job, so a referenced context is never overwritten.

The loader has the macros first. In a cycle when it reads the macro the
writer or the holding register needs, that write waits. This costs the
writer at most 15 cycles per context.

Loading and broadcast
---------------------

The loader takes the entry at the load pointer. A rejected entry is skipped
in one cycle, and this goes on while a load runs. An accepted entry starts a
load when the loader is free and the next slot is free. A slot is free from
the done pulse of the job that held it.

The load runs in steps 0 to 19. The macro read in step s returns its word in
step s + 1, and the word enters a two-word window at the end of that step.
The window loads only in a cycle after a read, the only cycles in which the
macro defines its read data, and holds its two words through the steps
without a read. A write in the cycle after a read, to any macro, does not
disturb the word being taken.
Beat k is formed from the window in step k + 2 and is on bcast_o in step
k + 3.

==========  ==========================  ========================================
beat        kind and index              formed from
==========  ==========================  ========================================
0           BcDesc, 0                   word 0, read in step 0
1 to 8      BcQh, k − 1                 word k, read in step k
9 to 16     BcRcol, k − 9               R words 0 to 4 (words 9 to 13), read in
                                        steps 9, 12, 14, 15 and 16
17          BcRfrac, 0                  word 14, read in step 17
==========  ==========================  ========================================

Each R word is read two steps before the first column that ends in it, and
the window then holds both words a column spans. Word 14 enters the window
at the end of step 18, after the last column beat has been formed. The 18
beats are on bcast_o in steps 3 to 20 on consecutive cycles, with ``last``
on beat 17 and the slot number on every beat.

In step 19 the job (slot, tag from word 0, ring index) is pushed into the
dispatch FIFO, so it is offered from the next cycle, the cycle of beat 17.
The next load can start in step 19 as well. Its step 0 is then the cycle of
beat 17, and its own first beat follows in its step 3, so the broadcast
carries no gap and no overlap. One load takes 20 cycles, within the 24 of the
budget. Rotation needs none of beat 17, and the quality unit, which alone
uses it, sees the job's first bundle long after it.

Beat 17 is sent for every load, whatever the report option. Beats 0 to 16
(``last`` aside) and the dispatch keep the steps they had in release 1.0,
when a load had 17 beats. The one other change is on the writer side: the
step-17 read can fall on the macro being written, when that context is a
multiple of four ahead of the one loading, and the context is then taken one
cycle later than in release 1.0.

Done pulses
-----------

Every done pulse frees the head entry of the queue. For an accepted job it
also frees the ring index and the slot.

A rejected job has no vectors, so its status beat can leave the output, and
its done pulse arrive, before its context has passed QR and the estimator.
This is seen after an idle period or behind other rejected jobs. A done
pulse that meets an empty queue is therefore counted as ahead of its
context, and the contexts that arrive while the count is not zero are taken
without a queue entry, one per count. A context that arrives in the cycle
of such a pulse is settled by it at once. Only rejected jobs can be ahead,
because an accepted job's done pulse follows its detection, which needs its
load.

Assertions
----------

* A word is written only while the ring holds fewer than 64 contexts.
* A load starts only on a free slot.
* A done pulse that meets an empty queue names a rejected job (by the
  status in its record), a context settled by such a pulse is rejected, and
  a done pulse for a held accepted job comes only after its load.
* The loader and the writer never use one macro in the same cycle, and the
  held fraction word is written only on a macro that neither uses.
* A fraction word is taken only when the one before has been written, and
  it is never read before it has been written.
* The dispatch FIFO never overflows and never holds more jobs than slots
  are held.
* dispatch_o stays stable while it is offered and not taken, and ctx_i
  obeys the same rule.
* Once a broadcast has started, a beat follows every cycle on the same slot
  until the last one.

Verification
------------

The unit testbench in ``dv/unit/ctx`` (``make test-ctx``) runs the context
store and rotation together, joined by their broadcast and dispatch as in
the top level. Expected beats and root records come from the model's
``broadcast``, ``slot_desc`` and ``rotate`` functions, and the bundle rules of
``doc/rotation.rst`` are checked by the testbench itself.

============  ====================================================================
test          content
============  ====================================================================
sizes         every stream count from 1 to 8, vectors offered at once, bundle sizes
              exact, 8x8 latency and bundle interval measured
ring          70 contexts with done pulses held, the ring full for 200 cycles,
              then a second lap with rejected jobs between
random        400 jobs, a quarter rejected, 1 to 64 vectors, full-scale samples,
              random stalls on every handshake and random done delays, done
              pulses of rejected jobs allowed before their contexts
gather        vectors of up to four streams trickle in while the tree is ready for
              3 cycles in 150, so bundles gather members
trickle       vectors trickle in while the tree is always ready, so bundles leave
              part-filled
early         rejected jobs whose done pulses all come before their contexts,
              between accepted jobs
short         300 jobs of one or two vectors, interval between loads measured
reset         reset in mid-traffic four times, new traffic from the first cycle
              after reset
prior_*       the same kinds of traffic with a priori LLRs: every stream count
              and bundle size (``prior_sizes``), prior and plain jobs in turn at
              full rate (``prior_switch``), random stalls with the conversion
              factor's corners, f = 0 and saturated weights (``prior_mix``),
              gathered bundles (``prior_gather``) and reset (``prior_reset``);
              the converted priors and raw LLRs of every root are compared with
              the model's ``prior_levels`` and ``bundle_la``
tail_switch   a 17-vector job of one stream, then a job of two streams, at
              full rate with the bundle timing of sizes; run alone by
              ``make test-ctx-tail``
============  ====================================================================

Every test checks each broadcast beat, the slot of every load against the
slots still held, the dispatch order and ring index, and every root record
and sideband bit for bit. Contexts carry random fraction nibbles in every
field, unused columns included, and random report options. The first root
record of a job must come at least three cycles after its load's last beat,
the distance the level engines need to settle the slot. A part-filled bundle fails the test unless the
tree was ready with no vector offered after its last member was popped, and
popped vectors fail it if they wait more than 12 cycles while the tree is
ready and no vector follows. Where vectors are always offered and the tree
is always ready, each root record must follow the one before by the
bundle's row count (two cycles for one row), also across a job change when
the next job was loaded in time. On seeds 1 to 40 every test passes in
about 2 s a seed, except prior_mix on seeds 19, 22 and 29, whose random
jobs miss one exponent of the prior factor each.
