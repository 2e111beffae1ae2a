tce_job
=======

tce_job is the control unit of the block. It holds the AXI4-Lite register
file and the doorbell queue, fetches and validates job descriptors, and owns
the two job contexts that every other unit reads through ctx_cfg. It also
fetches the pilot sequences of each loaded job, keeps the per-user abort and
pilot-ready bits, builds the segment table of each context, flushes and
releases contexts, and runs the soft reset.

The unit is split into seven modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - tce_job
     - Contexts, aborts, flushes, release, soft reset, records
   * - tce_job_regs
     - AXI4-Lite slave, registers, doorbell queue, interrupt
   * - tce_job_check
     - Descriptor capture, validation sequence, derived user fields
   * - tce_job_own
     - Checks of a user's own fields and its pilot count
   * - tce_job_pair
     - Pair schedule against the users below, and the layer load
   * - tce_job_seg
     - Segment walk and the two segment table RAMs
   * - tce_job_pilot
     - Pilot fetch requests

Parameters
----------

Besides CFG, tce_job has two parameters that set what this release
supports. tce_top leaves them at their defaults, and you can raise them to
run the checks of a later release, as the unit testbench does.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - IRC_SUPPORT
     - 1
     - RX_MMSE_IRC is accepted (only when CFG.en_irc is also set)
   * - EST_SUPPORT
     - 8'b0001_1111
     - Bit e set accepts est_policy e (EST_ADAPTIVE, EST_LINEAR,
       EST_AVERAGING, EST_DFT and EST_LMMSE). Bit 4 (EST_LMMSE) also needs
       CFG.en_lmmse
   * - LAYER_SUPPORT
     - CFG.num_layers
     - Layers a PRB may carry, the layer limit of validation, taken as the
       smaller of this and CFG.num_layers

Ports
-----

The ports are those of tce_top. The table gives their use in this unit.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - s_axil_req, s_axil_rsp, irq
     - in, out, out
     - Register access and the level interrupt
   * - ctrl, stat
     - out, in
     - Register fields for the other units, and their counters and pulses
   * - desc_req, desc_rsp
     - out, in
     - Descriptor reads on DMA client 0, DESC_BEATS beats, tag zero
   * - pilot_req
     - out
     - Pilot sequence reads on DMA client 1, tag pilot_tag_t
   * - pilot_done
     - in
     - A pilot sequence arrived (or failed) in tce_ls
   * - ctx_cfg, ctx_flush
     - out
     - The two contexts and their one-cycle flush pulses
   * - user_abort, pilot_ready
     - out
     - Per-user abort bits and per-user, per-pilot-index ready bits
   * - unit_busy
     - in
     - Busy levels of every unit, per context
   * - slot_tick
     - in
     - Slot boundary strobe, for the unit's copy of the slot timer
   * - sym_event
     - in
     - Symbol events, used for slot_end
   * - abort_ingress, abort_ls
     - in
     - Abort requests, one per cycle each, never stalled
   * - flush_req_ctx, flush_oldest
     - in
     - Watchdog flush of a context, and ring-full flush of the oldest one
   * - seg_rd_a, seg_rd_b
     - in, out
     - Segment table reads for tce_stats and tce_eq
   * - rec_event
     - out
     - Record events to tce_ras
   * - dma_quiesce, dma_idle
     - out, in
     - Soft reset handshake with tce_dma

Registers
---------

The register map, access types and reset values are those of the interface
specification. Every register is a flop in tce_job_regs. The table lists the
behaviour that is particular to this unit.

