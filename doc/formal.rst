Formal proofs
=============

Four units carry proofs of the properties that random simulation reaches
least often: ordering, single ownership of a resource, nothing lost or
duplicated, and progress within a stated number of cycles. Each proof runs in
SymbiYosys on a harness in ``dv/formal/`` that instantiates the unit unchanged,
drives its inputs from one free stimulus word and turns that word into legal
traffic by construction, so the only assumption is that reset is held in the
first cycle. A free choice that must stay fixed for a run (a watched entry, a
job pattern) is sampled from the stimulus while reset is held.

Yosys reads SystemVerilog through ``read_slang``, which accepts immediate
assertions and a clocked assertion of one expression only. Where a unit keeps
concurrent assertions with implication outside ``ifndef SYNTHESIS``
(``hx_cfg``, ``hx_front_rawbuf``, ``hx_out``), the unit is read with
``--ignore-assertions`` and the harness is read on its own, so the harness sees
only the unit's ports and the unit's own assertions are left to simulation. ``hx_ctx`` guards its assertions, so it is read
together with its harness, which then also refers to the store's pointers.
The induction tasks of ``hx_front_rawbuf`` read the buffer inside a probe
wrapper (``hx_front_rawbuf_probe.sv``) that brings its pointers, side file and
output FIFO out as ports, so their harness states invariants on that state and
restates the buffer's own assertions.

Every harness also holds the same properties as concurrent SVA under
``ifndef FORMAL``, without the strengthening invariants of the induction
proofs. ``dv/formal/hx_fv_tb.sv`` runs each harness for 20,000 cycles of
random stimulus, with one reset in mid-traffic, at the units' full sizes,
in the simulator in four states and in Verilator with ``--assert``.
``make formal`` includes the simulator runs, so every property is checked
as concurrent SVA in CI as well as proved.

Running
-------

``dv/formal/formal.mk`` provides these targets to the top Makefile:

============  ==============================================================
Target        Action
============  ==============================================================
formal        every task of every ``.sby`` file, failing on any result but
              PASS, an undecided task or one past its 600 s timeout
              included, then ``formal-sim-4state``
formal-<u>    one unit, for example ``make formal-hx_out``
formal-sim    the four harnesses in Verilator with their SVA
formal-sim-   the four harnesses in the simulator with their SVA, failing
4state        on a failed assertion (``tools/tools.mk``)
============  ==============================================================

Logs go to ``build/formal/<file>.log`` and the work folders beside them.
``make -j2 formal`` runs two files at once. ``formal-sim`` took 20 seconds
with ``-j2``.

Results
-------

Run times are wall-clock from one ``make -j4 formal`` on commit c6dd29b,
on an 8-core machine shared with layouts and builds. The two ``induct`` rows
were timed alone on one core of a loaded machine, on commit 65ca163. The tasks of one file
run in parallel, so the times include waiting for a core. The proof of
``hx_out`` runs k-induction and PDR side by side and ends when the first
engine passes, which was k-induction.

======================  ======  ===============  =========  =====  ======
File                    Task    Engine           Depth      Time   Result
======================  ======  ===============  =========  =====  ======
hx_fifo                 prove   abc pdr          unbounded  9 s    PASS
hx_cfg                  prove   abc pdr          unbounded  67 s   PASS
hx_front_rawbuf         prove   abc pdr          unbounded  16 s   PASS
hx_front_rawbuf_order   bmc     abc bmc3         16         59 s   PASS
hx_front_rawbuf         induct  smtbmc bitwuzla  k = 1      43 s   PASS
hx_front_rawbuf_order   induct  smtbmc bitwuzla  k = 1      33 s   PASS
hx_out                  prove   smtbmc yices     k = 3      4 s    PASS
hx_ctx                  ring    smtbmc yices     k = 4      5 s    PASS
hx_ctx                  slot    smtbmc yices     k = 4      25 s   PASS
hx_ctx                  bmc     abc bmc3         64         42 s   PASS
======================  ======  ===============  =========  =====  ======

Every file but ``hx_front_rawbuf_order`` also has a cover task (smtbmc, 8 s to
86 s) whose cover points reach a full FIFO, a refused commit, a watched item
read after the buffer has wrapped, a blocked write, a status beat after three
packets and a dispatch in the cycle of a rejected job's done pulse. A proof
therefore does not pass on an empty set of traces.

``hx_fifo.sby`` proves the shared FIFO wrapper (depth 3) returns every word
once and in order. It has no simulator run of its own, because every unit
harness of the raw vector buffer, the output formatter and the context store
runs the FIFO inside its unit.

Configuration sets
------------------

``hx_cfg`` is proved at full size (eight sets, 8-bit reference counts). The
harness keeps its own count per set from the take pulses and the done pulses
with ``holds_ref``. It releases only sets it holds and keeps at most 255 jobs in
flight per set.

- A commit is refused exactly when the set it names has a nonzero count or
  is taken by a header in the same cycle.
- ``locked`` of every set equals "own count nonzero", so the unit's count
  never underflows or wraps.
- A set whose commit is refused is unchanged in the next cycle.
- A set changes only in the cycle after an accepted commit to it.

