Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was raised later from a
reading of the same documents. Each row gives the failing case, its severity,
the fix now in the design, and the test or run that covers it. A row whose
test does not exist yet says so.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Two users on one comb with different covers: the second user's LS
       write erased the first user's residual, so the result depended on
       which estimator finished first.
     - Serious
     - Residuals are formed once per pilot RE, in subcarrier order, from the
       received sample minus every port's reference times its full pilot
       value.
     - Not built yet: co-scheduled users on one comb need the IRC path.
   * - Linear interpolation passes through its pilots, so residuals and the
       covariance were zero and every segment fell back.
     - Serious
     - The statistics use their own order-0 reference fit with a
       degrees-of-freedom correction, accumulate over the slot's pilot
       symbols, and always load the diagonal in proportion to the noise.
     - TBD
   * - Ports separated only by cyclic shift were separated only inside DFT
       smoothing, so linear interpolation and the measurement saw the
       mixture.
     - Serious
     - tce_ls despreads each port's combined cover and shift code over a
       block of four pilots, and validation rejects non-orthogonal groups.
     - TBD
   * - A user whose symbol range covers only some pilot symbols waited for a
       weight set that was never produced.
     - Serious
     - A user's pilots are the pilot set within its symbol range, users that
       share a PRB share a symbol range, and tce_eq brackets a data symbol only
       with its segment's own pilot symbols.
     - TBD
   * - A timing offset of 0.1 us on a noiseless flat channel gave about
       -17.6 dB EVM with one mean weight per bundle.
     - Serious
     - Each port's timing ramp is removed before the segment mean and
       restored per output lane in tce_eq, and the spread left in a segment
       is added to its noise.
     - TBD
   * - With pilots {2, 11} an 8-symbol ring filled with waiting data symbols,
       and the arriving pilot symbol was dropped.
     - Serious
     - Validation works out each job's ring need and switches it to causal
       time interpolation when the ring is too small. A ring with no free
       slot flushes the oldest context, never the arriving symbol.
     - TBD
   * - Faults that leave samples arriving for up to a slot could not be
       recorded within 2,000 cycles with one full count.
     - Serious
     - A fault record leaves within 2,000 cycles of detection, and count
       records per slot, user, cause and symbol within 2,000 cycles of that
       symbol's end.
     - TBD
   * - Resetting the block alone in mid-burst left AXI bursts half sent and
       responses owed.
     - Serious
     - rst_n is asserted with the peers' reset. The block alone is reset with
       the soft reset, which quiesces the ports first.
     - TBD
   * - A job loaded just before its slot, or a slow pilot fetch, left the
       measurement using empty or stale sequences with no fault.
     - Serious
     - A job is loaded only with its first pilot symbol's sequences on chip,
       a per-user ready bit is checked at each pilot symbol start, and each
       user's pilots are fetched by reads of their own.
     - TBD
   * - An uncorrectable ring error on a pilot RE spread through the estimate
       and the covariance unflagged.
     - Serious
     - The sample is zeroed and the users with a port on that RE are faulted,
       flagged and recorded.
     - TBD
   * - A context was freed while its sounding report was queued, so the
       report could go to the next job's address.
     - Serious
     - A context is freed only when its outputs, reports and reads have
       drained.
     - Not built yet: sounding reports are later work.
   * - The latency budget held only for pilots {2, 5, 8, 11} with one DFT
       engine.
     - Serious
     - Two DFT engines, an estimation pass in sub-band order, and solver and
       equalizer following segment by segment.
     - Not built yet: the DFT engines are later work.
   * - Saturation on every RE produced several records a cycle, so records
       queued past 2,000 cycles and were lost.
     - Serious
     - Saturation and corrected errors go to counters, and records are
       coalesced per slot, user and code.
     - TBD
   * - Ring slots share macros at their edges, so a read could lose hundreds
       of cycles to a write in the same macro.
     - Minor
     - A write FIFO lets reads win, and writes fill idle bank cycles.
     - TBD
   * - A user that shares PRBs with an aborted user is not bit-identical when
       the aborted user's pilot data is missing.
     - Serious
     - The aborted user's layers stay in the shared estimation wherever its
       pilots are on chip. Where they are missing, the shared users are
       flagged and recorded. The case stays in the known-issues list.
     - Not built yet: users sharing PRBs need the IRC path.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Context release waited for records that might never leave, so two
       slots with failing record writes held both contexts, and a pilot read
       still in flight after a release could fill the next job's store.
     - Serious
     - Records carry their own tags and never hold a context. Pilot fetch
       tags carry the context's epoch, a response of an older epoch is
       discarded, and a context is not released while a fetch is
       outstanding.
     - TBD
   * - Weights were interpolated in time between pilot symbols that had
       different timing ramps removed.
     - Serious
     - Each port's timing ramp is measured at its first pilot symbol of the
       slot and used for the whole slot by the statistics and the equalizer.
     - TBD
   * - With comb factor 8, four ports on one offset and a two-PRB segment,
       there were fewer pilot REs than unknowns, so no noise could be
       measured.
     - Serious
     - REs of the pilot symbol that carry no port are added to the noise sums
       with the received sample as residual.
     - TBD
   * - The latency budget ignored the equalizer's symbol order and could
       exceed 53,000 cycles at full load with DFT smoothing.
     - Serious
     - Not fixed yet: DFT smoothing is later work, and the budget is to be
       redone with the equalizer's order when it is built.
     - Not built yet.
   * - An uncorrectable pilot sample changed the output of co-scheduled users
       that were not faulted.
     - Serious
     - Not fixed yet: users sharing PRBs need the IRC path. The case is in the
       known-issues list.
     - Not built yet.
