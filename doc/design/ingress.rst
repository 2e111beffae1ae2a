Ingress
=======

tce_ingress takes the sample stream, cuts it into symbols, checks each symbol
against the slot timer, and hands the good ones to the ring and, for pilot
symbols, to tce_ls. It sends one symbol event for each of the 14 symbols of
every slot, allocates and frees ring slots, aborts users whose pilots are
late or lost, and writes the fault and count records of everything it drops.
s_axis_iq_tready is high whenever rst_n is high, so the unit never stalls its
input and every decision below is made at the rate of one beat a cycle.

The unit is split into these modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - tce_ingress
     - Connections, abort requests and busy bits
   * - tce_ingress_timer
     - Input stage, cycle count since the tick and symbol windows
   * - tce_ingress_users
     - Slot binding at the tick, active and late users, allocation test
   * - tce_ingress_rslots
     - Ring slot bitmap and allocation
   * - tce_ingress_track
     - Symbol tracker, PRB walk, ring writes, measurement beats, counters
   * - tce_ingress_events
     - Event table and emitter
   * - tce_ingress_jobq
     - Record job queue
   * - tce_ingress_rec
     - Record writer

Terms
-----

.. list-table::
   :header-rows: 1

   * - Term
     - Meaning
   * - G
     - antenna groups, 2 for eight antennas and 1 otherwise
   * - lanes
     - samples of a beat, min(4, CFG.num_antennas)
   * - E
     - expected beats of a symbol, 12 x carrier_prb x G of the bound context
   * - beat count t
     - rising edges from the edge that sampled slot_tick to the edge that
       accepted the beat, so a beat taken with the tick has t = 0
   * - window of symbol s
     - (s + 1) x SYMBOL_PERIOD + LATE_MARGIN
   * - bound slot
     - a slot with a context bound to it and not flushed
   * - eligible user
     - a user u of the bound context with users[u].valid set, sym_first <= s
       <= sym_last and user_abort[ctx][u] low

Slot timer
----------

The timer holds the slot number, reset to 255, and the beat count. A
slot_tick adds one to the slot number (modulo 256) and restarts the count. A
write of SLOT_TIMER (ctrl.timer_slot_write) loads ctrl.timer_slot and wins
over a tick in the same cycle, although that tick still ends the slot and
restarts the count.

At a tick the new slot is bound to context c when ctx_cfg[c].valid,
ctx_cfg[c].loaded are set, ctx_cfg[c].slot_ended is clear and
ctx_cfg[c].slot equals the new slot number. Context 0 wins if both match. The
binding keeps its slot number, ctx, epoch, carrier_prb and pilot_mask for the
whole slot, even if the timer is written. A beat taken in the same cycle as
the tick belongs to the new slot. Before the first tick after reset, the unit
is in slot 255 with no job.

Symbols
-------

A beat starts a symbol when no symbol is open (after reset or a TLAST), or
when its slot or symbol field differs from the open symbol. If the open
symbol was still being stored, it ends SHORT at that point. The new symbol is
classified once, at its first beat, in this order:

.. list-table::
   :header-rows: 1

   * - Case
     - Test at the first beat
     - Handling
   * - wrong slot
     - slot field differs from the timer slot, or symbol field above 13
     - every beat dropped, REC_SYM_LATE with the beat's slot and symbol, no
       symbol event
   * - duplicate
     - symbol below the next expected symbol of the slot
     - every beat dropped, no symbol event; REC_SYM_DUP in a bound slot, and
       a pilot symbol counts as lost (below)
   * - in order
     - symbol s at or above the next expected one
     - symbols from the next expected one to s - 1 become missing, and the
       next expected symbol becomes s + 1

An in-order symbol of a bound slot takes the lowest free ring slot. If none
is free it is dropped whole with status FLUSHED (in_ring low) and ring_full
pulses. Otherwise its beats are stored while the following checks pass, with
beat index i counting the stored beats from 0:

.. list-table::
   :header-rows: 1

   * - Check on beat i
     - Result
   * - group field differs from i mod G
     - SHORT with i beats kept, this beat and the rest dropped
   * - beat count t above the window of s
     - LATE, the symbol is dropped whole and its ring slot freed
   * - TLAST with i + 1 = E
     - OK
   * - TLAST with i + 1 < E
     - SHORT with i + 1 beats kept
   * - i + 1 = E without TLAST
     - LONG with E beats kept, the rest counted as extra beats until the
       symbol ends

