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
     - stats_seed1 and stats_seed5 (residual noise with the order-0 fit, accumulation over pilot symbols). Every top-level run fails on an unexpected REC_FALLBACK record, so the fault-free runs (clean, back_to_back, selective, comb_offset) show no fallback. The covariance is not built yet.
   * - Ports separated only by cyclic shift were separated only inside DFT
       smoothing, so linear interpolation and the measurement saw the
       mixture.
     - Serious
     - tce_ls despreads each port's combined cover and shift code over a
       block of four pilots, and validation rejects non-orthogonal groups.
     - ls_seed1 to ls_seed6 despread cover and shift codes over blocks of four pilots, and job_rules0 and job_rules1 check the orthogonality rule. Top-level runs with several ports on one comb wait for multi-layer PRBs, which this release rejects.
   * - A user whose symbol range covers only some pilot symbols waited for a
       weight set that was never produced.
     - Serious
     - A user's pilots are the pilot set within its symbol range, users that
       share a PRB share a symbol range, and tce_eq brackets a data symbol only
       with its segment's own pilot symbols.
     - symbol_ranges (equalized output matches the model; the run is a known failure for its sample accounting, see the known issues).
   * - A timing offset of 0.1 us on a noiseless flat channel gave about
       -17.6 dB EVM with one mean weight per bundle.
     - Serious
     - Each port's timing ramp is removed before the segment mean and
       restored per output lane in tce_eq, and the spread left in a segment
       is added to its noise.
     - evm_timing, a known failure: -12.0 dB against -40 dB with offsets up to 2 us (see the known issues). evm passes at -81.9 dB without offset.
   * - With pilots {2, 11} an 8-symbol ring filled with waiting data symbols,
       and the arriving pilot symbol was dropped.
     - Serious
     - Validation works out each job's ring need and switches it to causal
       time interpolation when the ring is too small. A ring with no free
       slot flushes the oldest context, never the arriving symbol.
     - job_rules0 and job_rules1 check the ring-need rule and the causal switch, eq_causal the causal hold, and ring_full the flush of the oldest context under a full ring. A layout-build top-level run with pilots {2, 11} has not been written.
   * - Faults that leave samples arriving for up to a slot could not be
       recorded within 2,000 cycles with one full count.
     - Serious
     - A fault record leaves within 2,000 cycles of detection, and count
       records per slot, user, cause and symbol within 2,000 cycles of that
       symbol's end.
     - Every top-level fault run measures record latency against 2,000 cycles (sym_missing, sym_short, sym_late, pilot_missing, no_job, abort_user and others: all within 31 cycles), and ras_record_timing measures it behind slow write responses (1,128 cycles).
   * - Resetting the block alone in mid-burst left AXI bursts half sent and
       responses owed.
     - Serious
     - rst_n is asserted with the peers' reset. The block alone is reset with
       the soft reset, which quiesces the ports first.
     - hard_reset and soft_reset, each with an access in the first cycle after the reset, and job_srst and dma_reset_quiesce at unit level.
   * - A job loaded just before its slot, or a slow pilot fetch, left the
       measurement using empty or stale sequences with no fault.
     - Serious
     - A job is loaded only with its first pilot symbol's sequences on chip,
       a per-user ready bit is checked at each pilot symbol start, and each
       user's pilots are fetched by reads of their own.
     - pilot_late (a late pilot fetch aborts its user, the others bit-identical).
   * - An uncorrectable ring error on a pilot RE spread through the estimate
       and the covariance unflagged.
     - Serious
     - The sample is zeroed and the users with a port on that RE are faulted,
       flagged and recorded.
     - ecc_data and ecc_pilot.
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
     - ras_coalesce_timing and ras_overflow. A saturating full-scale input run has not been written.
   * - Ring slots share macros at their edges, so a read could lose hundreds
       of cycles to a write in the same macro.
     - Minor
     - A write FIFO lets reads win, and writes fill idle bank cycles.
     - ring_default0, ring_default1, ring_layout0 and ring_layout1, with reads and writes colliding in one macro under random back-pressure.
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
     - record_slverr and record_decerr (slots proceed while records wait), job_flush (a flushed context is held until its pilot reads complete) and ls_seed1 to ls_seed6 (responses of an old epoch are discarded).
   * - Weights were interpolated in time between pilot symbols that had
       different timing ramps removed.
     - Serious
     - Each port's timing ramp is measured at its first pilot symbol of the
       slot and used for the whole slot by the statistics and the equalizer.
     - stats_seed1 and stats_seed5 (a later pilot symbol does not change the stored ramp).
   * - With comb factor 8, four ports on one offset and a two-PRB segment,
       there were fewer pilot REs than unknowns, so no noise could be
       measured.
     - Serious
     - REs of the pilot symbol that carry no port are added to the noise sums
       with the received sample as residual.
     - stats_seed1 and stats_seed5 put REs without a port into the noise sums for comb factors 2 and 4. Comb factor 8 reaches tce_stats only in the top-level runs (mse_d8 and the random clean runs), which fail on any REC_FALLBACK record; the four-port case waits for multi-layer PRBs.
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
