tce_report
==========

tce_report writes the sounding reports whose format doc/interface.rst gives
(Sounding reports). It turns the statistics' per-port measurements, each
user's Doppler and the solver's weight records into report beats, gathers
neighbouring beats of one user into bursts, and sends them through the
report write client of tce_dma (DMA_WR_REPORT). It also holds each context
busy until that context's reports are finished, which is the release rule of
the interface page.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Function
   * - ctx_cfg, ctx_flush
     - in
     - ctx_cfg_t, NUM_CTX
     - contexts and their flushes
   * - user_abort
     - in
     - per context and user
     - aborted users get no header
   * - report_enable
     - in
     - 1
     - REPORT_CTRL bit 0, latched per context when it is loaded
   * - port_timing, est_choice
     - in
     - port_timing_tab_t, est_choice_tab_t
     - phase steps for beat 1, estimator and reason for beats 18 + j
   * - quality_valid, quality
     - in
     - port_quality_t
     - SNR and delay spread of one port with their states, never stalled
   * - doppler_valid, doppler
     - in
     - doppler_t
     - rho of one user after a pass with rho_valid, never stalled
   * - wt_valid, wt_ready, wt_rec
     - in, out, in
     - wt_rec_t
     - weight records, taken in the same handshake as tce_eq takes them
   * - wr_req, wr_data, wr_rsp
     - out, out, in
     - dma_req_t, dma_wr_data_t, dma_wr_rsp_t
     - report write client of tce_dma
   * - rec_valid, rec_ready, rec_event
     - out, in, out
     - rec_event_t
     - REC_REPORT_ERROR records
   * - cnt_reports, cnt_report_drop
     - out
     - 32 each
     - finished and dropped reports, saturating, for CNT_REPORTS and
       CNT_REPORT_DROP
   * - busy
     - out
     - NUM_CTX
     - the context still has report work or writes in flight

Operation
---------

A context reports when report_enable was set in the cycle after it was
loaded. A user of such a context is reported when it is accepted, its report
address is not zero and none of its bursts has failed. Measurement and
Doppler results of other users, and of contexts that do not report, are
dropped on arrival, and a weight record of a context that does not report is
taken at once, so with reports off the unit never stalls the weight path.

Each result becomes one entry (context, epoch, user, beat address, 128-bit
data) in a 32-entry queue. Measurement and Doppler results wait in 16-entry
queues of their own and have priority. A weight record is held and expanded
one layer a cycle, with one entry for every PRB of the segment for the first
layer of each reported user, so a record takes at least four cycles and
wt_ready is low while it is held. An assertion checks that the measurement
and Doppler queues never overflow.

The head of the queue starts a burst. Following entries join it while they
belong to the same context and user, continue its addresses and the burst
holds fewer than 16 beats. A burst is sent when the next entry does not join
or the queue is empty, so bursts grow only when the write client is slower
than the results. The request (tag: header flag, context, user) goes first,
then the data beats from a 16-beat buffer. Each beat passes through an
output register, which takes a new beat in the cycle its old one is taken,
so a burst still moves one beat a cycle. The next request can be accepted
while the last beat of a burst waits in that register. Entries of a user that is no
longer reported, or of an older epoch, are dropped at the head of the queue,
and so is a burst that has not been requested yet.

Headers
-------

A context enters its header phase when it has seen as many weight records
with last as its pilot mask has bits inside the symbol range of an accepted
user, the queues, the held record and the burst buffer are empty, and none
of its writes is outstanding. A mask bit that no accepted user's range holds
gets no estimation pass, so it is not counted. It then sends
beats 0 and 1 as one burst for every reported user that is not aborted, in
user order. When the last header response has returned the context is done,
and busy falls.

Responses and errors
--------------------

An outstanding-write counter per context and user counts requests from their
acceptance to their response. A response with error marks the user dropped,
counts a dropped report and queues one REC_REPORT_ERROR record for the user with
the slot of the context's load. A good header response counts a finished report.
Records leave one at a time, and a record is still written after its
context has been flushed.

busy[c] is high while the context reports, has been loaded and is not done, while any write
of it is outstanding, while the held record, the burst buffer or the queue
head belong to it, while the queue holds more than one entry, and while a
record of it waits.

Flush and reset
---------------

A flush or reload of a context ends its reporting at once, and so does a
missed slot, which clears ctx_cfg.loaded of a context that was loaded. A
flushed or missed context stays valid with the same epoch until tce_job
releases it, so the unit keeps an ended bit per context, cleared when the
context is released or loaded again, and the context does not report in
between. A context that has not been loaded yet has no report work, so its
reporting holds busy only once ctx_cfg.loaded has been seen, and a context
that misses its slot before it is loaded is never held. Its queued
entries are dropped at the head of the queue, a burst that has not been
requested is dropped, and bursts already requested are completed, so busy
stays high until their responses have returned. Every control register is
reset by rst_n.

Verification
------------

The testbench in dv/unit/report (runs report_seed1 and report_seed7) drives
ten slots on alternating contexts with one to five users, one or two ports
and two pilot symbols, random measurement, Doppler and weight-record
streams, and a write client with random ready and response delays. It
builds the expected image of every report from the interface page and
checks that every beat is written exactly once with its value, that nothing
else is written, that a context is busy while any of its writes is
outstanding, and the two counters. One slot has
reports off, and every fourth slot makes one user's first beats fail, which
must give exactly one REC_REPORT_ERROR record and no header. A flush in
mid-slot and an aborted user must leave no header, and a context that stays
valid after its flush must not be busy once its writes have returned, nor
must a context that misses its slot before or after it is loaded. A
slot with a pilot mask bit outside every user's range must write every
header after the passes of the other two pilot symbols.

In tce_top the unit is built when CFG.en_sounding is set. It takes weight
records in the same handshake as tce_eq, its busy bit joins the context
release rule of tce_job, and its records enter tce_ras after those of the
equalizer. The estimator choice comes from tce_finterp's est_choice, so
beats 18 + j carry the estimator and reason of every pilot symbol of an
accepted user.