A stored beat i is written to the ring with sc = i / G and group = i mod G,
and with first set on the first stored beat of the symbol, which gives the
ring's pilot mirror its symbol start.
A symbol still open at a tick ends LATE, because its remaining beats carry
the old slot number, and the rest of its beats are dropped.

A LONG symbol ends at its TLAST, at the first beat of another symbol or at
the tick, whichever comes first. Every beat after the expected count up to
that point is an extra beat, and the beats that arrive after the tick are
dropped. You must
therefore let symbol 13 end before the next tick.

An in-order symbol of a slot without a job is dropped whole. Its result,
NO_JOB, is decided at its first beat. After a flush of the bound context, the
slot is treated as unbound (see Flush), and its in-order symbols resolve as
FLUSHED at their first beat.

Symbol events
-------------

Each slot has its own event table. A symbol's result is written when it is
decided: at its end, at the check that ended it, or at once for a symbol
that found no ring slot. Symbols below the one just started, and every
symbol left at the tick that ends the slot, resolve as MISSING. The emitter
sends the events of a slot in symbol order, one a cycle, as soon as each is
resolved, and sets slot_end on symbol 13.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ctx, slot
     - the binding, or the timer slot at the tick for an unbound slot
   * - has_job
     - the slot is bound and its context was not flushed before the event
       left
   * - sym, status
     - symbol number and result; FLUSHED for every event of a flushed
       context that leaves after the flush
   * - rslot, in_ring
     - in_ring is high for OK, SHORT and LONG of a bound slot
   * - is_pilot, pidx
     - pilot_mask[sym] of the binding and the number of mask bits below sym
   * - beats
     - stored beats for OK, SHORT and LONG, zero otherwise

Ring slots
----------

A free bitmap holds CFG.ring_symbols bits. Allocation takes the lowest free
slot and records the owning context. A slot is freed by a pulse of
rslot_release_ls or rslot_release_eq, by the unit itself when the symbol
ends LATE or is flushed while it is stored, by a ctx_flush of its owner, and
when ctx_cfg.valid of its owner falls, which catches a slot that no reader
released. ring_full pulses in the cycle after an allocation that took the
last free slot, when another symbol of a bound slot can follow (s below 13,
or a loaded context whose slot number follows the current one), and in the
cycle after a symbol found no free slot. Releases of the same cycle are not
counted as free for this decision.

Pilot symbols
-------------

At the first beat of a stored pilot symbol with pilot index p, every eligible
user with pilot_ready[ctx][p][u] low is aborted. abort_req carries the user
mask and REC_PILOT_LATE, and one REC_PILOT_LATE record is written for each
of those users. The stored beats of a pilot symbol are forwarded on
meas_beat in the cycle they are written to the ring, with last set on beat
E - 1.

A pilot symbol that is MISSING, SHORT, LATE, FLUSHED for lack of a ring slot,
or duplicated aborts every eligible user, with one REC_PILOT_LOST record
each and one abort_req for the mask.

Records
-------

Records are formed from a job queue of 32 entries by one writer, at one
record event a cycle at most, lowest user first. Each record has ctx and
slot of its symbol. Fault records have all_users set, user 0 and count 1,
except REC_SYM_LONG, whose count is extra beats x lanes.

.. list-table::
   :header-rows: 1

   * - Cause
     - Records
   * - MISSING, SHORT, LATE of a bound slot
     - REC_SYM_MISSING, REC_SYM_SHORT or REC_SYM_LATE
   * - end of a LONG symbol of a bound slot
     - REC_SYM_LONG with count = extra beats x lanes, from the symbol tracker
   * - the same on a data symbol, or FLUSHED for lack of a ring slot
     - REC_COUNT_SYMBOL for each counted user with a nonzero count
   * - the same on a pilot symbol
     - REC_PILOT_LOST for each eligible user
   * - wrong slot
     - REC_SYM_LATE with the beat's slot and symbol
   * - duplicate in a bound slot
     - REC_SYM_DUP, and REC_PILOT_LOST per eligible user on a pilot symbol
   * - first symbol of a slot without a job
     - REC_NO_JOB with all_users set, once per slot
   * - each symbol of a slot without a job
     - REC_COUNT_NO_JOB with count = received beats x lanes, at its end
   * - pilot late
     - REC_PILOT_LATE for each late user
   * - flush of the context of a slot whose events are not all sent
     - REC_COUNT_FLUSHED for each counted user with a nonzero count

