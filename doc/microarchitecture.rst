Microarchitecture
=================

Tornio-CE is built from ten units that exchange tagged transfers on internal
streams. tce_pkg defines every payload, and tce_top connects the units by
name. This page gives the rules that hold between units: who owns each piece
of state, how a context is loaded, used and released, how ring slots move, how
the streams are ordered, and the number formats that every datapath shares.
The units' own arithmetic is given in their design pages under doc/design/.

Streams
-------

Every internal stream uses valid and ready, with the payload held stable while
valid is high and ready is low, unless the table says that it cannot stall.
There are two exceptions. A stalled transfer that belongs to a context (its
payload has a ctx field, and an estimation read belongs to the context of its
pass) may be dropped in the cycle of that context's ctx_flush pulse or in the
cycle after it. tce_job withdraws its descriptor and pilot fetch requests
during a soft reset. Every other stalled transfer, such as an equalizer read,
a ring response or a DMA client transfer, stays until it is taken. The
top-level testbench binds tce_stream_check to each stream to check this.
A stream that cannot stall has a valid signal only, and its consumer accepts a
transfer in every cycle.

.. list-table::
   :header-rows: 1

   * - Stream
     - From
     - To
     - Payload
     - Stalls
   * - ring write
     - tce_ingress
     - tce_ring
     - ring_wr_t
     - never
   * - measurement beats
     - tce_ingress
     - tce_ls
     - meas_beat_t
     - never
   * - measurement estimates
     - tce_ls
     - tce_stats
     - meas_est_t
     - never
   * - symbol events
     - tce_ingress
     - tce_job, tce_ls, tce_stats, tce_eq, tce_ras
     - sym_event_t
     - never
   * - estimation reads
     - tce_ls
     - tce_ring
     - ring_rd_req_t, ring_rd_rsp_t
     - yes
   * - equalizer reads
     - tce_eq
     - tce_ring
     - ring_rd_req_t, ring_rd_rsp_t
     - yes
   * - LS estimates
     - tce_ls
     - tce_finterp
     - ls_est_t
     - yes
   * - pilot REs
     - tce_ls
     - tce_stats
     - stats_re_t
     - yes
   * - channel estimates
     - tce_finterp, tce_fsmooth (through the estimate merge)
     - tce_stats
     - chan_pair_t, one or two estimates of a stream a transfer
     - yes
   * - segment records
     - tce_stats
     - tce_solve
     - seg_rec_t
     - yes
   * - weight records
     - tce_solve
     - tce_eq
     - wt_rec_t
     - yes
   * - record events
     - each unit
     - tce_ras
     - rec_event_t
     - yes
   * - abort requests
     - tce_ingress, tce_ls
     - tce_job
     - abort_req_t
     - never
   * - pilot completions
     - tce_ls
     - tce_job
     - pilot_done_t
     - never

The ring read ports return responses in request order. A requester may keep
several reads in flight, and it must hold rd_rsp_ready high for every response
it has room for. Records are the only stream that several units feed, and
tce_ras serves its inputs in fixed priority by source index, so a unit that
cannot stall keeps its own record FIFO.

Contexts
--------

tce_job owns the two job contexts and publishes them as ctx_cfg. Every unit
reads the fields it needs directly from ctx_cfg, and every transfer carries
the context index, so no unit keeps slot state of its own beyond the life of
a context.

A context moves through these states:

1. Free. ctx_cfg.valid is low.
2. Loading. The descriptor has been validated, ctx_cfg.valid is high, and
   the pilot sequences are being fetched. The epoch has been incremented.
3. Loaded. ctx_cfg.loaded is high once every accepted user has its first
   pilot symbol's sequence on chip, or has been aborted for a fetch error.
   At each slot_tick, tce_ingress binds the new timer slot to the loaded
   context with that slot number, and keeps the binding for the whole slot.
   A context that is not bound at its slot's tick has missed its slot:
   tce_job releases it when the symbol event with slot_end of that slot
   number goes by (has_job low) and writes a REC_JOB_LATE record.