Not covered: the value an accepted commit writes (the staging word) and the
read-back path.

Raw vector buffer
-----------------

``hx_front_rawbuf`` is proved behind its four-item output FIFO in two sizes,
with ``RawDepth`` = 8 (two banks of four entries) in ``hx_front_rawbuf.sby``
and with ``RawDepth`` = 4 in ``hx_front_rawbuf_order.sby``. ``formal.mk``
writes copies of ``hx_pkg.sv`` with only that value changed into
``build/formal/raw8/`` and ``build/formal/raw4/``. A bank conflict needs the
output FIFO full and two entries in the macros, so four entries are too few
to reach the blocked-write case.

The harness writes items as the front end does: a vector entry, and for an
item with priors, chosen freely, up to three prior entries, the last one
marked, with the item's prior flag on every entry. One item is picked freely
at its vector entry and followed to its read. These are the properties:

1. No item is read unless a complete one is stored, and at most
   ``RawDepth`` + 4 complete items are held.
2. A stored item is offered on ``rd_valid`` within three cycles whenever
   ``rd_valid`` is low, whatever the writer does, so the read always wins a
   bank conflict. With items of one entry the bound is two cycles.
3. A write that is held off while the buffer cannot be full proceeds in the
   next cycle, and with the reader ready ``wr_ready`` is never low for more
   than two cycles in a row.
4. The picked item leaves as the read of the same number, whole: its tag,
   ``job_end`` and prior flag, the first and middle bit of its vector word
   and of each prior word it holds, and zero in those bits of every prior
   word it does not hold.
5. An item offered and not taken is offered again, unchanged, in the next
   cycle.

The two induct tasks prove all five properties unbounded with items of up to
four entries, at both sizes. The times below are wall-clock for each task
run alone with ``sby`` on one core of a loaded machine, on commit e12185a.

=====================  ======  =======  ==========  ===============  =========  =====
File                   Task    Entries  Properties  Engine           Depth      Time
=====================  ======  =======  ==========  ===============  =========  =====
hx_front_rawbuf        induct  1 to 4   1 to 5      smtbmc bitwuzla  k = 1      43 s
hx_front_rawbuf_order  induct  1 to 4   1 to 5      smtbmc bitwuzla  k = 1      33 s
hx_front_rawbuf        prove   1        1 to 3      abc pdr          unbounded  33 s
hx_front_rawbuf_order  bmc     1 to 4   1 to 4      abc bmc3         16         93 s
hx_front_rawbuf        cover   1 to 4   covers      smtbmc yices     24         21 s
=====================  ======  =======  ==========  ===============  =========  =====

The induct tasks read the buffer through ``dv/formal/hx_front_rawbuf_probe.sv``.
This wrapper instantiates the buffer unchanged and brings out, through
hierarchical references, its pointers, read registers, stored side words and
bank words by entry address, item assembly registers and output FIFO. The
wrapper is read together with the buffer under ``--ignore-assertions``, and
the harness is read on its own as in the other tasks. The probe's outputs
appear only in assertions, so a wrong probe can fail the proof but never
pass it.

The harness walks the entries held, from the read in flight through the
stored entries to the write pointer. Each entry is given its place in its
item, starting from the assembly count, and its item number, starting from
the harness's read count plus the output FIFO's count. The invariants are
asserted in the cycle they describe, and with them every assertion is
inductive in one step:

- The pointers differ by at most ``RawDepth``, a read in flight came from
  the other bank, and the output FIFO's count plus the read in flight is at
  most four.
- Every entry fits its item. The fourth entry ends it, an entry without the
  prior flag is a whole item, and every later entry carries the flag. The
  walk ends at the writer's place and item count, so the item ends held
  match the harness's count of complete items.
- Every entry of the watched item, in flight, stored or assembled, carries
  the watched bits, its last entry carries the watched tag, ``job_end`` and
  length, and a watched item in the output FIFO is whole.
- The first item end held is at most one plus the output count plus the
  read in flight away from its push. While the output FIFO is empty, the
  read wait so far plus that distance stays below three. Without an item end
  held, at most one entry, or the output count plus the read in flight, is
  stored.
- A write wait leaves the buffer not full or the read free to issue. Two
  cycles of write wait, or a blocked write, leave the buffer not full with
  the read pointer on the other bank.

The induct tasks also restate the buffer's own assertions, which the other
tasks leave to simulation: the level in range, no write when full, one
access per bank, room in the output FIFO for a push, at most four entries an
item, and the prior flag on every entry after the first. Property 5 is the
buffer's held-item assertion.

The induct tasks run on Bitwuzla. Yices proves the four-entry task in 25 s,
but did not finish the induction step of the eight-entry one in ten minutes.
Without the invariants, pdr did not converge in ten minutes with items of up
to four entries, because it has to count the item ends held in the side
file. The prove task keeps items of one entry and the tighter read bound.

A copy of the buffer that inverts ``job_end`` of a four-entry item pushed
while three items wait in the output FIFO passes the bmc task and fails both
induct tasks. A 24-cycle bounded run at ``RawDepth`` = 4 fails it in step
16, one past the bmc task's depth.