The counted users of a symbol are the owners active in it: users with
users[u].valid set, sym_first <= s <= sym_last, and a nonempty run of owned
PRBs (doc/interface.rst, Sample accounting). The abort bits do not matter.
A user owns the PRBs from own_first = max(prb_start, prb_start + prb_count
of every valid user that precedes it) up to its end, so each RE is counted
once. The count of REC_COUNT_SYMBOL is lost x CFG.num_antennas, where lost
is the number of the user's owned subcarriers that will not be equalized.
With lo = 12 x own_first and hi = 12 x (prb_start + prb_count), lost is
hi - lo for MISSING, LATE and FLUSHED, and
hi - min(max(k, lo), hi) for SHORT, where k = kept beats / G (integer
division) is the number of complete subcarriers.

On ctx_flush[c], the event table of the slot bound to c, if it still has
events to send, gives the mask of the data symbols whose events have not
left (the symbol at the emitter and every later one, pilot symbols
excluded). One flush job carries that mask, and the writer sends
REC_COUNT_FLUSHED for each owner u of the context with count
m x (hi - lo) x CFG.num_antennas, where m counts the mask's symbols in
sym_first to sym_last, and symbol the lowest of them. The context is still
valid then, because the job keeps busy high until it is written. Later
events of the slot are FLUSHED and form no user record, so every RE of those
symbols is counted once whether or not its beats arrive.

User records are formed only while ctx_cfg of the job's context is valid and
has the epoch captured at the binding; otherwise only the fault record is
written.

The queue places the emitter's job first, then the flush jobs of the two
slots and then the tracker's jobs, so the event table knows in the same
cycle whether a flush job was taken. The emitter waits for four free
entries, and a flush job that finds no room is held and offered again in
every cycle until the queue takes it, so neither is ever lost. The tracker
adds up to three jobs a cycle and cannot wait, because the input is never
stalled. Its duplicate and wrong-slot jobs are queued only while more than
eight entries stay free, which keeps the last entries for the jobs that
carry counts or aborts. A tracker job that is not queued is merged into a
queued job that the writer has not taken yet:

.. list-table::
   :header-rows: 1

   * - Kind
     - Key of the queued job
     - Merge
   * - duplicate, wrong slot
     - kind, ctx, epoch, slot and symbol
     - event counts added, the writer sends the fault record once an event
   * - pilot late
     - kind, ctx, epoch, slot and symbol
     - user masks ORed
   * - no job, long symbol
     - kind, ctx, epoch and slot
     - beat counts added (18 bits, saturating), the first-symbol flag ORed,
       the lower symbol kept

A tracker job that finds neither room nor a job of its key is lost, and
rec_lost pulses so that tce_ras counts it in CNT_REC_LOST. That needs 32
queued jobs of other keys, which only a record path blocked for many symbols
or a stream of wrong-slot beats with changing slot fields produces.

Sample counters
---------------

A user is active in a symbol when users[u].valid is set in the bound context
and the symbol lies between sym_first and sym_last. At the tick the unit
copies valid, prb_start, prb_count, sym_first and sym_last of every user of
the new binding, so the test still holds after a flushed context has been
released or loaded again. The mask of active users is taken from the symbol
field of the first beat and held for the rest of the symbol, so the per-beat
test compares the PRB (sc / 12) with the active users only.

idle_inc counts the samples (lanes per beat) of stored beats whose PRB is
outside every active user's allocation.

A symbol of a bound slot that is not stored, or stops being stored, is
walked: its beats keep the PRB walk up to the expected count without being
written. This applies to a LATE symbol from the late beat on, to a SHORT
symbol from a misplaced group field on, to a symbol that found no ring slot,
and to the symbol in progress and every later in-order symbol of a flushed
slot. A walked beat inside an active user's allocation is not counted, since
a count record or the pilot class accounts for it, and one outside is
dropped.