.. list-table::
   :header-rows: 1

   * - Register
     - Behaviour
   * - CTRL
     - Bit 0 drives ctrl.enable. Writing 1 to bit 1 starts a soft reset,
       and bit 1 reads 1 until it completes. Writing 0 to bit 1 has no effect.
   * - STATUS
     - Bits 1:0 are ctx_cfg[c].valid, 3:2 ctx_cfg[c].loaded, 4 the soft
       reset, 5 dma_idle, 10:8 the queue count.
   * - IRQ_STATUS
     - Set by job done (3), job rejected (4), doorbell overflow (5), soft
       reset done (6), and by the pulses stat.irq_record (0),
       stat.irq_rec_full (1), stat.irq_rec_lost (2) and stat.irq_dma_error
       (7). A set event wins over a clear written in the same cycle.
   * - DOORBELL_HI
     - A write pushes {HI[7:0], LO[31:4], 4'b0} into the queue.
   * - QUEUE_STATUS
     - Bit 16 is set with IRQ_STATUS bit 5 when a push is dropped.
   * - ABORT
     - A write starts a software abort (see Aborts). Reads return zero.
   * - SLOT_TIMER
     - A write drives ctrl.timer_slot and pulses ctrl.timer_slot_write.
       Reads return the last value written (reset 0xFF), because
       tce_job_regs does not see slot_tick.
   * - ECC_INJECT
     - A write drives the mode and subcarrier fields, and a write with bit 2
       set pulses ctrl.ecc_inject_arm for one cycle. Bit 2 reads the value
       last written, because no port reports when the injection is used.
   * - JOB_STATUS, REJECT
     - Updated when a job finishes validation, as listed under Validation.
   * - CNT_JOBS_DONE
     - Counts contexts released after slot_end without a flush or a missed
       slot. Saturates at all ones.
   * - CNT_JOBS_REJ
     - Counts jobs rejected whole, descriptor read errors included.
   * - other counters, REC_WR_PTR
     - Read from stat.

Writes honour WSTRB byte by byte, for W1C bits as well. A write to
DOORBELL_HI or ABORT acts whatever its strobes. Unused addresses read zero,
and every response is OKAY. The slave takes one write and one read at a time.
AW and W are accepted independently, the write takes effect in the cycle
after both are held, and B follows in the next cycle. R follows AR by one
cycle. The ready outputs are gated by rst_n, so they are low in reset and a
request is accepted in the first cycle after the synchronized reset ends.

irq is a flop that holds the OR of IRQ_STATUS and IRQ_ENABLE, one cycle
after the status changes.

Doorbell queue
--------------

The queue holds four 40-bit descriptor addresses in flops. A push with the
queue full is dropped, and a push and a pop in the same cycle both happen.
While a soft reset is in progress every push is dropped without setting the
overflow bit, and the queue is cleared when the contexts are flushed.

The head is popped when CTRL bit 0 is set, no soft reset is in progress,
tce_job_check is idle, and a context is free. The job goes to the free
context with the lower index.

Descriptor fetch
----------------

tce_job_check requests DESC_BEATS beats from the head address with tag zero.
It holds desc_rsp_ready high and captures beat 0 (header), beat 1 (job
identifier and deadline) and beats 2u+2 and 2u+3 (user u). It takes beats
until one with last set. The job fails with a descriptor read error when any
beat has error set, or when last comes before beat DESC_BEATS-1. Beats after
the 34th are not expected and are counted as an error as well. The entries
of users at or above num_users are read with the rest and ignored.

Validation
----------

The job checks, the user rules, their order and their reasons are those of
doc/interface.rst (Validation). Validation runs one job at a time and never
searches a RAM. It checks the whole job and then each user, in user order,
against the users already accepted. A rejected job leaves its context free.

A user's own fields are checked in one cycle. The comparison with the users
below it runs as a pair schedule, one user k a step, through a short
pipeline, and the first failing k gives the reason. The layer load is
taken over the same schedule. The number of layers on the PRBs of u changes
only where a range starts, so the schedule sums, at u's own first PRB and at
the first PRB of every accepted user below u that starts inside u's range,
L_u and the layers of every accepted user whose range holds that PRB, and
keeps the largest sum. The sum is an adder tree over the 16 users' range
tests, so no table is searched. The same schedule marks the accepted users
of u's comb group that overlap it, and in the decision cycle a user with
fewer than four pilots is rejected as unsupported when it has several ports
or that mark is set. The load limit is CFG.num_layers, so the
build decides how many layers share a PRB and no parameter of the unit does.

A rejected user has users[u].valid low and users[u].reject set to its
reason, and writes REC_USER_INVALID with its user number. Users at or above
num_users have every field zero, so valid is low and reject is REJ_NONE.

Derived fields
~~~~~~~~~~~~~~

pilot_count is the user's pilot count N of the interface rules. The comb is
aligned to carrier subcarrier zero, so the count is exact, and it is
12 n / D whenever that is an integer. pilot_base is the sum of the
pilot_count of the accepted users below u, or zero for a rejected user.
group_multi is set when L > 1 or when an accepted user (above or below u)
is in one comb group with u and overlaps it. Rejected users have
pilot_count, pilot_base and group_multi zero. Every other user field is
copied from the descriptor.

The pilot index p counts the bits of pilot_mask from the lowest. The user's
pilot indices are those whose symbol lies in sym_first to sym_last, and its
first pilot index is the lowest of them.

ctx_cfg.causal is set when the ring need of the interface rules exceeds
CFG.ring_symbols or the descriptor's causal bit is set.

JOB_STATUS
~~~~~~~~~~

At the end of validation, JOB_STATUS takes the slot, bit 8 accepted, bit 9
rejected, bit 12 the context, and bits 31:16 the mask of rejected users.
For a job rejected whole, bits 31:16 are zero and bit 12 has no meaning.
REJECT takes the job code, or zero for an accepted job.

Segment table
-------------

After the users are decided, tce_job_seg walks PRB 0 to carrier_prb - 1, one
PRB a cycle. For each PRB it lists the (user, port) pairs of the accepted
users whose range holds it, users ascending and ports 0 to L-1 within a user,
and a sorting stage then orders them by comb offset and effective shift
(doc/microarchitecture.rst, Segments) in layer entries 0 up. The layer load check keeps the list at
CFG.num_layers entries or fewer. A bundle is split into two single-PRB
segments only at a user's odd first PRB or odd end. A PRB with an empty list
closes the open segment. A PRB with a list
extends the open segment when the PRB is odd, the open segment started on
the PRB below it, and the two lists are equal (valid bits, users and ports).
Otherwise it starts segment num_seg. sym_first and sym_last come from the
user of entry 0. Unused entries are zero.

The table of context c holds segment g at RAM address {c, g}. There are two
tce_ram_1r1w copies, one per read port, written together. A request on
seg_rd_a or seg_rd_b returns the entry in the next cycle. A request for a
context that is not valid, or for a segment at or above num_seg, returns an
unspecified entry.

Contexts
--------

A context is free, then loading, loaded, ended and released, as the
microarchitecture page describes.

* Loading starts when validation and the segment walk are done: the
  context takes the job fields, valid is set, loaded, slot_ended and the
  abort and ready bits are cleared, and the epoch is incremented.
* loaded is set in the cycle after every accepted user has
  pilot_ready[c][first pilot index][u] or user_abort[c][u].
* slot_ended is set by a symbol event with slot_end, has_job high and ctx c.
* A symbol event with slot_end, has_job low and the slot of a valid context
  marks that context as missed and writes REC_JOB_LATE with all_users set.
* A job whose slot has passed when it starts loading is marked missed at
  once and writes REC_JOB_LATE, and it fetches no pilots. Its slot has
  passed when it is 128 to 255 slots after the timer's slot, or when it is
  the timer's slot and a slot_end event of that slot has gone by since the
  last SLOT_TIMER write. The unit keeps its own copy of the timer, which
  follows slot_tick and SLOT_TIMER as tce_ingress does, because the end
  event of a slot can come before the tick that starts the next one.
* The context is released when it is ended, missed or flushed, no pilot
  request of it is waiting to be sent, every pilot read that it sent has
  completed (a pilot_done came back for it), no abort or late record of it is waiting
  for the record FIFO, it is not in its flush pulse cycle, and every
  unit_busy bit of c has been low for two consecutive cycles. valid and
  loaded then clear.

On release without a flush, and after slot_end, CNT_JOBS_DONE increments and
IRQ_STATUS bit 3 is set. A released context has every user_abort and
pilot_ready bit clear.

The oldest context is the valid context that started loading first.

Pilot fetch
-----------

When a context starts loading, every (pilot index p, accepted user u) pair
with p among the user's pilot indices becomes a pending fetch. tce_job_pilot
sends them one at a time, older context first, and within a context in
ascending p and then ascending u.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - beats
     - ceil(pilot_count / 4)
   * - addr
     - pilot_addr + 16 x beats x (p - first pilot index)
   * - tag
     - pilot_tag_t with the context's epoch, ctx, u and p

A pilot_done without error sets pilot_ready[ctx][pidx][user]. A pilot_done
with error sets user_abort[ctx][user] and writes no record, because tce_ls
writes REC_PILOT_ERROR. Because the DMA completes every accepted request
towards its client, even under quiesce, a context waits for the pilot_done
of every fetch it sent before it is released, flushed or not. A response
with a stale epoch therefore never reaches a later job. Pending fetches of a context are dropped when it is
flushed, ended or missed. A request already presented stays on pilot_req
until it is accepted, except during a soft reset.

Aborts
------

.. list-table::
   :header-rows: 1

   * - Source
     - Effect
     - Record
   * - ABORT write, bit 8 clear
     - Sets user_abort for the valid users of the mask in the valid context
       with that slot
     - REC_SW_ABORT_USER for each user that was not yet aborted
   * - ABORT write, bit 8 set
     - Flushes the valid context with that slot, unless already flushed
     - REC_SW_ABORT_SLOT with all_users set
   * - abort_ingress, abort_ls
     - Sets user_abort for the users of the mask in context ctx, if valid
     - none (the sender writes it)
   * - pilot_done with error
     - Sets user_abort of the user
     - none

An abort of a context that is released in the same cycle has no effect. An
ABORT write whose slot matches no valid context, or only a context that has
been flushed, has no effect. Software abort
records are sent one user a cycle, lowest user first.

Flush
-----

ctx_flush[c] pulses for one cycle when a valid, unflushed context c gets a
whole-slot software abort, a flush_req_valid with flush_req_ctx = c, or a
flush_oldest while it is the oldest loaded context. The context keeps valid
high until it is released, and loaded clears on the flush so that it is never
bound again. A soft reset pulses ctx_flush of both contexts whatever their
state.

Soft reset
----------

A write of 1 to CTRL bit 1 runs these steps.

1. STATUS bit 4 is set, no job is popped, pending pilot requests are held
   back, dma_quiesce is asserted and requests not yet accepted are
   withdrawn. A descriptor in flight is received and discarded.
2. When dma_idle is high and no descriptor beat is owed (a descriptor in
   flight is always taken to its last beat), both ctx_flush bits
   pulse, the queue is cleared, validation is abandoned and the previous slot
   is forgotten.
3. When both contexts are released, dma_quiesce is lowered, CTRL bit 1 and
   STATUS bit 4 clear, and IRQ_STATUS bit 6 is set. Pilot reads that the DMA
   ends with an error under quiesce come back as pilot_done with error, so
   they set user_abort bits of contexts that are already flushed.

Registers keep their values.

Records
-------

.. list-table::
   :header-rows: 1

   * - Code
     - Slot
     - User
     - all_users
   * - REC_JOB_INVALID
     - descriptor slot
     - 0
     - 1
   * - REC_DESC_ERROR
     - descriptor slot, or 0 if beat 0 did not arrive
     - 0
     - 1
   * - REC_USER_INVALID
     - descriptor slot
     - u
     - 0
   * - REC_JOB_LATE
     - context slot
     - 0
     - 1
   * - REC_SW_ABORT_USER
     - context slot
     - u
     - 0
   * - REC_SW_ABORT_SLOT
     - context slot
     - 0
     - 1

Every record has sym zero, count one and the context index. Records wait in
a FIFO of eight entries, which takes one record a cycle in this order:
validation, missed slots, slot aborts, user aborts, and context 0 before
context 1 within each kind. When the FIFO is full, validation waits and the
other sources hold their pending bits.

Latency
-------

A job of U users on a carrier of P PRBs sets ctx_cfg.valid
U (U + 13) / 2 + (16 - U) + P + 10 clock edges after the edge that takes its
last descriptor beat, when no user is rejected (a rejected user can wait for
the record FIFO). That is at most 515 edges. User u takes u + 7 cycles: one
to select it, one for its own checks, u + 1 steps of
the pair schedule, three to drain the pipeline and one to decide. A context is
released two cycles after its last busy bit falls. A flush pulse follows its
request by one cycle.

Verification
------------

The testbench in dv/unit/job drives two copies of the unit with the same
stimulus: one with the default parameters and one with IRC_SUPPORT set and
every estimator accepted. Each run checks one copy
against a model written from this page, with random ready signals on the
descriptor, pilot, record and register ports, and random gaps in the
descriptor beats.

.. list-table::
   :header-rows: 1

   * - Run
     - What it checks
   * - job_regs
     - Reset values, read and write with strobes, W1C bits, the queue when
       full, interrupt, and a read and a doorbell write in the first cycle
       after reset
   * - job_valid0, job_valid1
     - 300 random valid-looking jobs each: context fields, derived fields,
       segment tables through both ports, pilot fetches in order, loaded,
       release, records, JOB_STATUS and REJECT, and the load latency above
   * - job_random0, job_random1
     - 400 random jobs each with bad fields and descriptor read errors, and
       flushes of loaded contexts
   * - job_overlap0, job_overlap1
     - 200 jobs each of one multi-layer user beside one-layer users that
       tile the carrier on a comb group that never meets it, with mostly
       odd boundaries, gaps, an occasional third group, users in random
       order, and now and then a tile on the multi-layer user's comb group
       or a fifth layer: codes, contexts and segment tables as above
   * - job_rules0, job_rules1
     - Every validation rule, with the expected code written by hand for
       each build, four users sharing PRBs, users on other comb groups with
       other PRB ranges, a layer load that peaks inside a range, the full
       load of one three-layer user and 15 odd-bounded one-layer users,
       a pilot store filled exactly, multi-port groups of one and of two
       users on three and on four pilots,
       slot order across the wrap, the ring need and the descriptor's
       causal bit. REJECT code 6 needs a ring below 16 symbols, so the
       default build of this testbench never reaches it.
   * - job_abort
     - Software user and slot aborts, repeated aborts, unit aborts, an abort
       landing in the release cycle, and a pilot fetch error
   * - job_flush
     - flush_oldest with one and two loaded contexts, a flush request of a
       free context, a missed slot, a job for a slot five slots behind the
       timer, and a job for the timer's slot after its end event
   * - job_srst
     - Soft reset during a descriptor fetch with a job loaded, then a job
       with the slot order forgotten
   * - job_reset
     - Reset in mid-traffic, an access in the first cycle after it, and a
       job afterwards
   * - job_queue
     - Four doorbells behind two busy contexts load in queue order

Every run passes. Eleven one-line faults were applied to copies of the unit
and each copy was run through every run above. Each fault was caught: the
orthogonality rule, the two-cycle release, a repeated abort record, the
oldest-context choice, the slot order, the bundle rule of the segment walk,
the queue clear of the soft reset, the pilot address step, the W1C mask, the
loaded rule for aborted users, and the pilot store limit. The last one was
caught only after the job_rules runs gained a job that fills the store to
exactly PILOT_STORE_WORDS.

The unit alone was synthesized with the stock flow (make synth with
SYN_TOP=tce_job at ce79215): 97,635 cells with 8 RAM macros, and a worst
setup slack of +1,104.9 ps at the slow corner before placement, on the path
from unit_busy to CNT_JOBS_DONE. The worst path between flops has
+1,203.3 ps. No layout of the unit was run.