4. Ended. tce_ingress has sent the slot's last symbol event (slot_end set).
   tce_job sets ctx_cfg.slot_ended.
5. Released. The context returns to free when it has ended or been flushed
   and every unit's busy bit for it has been low for two consecutive cycles.

Each unit drives busy[c] high while it holds a transfer, a buffered sample,
a partial result or an outstanding request of context c. A unit raises
busy[c] no later than the cycle after it accepts a transfer of context c, and
a sender keeps its own busy[c] high until the cycle after the transfer has
completed, so there is no gap between units. Busy is a level, never a pulse.

A flush is a one-cycle pulse on ctx_flush[c] from tce_job. tce_job flushes on
a software slot abort, on a flush request from the watchdog, on a ring that
has no free slot (the oldest loaded context), and on a soft reset. On the
pulse, every unit drops the transfers and state of context c within 64 cycles
and lowers busy[c]. It sends no further transfer of context c and never
releases a ring slot of context c, because tce_ingress frees every ring slot
of the context itself. tce_eq closes the context's open output packets as
described in doc/interface.rst.

The samples that a flush removes are counted in REC_COUNT_FLUSHED by the two
units that hold them, each from its own state. tce_ingress counts every data
symbol of the flushed slot whose symbol event it had not sent when the flush
arrived, the symbol in progress and those still to come included: one event
per owner with the owner's whole allocation in those symbols, sent while the
context is still valid. tce_eq counts the data symbols whose events it had
received and not finished: for each symbol and owner, the received REs that
the owner owns and that no output lane was sent for. The owner of an RE is
defined in doc/interface.rst (Sample accounting). Its REs form one run of
PRBs at the end of its range, and every RE of a segment has the same owner,
which is one of the segment's users.

The epoch in ctx_cfg counts context loads. tce_job puts it in each pilot
fetch tag, and tce_ls discards a pilot response whose epoch differs from the
context's current epoch, sets no ready bit for it and writes nothing. A
context is also not released while one of its pilot reads is outstanding,
because tce_job keeps its busy bit high until every requested fetch has
completed.

Records never hold a context. A record carries its own slot, user and symbol,
and tce_ras keeps it queued until it is written, whatever happens to the
context.

Users and aborts
----------------

user_abort[c][u] is set by tce_job for the rest of the context's life when a
user is aborted: by software, by an abort request from tce_ingress (pilot late
or a faulty pilot symbol), or by tce_ls (pilot fetch error or an uncorrectable
pilot RE). An aborted user's layers stay in the estimation and weights of the
users that share its PRBs wherever its pilot data is on chip. Only its outputs
are dropped, by tce_eq, and counted in count records. Where its pilot data is
missing, its layers reach tce_solve with a zero mean channel and layer_fault
set, tce_eq sets TUSER bit 59 on the lanes of those segments, and tce_ls
writes REC_SHARED_FLAGGED for the users that share its PRBs.

pilot_ready[c][p][u] is set when tce_ls reports that user u's sequence for
pilot symbol index p of context c has arrived without error. tce_ingress
checks it at the first beat of each pilot symbol.

Ring slots
----------

tce_ingress owns the free list of ring slots. It allocates one slot at the
first beat of each symbol that will be stored, which is every symbol of a
loaded context that starts in order. A slot is released by its last reader:
tce_ls with rslot_release after the estimation pass of a pilot symbol, and
tce_eq after the last read of a data symbol. A symbol that is stored but
never read, such as a data symbol of a flushed context, is released by
tce_ingress at the flush. Release signals are one-hot pulses, one bit for each
ring slot.

A reader may read a symbol only after its symbol event, so every write of the
symbol has been accepted by tce_ring before the read. tce_ring makes a read
that follows an accepted write of the same address return the written data.

Symbol events
-------------