Not covered:

- Property 3 holds a blocked write to the next cycle only while so few items
  are stored that the buffer cannot be full (four times the items held plus
  three below ``RawDepth``, so one item at ``RawDepth`` = 8 and none at 4).
  That is weaker than the entry count that the simulation keeps.
- Two bits of each word are compared. The buffer never looks at the data and
  routes every bit of a word alike, which we read from the RTL and did not
  prove.
- The tag and ``job_end`` of the entries before an item's last are not
  compared, because the buffer takes the item's fields from its last entry.
- The proofs hold at 4 and 8 entries. No proof is made at the shipped 512.

The cover task runs with items of up to four entries and reaches a watched
four-entry item read after the buffer has wrapped, a prior item cut at its
vector entry, a blocked write, a write held two cycles and a stored item
waiting two cycles.

In simulation, at ``RawDepth`` = 512, every entry carries its item number
and its place in the item, and every read is compared with the item's length
and prior flag as written. The reader stops for the first quarter of every
4,096 cycles there, so the buffer fills (518 entries held at the peak of the
20,000-cycle run, 6,353 items read, 403 of them of four entries) and writes
meet a full buffer.

Output formatter
----------------

``hx_out`` is proved with a vector FIFO of two entries (``-G VecDepth=2``),
and the simulation uses the default of four. Jobs follow a pattern of four
delivered counts from 0 to 3, chosen freely, which repeats. Vectors carry
their job's tag and index and ``job_end`` on the last, packets are 1 to 80
LLRs long, and every record and vector is held until taken. A job's record is
offered before any vector of the next job, as the front end pushes it at the
job's TLAST.

A second pattern of four bits, also chosen freely, says which jobs take a
report, and their records carry the option with an accepted status. The
report source behaves as the quality unit's report queue. It offers the
reports of the report jobs in job order with free contents, holds each until
it is popped, passes over jobs without a report and runs at most two jobs
ahead of the end-of-job records, so a report can wait at the head long before
its job's status is due or arrive long after.

- Every status beat carries the next job's tag, follows exactly the job's
  delivered number of packets and closes no packet early (unbounded).
- Every vector packet belongs to the oldest open job, has the next index,
  and no job gets more packets than it delivered (unbounded).
- The beat accepted after the status beat of a report job is its report
  beat, and no other beat is a report beat (unbounded).
- A report is popped only in the cycle its job's status beat is accepted,
  and the report beat carries that report's SNR and EVM bytes, the job's tag
  and the report flag, with tlast and all of tkeep set (unbounded).
- ``done_o.valid`` pulses exactly for accepted status beats, with the job's
  record, ``report_evt_o`` exactly for accepted report beats and
  ``vec_evt_o`` exactly for the last beats of vector packets (unbounded).
- While tvalid is high and tready low, the beat is held with tdata, tlast,
  tkeep and tuser unchanged (unbounded).

Not covered: that every record is eventually sent (no liveness bound), the
LLR bytes and tkeep of vector beats, and counts above three.

Context store
-------------

``hx_ctx`` is proved at full size (64 contexts, 64 queue entries, eight
slots) with ``hx_sram_sp`` replaced by ``dv/formal/hx_sram_sp_cut.sv``, whose
read data is free. The payload of contexts and broadcasts is therefore not
checked by the proofs, and neither is the dispatch tag, which comes from the
SRAM. One ring entry, chosen freely, is watched from the acceptance of the
context written to it until that job's done pulse. The harness numbers jobs
in context order and sends done pulses in that order. A rejected job may
finish before its context arrives (at most 63 such jobs), and an accepted
job only after its dispatch was taken.

- The watched entry is never written while its job holds it, except for
  its own fraction word (word 14), which the store writes once from its
  holding register after taking the context and before taking the next
  accepted one.
- No broadcast beat is sent to a slot that a loaded, unfinished job holds.
- The n-th dispatch carries the n-th accepted context's ring index and the
  slot that context was loaded into, no earlier than the cycle of the load's
  last beat.
- No more than eight loads are open, and the dispatch FIFO neither overflows
  nor underflows.

The first property (task ``ring``) and the other three (task ``slot``) are
proved by k-induction with depth 4. The harness adds strengthening invariants
for them that tie its counters to the store's pointers, the slot busy bits,
the loader step and the dispatch FIFO entries. These two tasks run on
accepted jobs only, because with rejected jobs in the queue the invariants
would also need the number of accepted entries between head and tail. In the
``ring`` task an accepted job may also finish before its dispatch, which only
widens the traffic. The ``bmc`` task checks the last three properties with
rejected jobs and early done pulses for 64 cycles. That holds about four
context writes and two loads, so it does not reach slot reuse: a copy of the
store that starts a load on a busy slot passes it and fails the ``slot`` task.

The simulation run fills the ring to 64 entries and reuses every slot with
rejected jobs mixed in. It checks all four properties, the dispatch tag,
that the queue records each job's kind as sent, and that the watched entry's
fraction word is written before the next accepted context is taken. The
proofs leave that last point to simulation, because the bound comes from the
loader's read schedule and the writer's pace, which the induction does not
track.