drop_inc counts the samples of every other beat that is not stored: each
beat of a slot without a job, of a duplicate or wrong-slot symbol, the beats
of a LONG symbol after the tick, and the walked beats outside every active
user's allocation. The extra beats of a LONG symbol are not counted there,
because its REC_SYM_LONG record counts them. Both counters are registered one cycle after the beat is
tracked.

Flush
-----

On ctx_flush[c] with c bound to the slot in progress, the slot becomes
unbound for its remaining symbols. A symbol being stored ends FLUSHED, and
it and later in-order symbols of the slot are walked. Their events and every
queued event of c that leaves after the flush have has_job low and status
FLUSHED, and they form no record of their own. The flush job of Records
counts their data symbols. Every ring slot owned by c is freed in the same
cycle. A pending pilot-late abort of c is dropped.

busy[c] is high while the slot in progress is bound to c, while the event
table of a slot bound to c still has events to send, while an abort of c
waits, and while the record job queue is not empty or the record writer is
working (for either context).

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles after the beat is on s_axis_iq
   * - ring_wr and meas_beat valid
     - 2
   * - idle_inc and drop_inc
     - 2
   * - symbol event of the symbol that this beat decides
     - 3, or more while earlier events of the slot wait
   * - tick on slot_tick to the last event of the old slot
     - up to 17
   * - record job to record event
     - 1 for a fault record (one a cycle for a merged job's events), then
       four cycles a user

Reset
-----

Reset clears the timer to slot 255, the binding, both event tables, the
ring bitmap (every slot free), the job queue and the record writer. The ring
contents are untouched, and no event or release is sent for symbols in
flight. Beats are accepted from the first cycle after reset.

Verification
------------

dv/unit/ingress/tb_ingress.sv drives the unit as tce_job, the readers and
tce_ras would, and checks it against a cycle-level model of this page. The
model predicts every ring write, measurement beat and symbol event in order,
the multiset of records and abort requests, and the totals of idle_inc,
drop_inc and ring_full. The testbench runs the default and the layout build
(runs ingress_default0/1 and ingress_layout0/1) with fixed seeds.

.. list-table::
   :header-rows: 1

   * - Phase
     - Stimulus
   * - clean slots
     - every symbol good, at full rate and with gaps in the stream
   * - every fault
     - a third of the symbols missing, duplicated, short by TLAST, short by a
       misplaced group, long, late, with a wrong slot field, or without TLAST
   * - flushes and slots without a job
     - flush of the bound context in mid-symbol, slots with no job loaded
   * - slot timer write
     - SLOT_TIMER written in mid-slot, so the rest of the slot carries the
       new number and the job loaded for the old next slot misses its slot
   * - duplicates with the records held
     - 120 one-beat duplicates of the data symbols below 5, after symbol 5, while
       rec_ready is low, so the record job queue fills and the tracker's
       jobs merge (the phase fails if none merged)
   * - ring exhaustion
     - readers that never release, until symbols find no ring slot, then
       recovery
   * - reset
     - reset in mid-slot and a beat with TLAST in the first cycle after reset

Pilot sequences are missing for one user in eight, per pilot symbol, a user
shares the PRBs of the user before it in one case of four, and records are
back-pressured in 30 % of cycles. After a flush the source stops
for the rest of the slot in half of the cases. The ring slot bitmap is
compared with the model in every cycle. The test fails on any mismatch,
on a ring slot still held after the traffic has drained, on a busy bit still
high in a slot without a job once the records have drained, and when an event
status (other than DUP, which has no event) or a record code of the unit was
never produced.

Known limits
------------

* A symbol still open at a tick ends LATE, even inside its window, because
  the slot field check is made against the new timer slot.
* A tracker job that finds the record job queue full with jobs of other
  keys is lost and only CNT_REC_LOST counts it. For a REC_SYM_LONG record
  its extra beats then go uncounted.
* busy is held for both contexts while any record job is pending.
* A symbol that a tick closes as LATE is not walked after the tick, so its
  remaining beats are all counted in drop_inc, although its count record
  counts the whole allocation.