tce_ingress sends exactly one symbol event for each of the 14 symbols of every
slot that it sees, in symbol order, including symbols that are missing and
slots that have no job. An event is sent when its symbol ends, or when the
symbol is found to be missing. The event of symbol 13, or the last event of a
slot that ends early, carries slot_end. has_job is low for a slot with no
loaded context, and the other units ignore such events apart from tce_ras.
in_ring is high when the symbol occupies a ring slot (rslot), which is the
case for OK, SHORT and LONG symbols of a loaded context. For a SHORT symbol,
beats counts the beats that arrived, and only the subcarriers whose beats of
every antenna group arrived are equalized. A LONG symbol keeps its expected
beats and drops the rest.

Segments
--------

tce_job builds a segment table per context when it validates the job. A
segment is at most two PRBs of one carrier bundle (PRBs 2i and 2i+1), and a
new segment starts wherever the set of (user, port) pairs on the PRB changes.
PRBs without an accepted user belong to no segment. Users that share a PRB
can have different PRB ranges when they are on different comb groups, so
the two PRBs of a bundle carry different layer sets exactly where some
user's range starts on an odd PRB or ends after an even one. Each user has
one start and one end, so the 16 users add at most 32 segments to the 137
bundles of 273 PRBs, which makes 169.
Segments are numbered in ascending PRB order from zero, and ctx_cfg.num_seg
gives their count. A read request on a segment table port returns the entry
in the next cycle.

The layer entries of a segment hold its (user, port) pairs from entry 0 up,
in ascending order of the key (comb offset, effective shift s_p), where
s_p = (cshift_p + 4 cover_p) mod 8 as under Pilot codes. Validation makes the
key unique within a segment, because ports of one comb offset are orthogonal
and users on different comb offsets of a PRB never share one. The order
therefore does not depend on the order of the users in the descriptor, and a
swap of two users' entries gives bit-identical output. Unused entries follow
and are zero.

Estimation passes run one pilot symbol at a time in arrival order. Within a
pass, ls_est, stats_re and chan_est each run in increasing subcarrier order,
so segments complete in order, and tce_stats sends one segment record per
segment and pilot symbol in segment order, with last set on the final segment
of the pass. tce_solve keeps that order. tce_eq equalizes data symbols in
order of context, symbol and segment.

Pilot codes
-----------

Pilot index k counts the user's pilot REs from zero at the lowest subcarrier
of its allocation, where a pilot RE is a subcarrier sc of the allocation with
sc mod D equal to the comb offset. Port p of the user has the effective shift
s_p = (cshift_p + 4 cover_p) mod 8, and its code at pilot index k is
W[(s_p k) mod 8], where W[m] is the cplx16 value round(32767 exp(j pi m / 4)).
The full pilot value of port p at pilot index k is the host's sequence value
p[k] times W[(s_p k) mod 8], rounded by the team rule. The ports of a comb
group are orthogonal over every block of four consecutive pilots when their
shifts differ pairwise by 2, 4 or 6 modulo 8. A comb group is every port, of
one or several users, on the same PRBs and comb offset.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - input samples, pilot values, LS and channel estimates
     - cplx16, signed Q1.15 per component
   * - timing phase and phase step
     - signed 16-bit fraction of a turn (2^16 is one turn)
   * - block floating point values
     - signed or unsigned 16-bit mantissa with a signed 7-bit exponent, value
       mantissa x 2^exponent
   * - equalized output symbols
     - cplx16, signed Q3.13 (unit-power constellation)

Every rounding in the design uses the same rule. To drop n fraction bits of a
signed value, add 2^(n-1) and shift right arithmetically by n. The result is
then saturated to the target width, and a saturation raises the unit's
sat_event for that cycle. Products of two Q1.15 values are Q2.30 and return
to Q1.15 by this rule with n = 15. The design contains no divide operator.
Division by a small integer uses a constant reciprocal table, and other
reciprocals use a seed table and Newton steps, each defined in the unit's
design page by its formula.

Counters and saturation
-----------------------

Arithmetic saturation and corrected ECC errors go to counters in tce_ras,
never to records. Each unit has one sat_event output, high in a cycle in which
at least one of its results saturated.
