tce_ras
=======

tce_ras holds the record queue, the event counters and the deadline
watchdog. Units report faults and lost samples as record events. tce_ras
coalesces them into records, keeps the records on chip in detection order and
writes them to the record ring in host memory through the DMA_WR_RECORD
client of tce_dma. The record ring itself is described in doc/interface.rst.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Function
   * - ctrl
     - in
     - tce_ctrl_t
     - deadline, rec_base, rec_size and rec_rd_ptr are used
   * - stat
     - out
     - tce_stat_t
     - write pointer, counters, interrupt pulses
   * - ctx_cfg
     - in
     - ctx_cfg_t per context
     - valid and slot are used
   * - ctx_flush
     - in
     - NUM_CTX
     - disarms the watchdog of a context
   * - sym_event_valid, sym_event
     - in
     - 1, sym_event_t
     - arms the watchdog at slot_end
   * - rec_valid, rec_ready, rec_event
     - in, out, in
     - per source, rec_event_t
     - record events
   * - sat_event
     - in
     - NUM_SAT_SRC
     - saturation flags
   * - ecc_corr_inc, ecc_uncorr_inc
     - in
     - 4 each
     - ECC counts of the cycle
   * - idle_inc, drop_inc
     - in
     - 3 each
     - idle and dropped sample counts of the cycle
   * - ingress_rec_lost
     - in
     - 1
     - pulse for a record job that tce_ingress could neither queue nor merge
   * - dma_error_event
     - in
     - 1
     - one pulse per DMA burst failed for good
   * - ring_full
     - in
     - 1
     - pulse from tce_ingress
   * - flush_req_valid, flush_req_ctx
     - out
     - 1, ctx_t
     - deadline flush request pulse
   * - flush_oldest
     - out
     - 1
     - flush request pulse for the oldest context
   * - wr_req, wr_data, wr_rsp channels
     - out, out, in
     - dma_req_t, dma_wr_data_t, dma_wr_rsp_t
     - DMA_WR_RECORD client

Record events
-------------

tce_ras accepts one record event a cycle while no accepted event waits for
room (below). The internal sources come first,
because a flush is the most serious event and both are rare,
the deadline records (context 0 first) and then the ring-full record. The rec_event ports follow
in source index order (job, ingress, LS, solver, equalizer, bank loader, report writer). rec_ready is high for the
highest-priority valid source, so a source is never refused when it is the
first valid one. The cycle stamp of an event is the value of a free-running
32-bit cycle counter in the cycle it is accepted. The counter is cleared by
reset and wraps.

An accepted event is matched against the queue in the next cycle. Its key
is code, slot and all_users, plus user when all_users is low. An entry
matches when its key is equal and it has not been sent yet. When a failed
write has left two unsent entries with the same key, the older one takes the
event. The event's
increment is the event's count for a record that carries samples, which is a
count code (0x40 and above) or REC_SYM_LONG, and 1 for every other fault
code. On a match, the increment is added to the entry's count, saturating at
all ones, the entry's sym becomes the lower of its sym and the event's, and
nothing else of the entry changes. The lower symbol is kept because
tce_ingress and tce_eq count the symbols of one owner after a flush and can
send their events in either order. Otherwise a new entry is
appended at the tail with count equal to the increment, the event's cycle
stamp, slot, sym, code and all_users, and user forced to zero when all_users
is set. When the queue already holds 32 entries and nothing matches, a fault
event is lost: cnt_rec_lost is increased and irq_rec_lost pulses. An event
that carries samples is not lost. It stays in the accepted stage and is
matched again in every cycle until an entry leaves the queue, and meanwhile
rec_ready is low for every source and no internal event is taken. The wait
ends with the next good write response, so it lasts as long as the record
ring is full or the write channel holds the batch in flight.

An entry is sent when the write request that carries it is accepted by
tce_dma. An event matched in that same cycle is still added to it.

Record writes
-------------

The queue holds 32 entries in detection order. A write takes a batch of the
oldest unsent entries and writes them as consecutive ring entries with one
request of k beats, where

.. code-block:: text

   occupied = (wr_ptr - rec_rd_ptr) mod 2^16
   free     = rec_size - occupied, or 0 when occupied >= rec_size
   to_end   = rec_size - (wr_ptr mod rec_size)
   k        = min(unsent, 32, free, to_end)

at the address rec_base + 16 (wr_ptr mod rec_size), with tag zero. rec_size
must be a power of two, so the modulo is a mask. The address is registered
two cycles before the request is raised, so rec_base is sampled then. No
write starts while k is zero, which covers a full ring and rec_size of zero.
Only one batch is in flight at a time.

Beat i of the batch is the record_t of entry i with seq_num equal to the
number of records written before it (a 32-bit count since reset) and
ctx_flags and reserved zero. When the write response is good, the entries
leave the queue, wr_ptr (stat.rec_wr_ptr) and the sequence count advance by
k, and irq_record pulses. When the response has error set, the entries stay
queued, become unsent again (so they can coalesce again) and are written
again after a hold-off of 256 cycles. The failed write is counted once by the
DMA's error_event and not again here.

irq_rec_full pulses when the writer finds the ring full (free is zero, with
unsent entries waiting and rec_size not zero) and the previous time it looked
the ring had room, or it has not looked since reset.

Record timing
-------------

A record that finds the writer idle is offered to tce_dma six cycles after
its event is accepted, and its AW follows about k cycles later, because the
DMA buffers a whole burst first. When a batch is already in flight, the new
record waits for that batch's write response. With a write response latency
of at most L cycles and W beats taken at one a cycle, the write request of a
record is accepted within 2 L + 200 cycles of its event. With L up to 800
cycles this meets the 2,000-cycle requirement. The bound assumes that the ring
has room, that no record write fails, that no hold-off is running and that the
queue does not fill. Four report bursts that are already issued can delay
the record's W beats by up to 64 cycles, which is inside the 200.

The queue drains at most 32 records per write response latency, so a
sustained event rate above 32 / (L + 40) records a cycle overflows it. With
coalescing this rate is far above what the units produce.

Counters
--------

Every counter is 32 bits, cleared by reset and saturating at all ones. Each
counts in the cycle after its input.

.. list-table::
   :header-rows: 1

   * - Counter
     - Increment each cycle
   * - cnt_ecc_corr
     - ecc_corr_inc
   * - cnt_ecc_uncorr
     - ecc_uncorr_inc
   * - cnt_saturate
     - number of bits set in sat_event
   * - cnt_dropped
     - drop_inc
   * - cnt_idle
     - idle_inc
   * - cnt_rec_lost
     - 1 for each lost fault record, each deadline record overwritten before it
       was taken, and each ingress_rec_lost pulse
   * - cnt_dma_err
     - 1 for each dma_error_event pulse

irq_dma_error pulses with each counted dma_error_event. Every irq field of
stat is a one-cycle pulse.

Watchdog
--------

Each context has a timer. A symbol event with has_job and slot_end arms the
timer of its context, clears its count and keeps the event's slot and
symbol. While armed the count increases by one each cycle. The timer is
disarmed when ctx_cfg.valid of its context is low or ctx_flush of its context
is pulsed. When an armed count has reached ctrl.deadline while the context
is valid and not being flushed, the watchdog fires. flush_req_valid is then
high for one cycle with flush_req_ctx set to the context, the timer is
disarmed, and a REC_DEADLINE event is raised (slot and symbol of the arming
event, all_users set, count 1). flush_req_valid is high ctrl.deadline + 2
cycles after the cycle of the symbol event. Only one context fires at a time,
context 0 first, and the other fires two cycles later. Each context has its
own pending deadline event, which is accepted in the cycle in which
flush_req_valid is high unless an event with samples waits for room. The
flush never waits for its record. When a context fires again while its last
deadline event is still pending, that event is lost and counted in
cnt_rec_lost.

A ring_full pulse makes flush_oldest pulse in the next cycle and raises a
REC_RING_FULL event with all_users set and the slot of the oldest valid
context. The oldest context is the valid one, or when both are valid the one
whose ctx_cfg.valid rose first. When neither is valid the slot of context 0 is
used. A ring_full pulse that arrives while the previous ring-full event is
still waiting adds 1 to its count.

Flush and reset
---------------

Records never depend on a context. A flush only disarms the watchdog of that
context, and the queue keeps every record until it is written. rst_n clears
the queue, the counters, the pointers and the timers. rec_ready is low during
reset and in the first cycle after it, so an event offered in the first cycle
after reset is accepted in the second.

Verification
------------

The testbench in dv/unit/ras models the queue, the accepted stage, the
watchdog and the counters from this page and checks every record beat (key, count, cycle stamp and
sequence number), the batch address and size, the flush pulses, the lost
count and the interrupt pulses. It drives all five sources with random valid,
a write client with random ready, latency and error responses, a software
reader that stops for long periods, random ring-full pulses, context flushes
and validity changes, and resets in mid-traffic.

.. list-table::
   :header-rows: 1

   * - Run
     - What it stresses
   * - ras_random
     - all sources, 5% failed writes, software stalls
   * - ras_reset
     - three resets in mid-traffic, an event in the first cycle after each
   * - ras_record_timing
     - write response latency up to 800 cycles, longest wait checked
       below 2,000 cycles (859 measured)
   * - ras_coalesce_timing
     - one key per source, so nearly every event coalesces
   * - ras_overflow
     - a four-entry ring and many keys, so the queue overflows
   * - ras_write_errors
     - 40% of record writes fail
   * - ras_count_wait
     - forty keys at 8 % events a source, and the write request held off for
       3,000 of every 8,000 cycles, so the queue fills while count events
       are due. The samples written in count records must equal the samples
       accepted, and a count event must have waited for room

Counter saturation is not reached in simulation, and it is not tested.
