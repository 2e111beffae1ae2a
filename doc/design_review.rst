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
     - shared, shared_mrc and shared_irc: two users on one comb group with
       different covers in MMSE, MRC and MMSE-IRC, checked against the
       model, and the slot again with the users reordered in the descriptor,
       every beat identical in both orders, because the layer entries of a
       segment are ordered by comb offset and effective shift. Every user is
       estimated by linear interpolation, so mixed estimators are not
       covered.
   * - Linear interpolation passes through its pilots, so residuals and the
       covariance were zero and every segment fell back.
     - Serious
     - The statistics use their own order-0 reference fit with a
       degrees-of-freedom correction, accumulate over the slot's pilot
       symbols, and always load the diagonal in proportion to the noise.
     - stats_seed1 and stats_seed5 (residual noise with the order-0 fit,
       accumulation over pilot symbols, and the 8x8 covariance against a
       double-precision sum). A top-level run fails on any REC_FALLBACK
       record it does not expect, so the fault-free runs (clean,
       back_to_back, selective, comb_offset) show that no segment falls
       back. collinear reaches the heavier loading and the MRC fallback of
       the solver at the top level, with their flags and records (16, 8
       and 8 of its 32 segments by pass 0, pass 1 and the MRC candidate).
       solve_seed1, solve_seed7 and solve_reduced_seed3 check the selection
       against the pivots of a double-precision solve.
   * - Ports separated only by cyclic shift were separated only inside DFT
       smoothing, so linear interpolation and the measurement saw the
       mixture.
     - Serious
     - tce_ls despreads each port's combined cover and shift code over a
       block of four pilots, and validation rejects non-orthogonal groups.
     - ls_seed1 to ls_seed6 despread cover and shift codes over blocks of
       four pilots, and job_rules0 and job_rules1 check the orthogonality
       rule. At the top level, shared (two users of one comb with different
       covers and a two-port user) and four_layer (four shifts on one offset
       at comb 8, one-port users on one PRB) run every port through linear
       interpolation. dft_two_ports and dft_overrun (shifted users whose
       delay spread runs past the shift spacing) pass bit for bit against
       the model.
   * - A user whose symbol range covers only some pilot symbols waited for a
       weight set that was never produced.
     - Serious
     - A user's pilots are the pilot set within its symbol range, users that
       share a PRB share a symbol range, and tce_eq brackets a data symbol only
       with its segment's own pilot symbols.
     - symbol_ranges, whose output and sample accounting match the model.
   * - A timing offset of 0.1 us on a noiseless flat channel gave about
       -17.6 dB EVM with one mean weight per bundle.
     - Serious
     - Each port's timing ramp is removed before the segment mean and
       restored per output lane in tce_eq, and the spread left in a segment
       is added to its noise.
     - evm_timing (-56.9 dB with offsets up to 2 us) and evm (-81.5 dB
       without offset). evm_timing_one_pilot, a known failure, keeps a
       one-PRB user at comb 8 whose single pilot leaves its ramp
       unmeasurable.
   * - With pilots {2, 11} an 8-symbol ring filled with waiting data symbols,
       and the arriving pilot symbol was dropped.
     - Serious
     - Validation works out each job's ring need and switches it to causal
       time interpolation when the ring is too small. A ring with no free
       slot flushes the oldest context, never the arriving symbol.
     - job_rules0 and job_rules1 check the ring-need rule and the causal switch, eq_causal the causal hold, ring_full the flush of the oldest context under a full ring, and layout_pilots_2_11 the causal hold at the top level of the layout build, and layout_late_pilots checks the rejection of jobs whose first pilot symbol comes too late for the 8-symbol ring, now that the ring need counts the data symbols before the first pilot.
   * - Faults that leave samples arriving for up to a slot could not be
       recorded within 2,000 cycles with one full count.
     - Serious
     - A fault record leaves within 2,000 cycles of detection, and count
       records per slot, user, cause and symbol within 2,000 cycles of that
       symbol's end.
     - Every top-level fault run measures the latency of each fault record against 2,000 cycles, and every top-level run checks the sample accounting over the run and per slot. ras_record_timing measures the latency behind slow write responses (1,128 cycles). The flush runs (abort_slot, deadline, ring_full, soft_reset and reduced_soft_reset) close the accounting with REC_COUNT_FLUSHED records.
   * - Resetting the block alone in mid-burst left AXI bursts half sent and
       responses owed.
     - Serious
     - rst_n is asserted with the peers' reset. The block alone is reset with
       the soft reset, which quiesces the ports first.
     - hard_reset (rst_n with the memory peer reset in mid-slot, then an
       s_axis_iq beat and a register read and write from the first cycle
       after reset), soft_reset (CTRL bit 1 in mid-symbol with the peers
       running), soft_reset_first_access (as soft_reset, with the end of the
       soft reset taken from irq and the next job's doorbell written from
       the first cycle after it, that job bit-identical to the fault-free
       slot), and job_srst and dma_reset_quiesce at unit level.
   * - A job loaded just before its slot, or a slow pilot fetch, left the
       measurement using empty or stale sequences with no fault.
     - Serious
     - A job is loaded only with its first pilot symbol's sequences on chip,
       a per-user ready bit is checked at each pilot symbol start, and each
       user's pilots are fetched by reads of their own.
     - pilot_late (a late pilot fetch aborts its user, the others and the next slot bit-identical).
   * - An uncorrectable ring error on a pilot RE spread through the estimate
       and the covariance unflagged.
     - Serious
     - The sample is zeroed and the users with a port on that RE are faulted,
       flagged and recorded.
     - ecc_data, and ecc_pilot with both copies of the pilot RE corrupted.
   * - A context was freed while its sounding report was queued, so the
       report could go to the next job's address.
     - Serious
     - A context is freed only when its outputs, reports and reads have
       drained.
     - report_burst writes the reports of three slots at their own
       addresses while the two contexts are reused, with the write channel
       held and then slowed to W ready 4% and B after 100 cycles in the
       middle slot, and checks every beat of every report.
       report_release_a to report_release_e check that a context with
       reports enabled is still freed when a pilot symbol has no pass, at
       the deadline flush, after a whole-slot abort and after a soft reset.
   * - The latency budget held only for pilots {2, 5, 8, 11} with one DFT
       engine.
     - Serious
     - Two DFT engines, an estimation pass in sub-band order, and solver and
       equalizer following segment by segment.
     - latency covers {0, 1, 2, 13} with single-layer users, full_load the
       same set with four layers on every PRB, full_load_req the same set
       with a three-layer user on every PRB and 15 one-layer users on
       ranges that meet at odd PRBs under DFT smoothing, and full_load_back_to_back
       {10, 11, 12, 13} followed by {0, 1, 2, 3} at air timing, all with
       linear interpolation (doc/verification.rst, Results). dft_single (one
       user on 256 PRBs) and dft_full (four ports on four combs) measure {0, 1, 2, 13} with DFT smoothing
       (45,279 and 49,909 cycles). full_load_2_5_8_11,
       full_load_9_10_11_12 and full_load_2_3_10_11 run the full_load mix
       with the other three pilot sets (12,146, 28,677 and 20,648 cycles on
       the RTL of 09c8617).
   * - Saturation on every RE produced several records a cycle, so records
       queued past 2,000 cycles and were lost.
     - Serious
     - Saturation and corrected errors go to counters, and records are
       coalesced per slot, user and code.
     - ras_coalesce_timing and ras_overflow at unit level. At the top level
       saturate drives two slots at 1.5 times full scale (9,097 and 2,936
       of 21,504 samples clipped) and passes with every lane and estimate
       bit-exact, CNT_SATURATE 1,000 and no record, on the RTL of 2208fd1.
       Repeated ECC injection at the top level is not covered.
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
       flagged and recorded.
     - abort_shared (software abort of a user that shares its PRBs, its
       pilots on chip, the other users bit-identical to the fault-free slot)
       and pilot_error_shared (its pilot fetch fails, the users that share
       its PRBs are equalized with its layers at zero mean channel, get one
       REC_SHARED_FLAGGED event per pilot symbol and carry the layer missing
       flag on their beats).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Records that kept failing with DECERR held both contexts, so every
       later slot was dropped, and a pilot read still in flight after a slot
       abort could fill the next job's pilot store under the same tags.
     - Serious
     - Records carry their own tags and never hold a context. Pilot reads
       carry the context's epoch, a response of an older epoch is discarded,
       and a context is not freed while one of its reads is outstanding.
     - record_slverr and record_decerr (slots proceed while records wait),
       record_decerr_retry, job_flush (a flushed context is held until its
       pilot reads complete) and ls_seed1 to ls_seed6 (responses of an old
       epoch are discarded).
   * - A timing offset measured afresh in each pilot symbol differed by 0.6
       sample between two pilots, so the two weight sets differed by 2.8 rad
       at subcarrier 3,000 and time interpolation collapsed the gain.
     - Serious
     - Each port's timing offset is fixed at its first pilot symbol of the
       slot and used unchanged for the rest of it.
     - stats_seed1 and stats_seed5 (a later pilot symbol does not change the
       stored ramp), and evm_timing (-56.9 dB with offsets up to 2 us).
   * - Four ports on one offset at comb 8 leave a two-PRB segment with three
       pilot REs for four unknowns, and one port on one PRB at comb 8 has one
       RE for one unknown, so noise and covariance had no value.
     - Serious
     - REs of the pilot symbol that no port occupies enter the noise and
       covariance sums with the received sample as residual.
     - stats_seed1 and stats_seed5 for comb factors 2 and 4, and one_prb at
       the top level for one port on one PRB at every comb factor, and
       four_layer for four ports on one offset at comb 8 next to one-port
       users on one PRB at comb 8, offset 4.
   * - With two DFT engines and the equalizer's symbol-major order, pilots
       {0, 1, 2, 13} at full load took about 52,800 cycles, and about 53,700
       with a mixed layer plan.
     - Serious
     - Four tce_dft instances, and a budget worked out in the equalizer's
       order.
     - latency measures {0, 1, 2, 13} at 273 PRBs with single-layer users,
       and full_load with four layers on every PRB (doc/verification.rst,
       Results), both with linear interpolation. dft_full runs the same pilot
       set with DFT smoothing on four ports over four combs, and dft_single with one user on 256 PRBs, and both pass.
       full_load_req runs it with DFT smoothing on every user of the mix
       that target 1 names (a three-layer user on every PRB and 15
       one-layer users on the other offset), and full_load_req_linear the
       same mix under linear interpolation. Both pass (README, Measured
       results).
   * - A double-bit error at a pilot RE of one user changed the weights of a
       user that shares its segments on another comb, with no flag on it.
     - Serious
     - A pilot mirror in tce_ring keeps a second SECDED copy of every pilot
       symbol until its estimation pass ends, and the estimation read takes
       the mirror word on a double-bit error.
     - ecc_pilot_mirror (error in the main copy, every output bit-identical)
       and ecc_pilot (both copies corrupted, the user faulted and recorded).
       The ring_default and ring_layout runs of tce_ring cover every outcome
       of the mirror and reads that meet the mirror writes in one macro.
       ecc_shared_mirror and ecc_shared_both repeat both at a pilot RE of a
       segment that two users share on two comb offsets, and ecc_shared_both
       expects both users aborted with REC_ECC_PILOT. ecc_free_both zeroes
       an RE that no port occupies, which reaches only the user whose
       allocation holds it.

Review of the second-release changes
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - With the ramp removed from the LS estimates, the references of the
       statistics were free of the ramp but the received samples were not,
       so at 0.5 us of offset every residual held the user's own channel:
       noise 27 to 35 dB too high and IRC weights that nulled the user.
     - Serious
     - Each port's ramp is put back on its reference before the reference is
       subtracted from the received sample.
     - evm_timing (noiseless, every estimate and noise code equal to the
       model), stats_seed1 (measured over true noise 0.996 with offsets up
       to about 0.8 us), noise_timing (30 dB SNR with offsets up to 2 us in
       MMSE, every noise code equal to the model) and irc_gain (MMSE-IRC
       weights from the covariance, against a double-precision gain), and
       evm_irc and evm_timing_irc for the noiseless IRC case without and
       with offsets.
   * - DFT smoothing shares one IDFT per comb group, which carries one ramp,
       so two ports of one comb with offsets of +1 us and -1 us had one of
       them windowed 104 bins from its taps.
     - Serious
     - tce_fsmooth places each port's window at its cyclic shift plus its
       timing offset on the shared IDFT, and removes the ramp from that
       port's forward-DFT output.
     - fsmooth_two_ports at unit level (shifts 0 and 4 on one comb, phase
       steps -1,966 and +1,966). At the top level dft_two_ports runs two
       users with offsets of +1 us and -1 us on one comb, and passes bit for bit. The ramp
       removal of single-port groups is checked bit for bit by dft_mixed
       and dft_numpy, with offsets up to 1.5 us, and dft_numpy checks it
       against the double-precision model as well.
   * - The budget put the first DFT segments at 3,000 cycles instead of
       about 6,000, missed the single 3,072-point transform, and a retry that
       took a second solver slot in every segment of two collinear users
       added 10,816 cycles.
     - Serious
     - A retry costs no extra solver slot, and the budget gives both DFT
       cases and the linear case at four ports.
     - fsmooth_full and fsmooth_single measure the DFT smoothing pass at unit
       level (doc/design/fsmooth.rst, Throughput). full_load measures the
       linear case at four ports on every PRB (last output 45,644 cycles
       after the last input beat). The three candidates of a segment are
       solved side by side, and solve_seed1 measures 53.2, 48.8 and 41.1
       cycles a segment at full load when every segment is solved by pass
       0, by the retry and by the MRC fallback. full_load_collinear runs
       exactly collinear users on every PRB and passes with 576 of its 576
       segments solved by the retry (README, Measured results). dft_single and dft_full measure the DFT cases at the top
       level (first segments 6,519 and 4,904 cycles after the pilot
       symbol's last beat).
   * - Linear interpolation at four ports takes about 13,100 cycles a pass,
       about a symbol time, so with eight pilot symbols in a row a pass
       outlasted its symbol and the third pilot symbol found no free mirror
       slot.
     - Serious
     - Three mirror slots.
     - The ring_default and ring_layout runs hold three pilot symbols, count
       the fourth that finds no slot, and reuse a slot after the release at
       the end of an estimation pass. full_load_back_to_back runs eight
       pilot symbols in a row at four ports and air timing, breaks the main
       copy of a pilot RE of the eighth, and expects it corrected from the
       mirror with no mirror miss. It passes with CNT_MIRROR_MISS 0 since
       the residual pass of tce_stats keeps pace with the estimation pass.
   * - A mirror slot held to the end of the estimation pass lives as long
       as the solve under DFT smoothing, so back-to-back pilots {10, 11, 12,
       13} then {0, 1, 2, 3} would need five slots.
     - Moderate
     - The mirror slot and the ring slot of a pilot symbol are freed when
       the last ring read of its pass has returned (the pre-read and the
       normal read), not when its records leave.
     - full_load_back_to_back and mix_256_b2b. Three slots hold only while
       the passes keep pace with one pilot symbol per 13,166 cycles, which
       also took the pipelined residual pass of tce_stats: before it, tce_stats
       took one stats_re about every 5.9 cycles at four ports, a linear pass
       took about 19,200 cycles, and one pilot symbol of each run found no
       free mirror slot.

Estimators, measurements and reports of the third release
---------------------------------------------------------

These cases were worked through the pages of the estimator, statistics and
report features (doc/design/finterp.rst, doc/design/stats.rst and
doc/interface.rst) while their model and tests were written.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - An LMMSE bank load commanded while a user's estimation pass reads
       that bank would change the filter between two bundles of one
       stream.
     - Serious
     - From the command on no new choice takes LMMSE, and the image is read
       only when no LMMSE choice is pending.
     - bank_traffic commands a second load between the two pilot symbols of
       a slot and expects the first image at the first pilot symbol and the
       second image at the second, and passes.
   * - A bank read that fails after the retries leaves the banks partly
       overwritten, and LMMSE users would be filtered with them.
     - Serious
     - The loaded bit stays clear until a later load completes, so LMMSE is
       not chosen (reason NO_BANK), and REC_BANK_ERROR is written.
     - bank_slverr and bank_decerr, with bank_decerr_retry for the load
       that the retries recover, and the failed load of the tce_finterp
       unit testbench.
   * - An adaptive user whose class names DFT smoothing where it is not
       wired in, or LMMSE in a build without banks, would have no
       estimator.
     - Serious
     - The choice falls back to linear interpolation and records why
       (NO_DFT, NO_LMMSE, NO_BANK).
     - est_adaptive (class map 0x42341412, which names DFT), est_unloaded,
       reduced_features.
   * - A sounding report whose write fails half way would look whole to
       software.
     - Serious
     - The two header beats, with the complete bit, are written last and
       only after every other beat has had its write response, and a
       failed burst drops the rest of the report with REC_REPORT_ERROR.
     - report_contents checks the header order, report_slverr and
       report_decerr check that the failed report has no header. All three
       pass.
   * - A record queued behind a maximum-length report burst could miss the
       2,000-cycle bound.
     - Serious
     - Record writes have priority, a write burst is issued only with all
       its data on chip, and at most two report bursts (32 beats) are ahead
       of a record.
     - report_burst aborts a user once a 16-beat report burst has its
       write address taken ahead of its data, with W ready 4%, and measures
       the abort record's latency against 2,000 cycles.

DFT smoothing at the top level
------------------------------

This case was found while the smoothing model and its runs were written,
and confirmed with the double-precision model of dv/model.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - The edge extension mirrored a sequence that still carried the port's
       cyclic-shift code and timing ramp, so both were reversed at the
       allocation edges. On a noiseless flat channel with random cyclic
       shifts and no timing offset, 256-QAM EVM came to -24 dB, and with an
       offset of 0.8 us the first and last PRB had an NMSE of -16 dB against
       -31 dB inside.
     - Serious
     - The sequence is the single-port estimate of the group's first port
       with its ramp removed, and every port is windowed relative to that
       port.
     - dft_evm, dft_evm_timing and dft_numpy (check_dft.py prints the
       error of the edge PRBs) pass: -80.5 dB and -55.2 dB EVM.

Overlapping users with different PRB ranges
-------------------------------------------

This case was worked through by hand when validation began to accept users
on comb groups whose pilots never meet with different PRB ranges.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - With the earlier owner rule (the lowest user of those with the same
       first PRB), a three-layer user on PRBs 0 to 272 and a one-layer user
       on PRBs 19 to 36 on the other comb offset would both be owners. A
       missing data symbol would then count the 18 shared PRBs in two count
       records, and the sample accounting would not sum.
     - Serious
     - The owner of an RE is the user that precedes the others holding its
       PRB (lower start, then higher end, then lower number), so every RE
       has one owner and each owner's REs are one run of PRBs.
     - overlap_ranges (data symbol 5 missing in its second slot, count
       records per owner), job_overlap0 and job_overlap1.

Estimate path under DFT smoothing
---------------------------------

This case was raised when the plan's estimate path was read again after
the second build, and confirmed with the full-load smoothing runs.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Under DFT smoothing the engines emit port by port, so at 273 PRBs no
       segment record completed until the last port's transforms ended, and
       with storage for a few segments emission stalled at the solver's
       rate. The estimates also went into tce_stats one a cycle, and the
       residual pass took about three cycles a pilot RE, so the last
       segment of a full-load pass left 19,935 cycles after the pilot
       symbol's last beat and full_load_req missed target 1 by 17 cycles.
     - Moderate
     - tce_fsmooth sends its estimates PRB by PRB with every port of the
       PRB, two subcarriers a transfer, and the estimate merge and
       tce_stats take two estimates a cycle into segment sums that do not
       depend on the order of the streams. The residual pass takes one lane
       a cycle with no gap between REs or segments. The merge takes the
       estimates it drops as they come, so the linear estimates of a
       DFT-smoothed user never pace it. Finished records wait for the
       solver in a queue of 64.
     - dft_full, dft_full_4port, dft_single and full_load_req
       (doc/design/fsmooth.rst, Throughput) pass bit for bit, with the last
       output 46,182, 45,407, 36,706 and 46,921 cycles after the last input
       beat. The last estimates of dft_full and dft_full_4port still leave
       15,604 and 14,378 cycles after the pilot symbol's last beat against
       about 13,000, set by the smoothing engines.

Per-user timing and the adaptive choice
---------------------------------------

These cases were raised by a reading of the changed plan after the second
build, with a small double-precision model of the edge extension. Each
row names the runs that cover the part of its fix that is built.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Four layers of one user on one comb-2 group, 48 PRBs, noiseless flat
       channel and a 1 us offset (0.377 rad a pilot). Despreading over four
       pilots with the ramp on leaked each port into the others at about
       -8 dB in all, and an extension re-spread with each port's ramp moved
       the kink to the wrap of the IDFT, so edge-segment EVM came near
       -14 dB.
     - Serious
     - The timing offset is measured per user over its ports. tce_ls removes
       the ramp of the group's first user before despreading and before the
       shared IDFT, other users keep only their relative ramp, and the
       extension is re-spread per port with its own code and relative ramp.
     - Despreading: ls_leak (four ports at 1 us, every port within -53.9 dB
       of the true channel against -6.0 to -8.6 dB with the ramp on) and
       stats_leak (one phase step of 1,966 on all four ports).
       timing_ports_linear passes with every port of two, three and
       four-port groups at comb 2, 4 and 8, offsets of 0.16 to 0.89 us,
       between -52.0 and -68.4 dB NMSE at the edge PRBs (EVM -53.9 dB).
       timing_ports_dft passes with the per-port extension (every port
       between -50 and -59 dB NMSE, EVM -53.0 dB). Before it, the mirrored
       sequence gave three and four-port groups -2 to -35 dB while every
       estimate was bit-exact.
       timing_ports_ped_a_linear and timing_ports_ped_a_dft cover the
       Pedestrian-A channel.
   * - A choice gated on Doppler has no measurement at a slot's first pilot
       symbol, so every user fell back to its default (6.7 dB worse than
       fixed DFT smoothing with pilots {0, 1, 2, 13} at -5 dB on
       Pedestrian-A 3 km/h). A bias table indexed by delay spread alone
       cannot choose right at both 12 and 144 PRBs.
     - Serious
     - The choice is by predicted MSE from SNR and delay spread, with a bias
       table indexed by estimator, comb factor, port count, allocation-size
       class and delay spread. Doppler is reported only.
     - Built (tce_finterp_select, EST_BIAS and EST_LMMSE_GAIN). The
       finterp unit runs and finterp_rule check every choice against a model
       of the rule. make adaptive-grid measures target 3 in double precision
       with the reset table on one-pilot slots at 2, 8, 12 and 144 PRBs and
       one to four ports, and it is still missed (doc/verification.rst).

Per-user timing ramp
--------------------

These cases were worked through the per-user ramp of doc/design/ls.rst
(Timing ramp removal) and doc/design/stats.rst (Timing ramp) before the RTL
was changed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Two one-layer users share a comb-2 group with offsets of +1 us and
       -1 us (phase steps 1,966 and -1,966). The first user's ramp comes
       off the pilots, so the second user's port despreads with 3,932 units
       (0.754 rad a pilot) still on it. Its estimate is scaled by
       |G(0.754)| (-3.4 dB) and it leaks into a port two shifts away at
       -11.3 dB, and at -4.0 dB into a port six shifts away.
     - Moderate
     - The leakage between users of different offsets is the specified
       limit, with its formula and a table of relative offsets against the
       shift spacing (doc/design/ls.rst, Users of different offsets in one
       group). The first user's ports are exact, and tce_fsmooth places the
       other user's window by its relative ramp.
     - timing_users_linear and timing_users_dft, two pairs of users on one
       group each, at relative offsets from the -30 dB columns (116 ns at
       comb 2 and 38 ns at comb 4).
   * - A four-port group at comb 8 with a 0.5 us offset. The correlation of
       despread estimates spans S = 32 subcarriers, so its angle is about
       3.0 rad, and noise or the channel's mean delay carries it past half a
       turn, which gives a phase step of the wrong sign.
     - Serious
     - The measurable range and the specified limit of 1 / (4 S x 30 kHz)
       are stated (doc/design/stats.rst, Measurable offsets), 0.26 us for a
       multi-port group at comb 8 and 1.04 us at comb 2.
     - timing_ports_linear and timing_ports_dft draw offsets up to the
       limit of each group.
   * - A rotation by a zero phase step still went through the table, whose
       value at angle zero is 32,767, so every value lost up to one unit,
       and the pre-read sequence of a one-port group no longer equalled the
       estimate of the normal pass.
     - Minor
     - A rotation with a zero step leaves the value unchanged, for the
       pilot, the relative rotation and the pre-read.
     - ls_seed1 to ls_seed6 give one user in eight a zero step and check
       every output bit for bit. dft_two_ports and dft_evm_timing check
       the comb sequence through the smoothed estimates.
   * - One sum per user needs the last estimates of all its ports. With two
       antenna groups, beats of group 0 and group 1 interleave with other
       ports, so a sum closed on the first port's last estimate would miss
       the others.
     - Minor
     - The sum is closed on the stream of port layers - 1. tce_ls sends the
       last estimates of a user's ports on one beat in lane order, and an
       assertion checks that they reach tce_stats_timing in port order.
     - stats_seed1 and stats_seed5 (beats in port and group order),
       stats_leak, and every top-level run with the assertion on.
   * - An unscheduled interferer as strong as the user, one user on 48 PRBs
       at comb 2 and eight antennas. The measurement takes in the
       interferer at full power, because it runs on LS estimates before any
       interference rejection, so the phase step has a random error of
       about 0.013 rad a subcarrier. That leaves about 0.15 rad across half
       a segment, which limits the SINR to about 21 dB and costs up to 9 dB
       of IRC gain.
     - Moderate
     - No cure fits the budget. Rejecting the interferer first needs the
       covariance, which needs the ramp, and measuring after the estimation
       pass would repeat the pass of every first pilot symbol. The error
       and its limit are stated (doc/design/stats.rst, Interference in the
       measurement).
     - irc_gain, whose model gives 27.7 dB of IRC SINR with the ramp
       measured through an interferer 6 dB below the user and 30.5 dB with
       the ramp known.
   * - A one-PRB user at comb 8 has one pilot a symbol. Summing over the
       user's ports does not help, because a multi-port group needs four
       pilots, so such a user has one port.
     - Moderate
     - None. The ramp stays on the estimates of such a user, as
       doc/design/stats.rst states.
     - evm_timing_one_pilot stays a known failure.

Per-port edge extension
-----------------------

These cases were worked through the per-port extension of
doc/design/fsmooth.rst while it was specified, and checked with the
double-precision model dv/unit/fsmooth/edge_model.py.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Four layers of one user at effective shifts 1, 3, 5 and 7 on one
       comb-2 group of 48 PRBs (P = 288, one sub-band of P_t = 360 from
       k0 = -36), noiseless flat channel. z carries port 1 with the relative
       code j^k. Mirroring sets z[-1] = z[1] = j h_1 where the code goes on
       as j^-1 h_1 = -j h_1, so at both edges the phase of every port but
       port 0 turns back. The model gave -22 to -24 dB over the allocation
       and -12 to -14 dB over the two PRBs at each edge, and -21 to -24 dB
       on Pedestrian-A.
     - Serious
     - A group of several ports is extended port by port. Block 0 (pilots 0
       to 3) despreads to A_1 = sum of J(-2k) z[k] = 4 h_1, because the
       other relative codes sum to zero over four pilots, and x(-1) is the
       sum over the ports of J(s'_p k) A_p / 4 at k = -1, which gives
       -j h_1 for port 1. The flat case is then exact up to rounding, and
       Pedestrian-A reaches -42 to -48 dB (edges -35 to -39 dB, against
       -37 dB for one port).
     - fsmooth_ports_c2, fsmooth_ports_c4 and fsmooth_ports_c8, with the
       edge PRBs checked on their own and an edge EVM below -40 dB on the
       flat channel.
   * - Four ports at comb 2 with cshift 0, 3, 6 and 9 on 52 PRBs
       (P_t = 360). The codes of shifts 3 and 1 (9 mod 8) have a period of
       8 pilots, and with an IDFT size that is not a multiple of the code
       period the window position s P_t / 8 falls between bins, so the
       window of step 4 cannot cut a port out without loss.
     - Minor
     - Such a group never reaches the unit. Validation rejects a shift above
       7 and two ports of different parity, so 0 and 3 are refused. In an
       accepted group the code of port 0 is removed, every relative shift
       is even, and the code period of 1, 2 or 4 pilots divides every
       P_t of the table (multiples of 24), so c = s' P_t / 8 is whole (for
       s' = 6 at P_t = 360, c = 270). Only a relative ramp has a
       fractional position, which is rounded to the nearest bin.
     - job_rules0 and job_rules1 (shift above 7, ports not orthogonal);
       fsmooth_ports_c2 with port 0 at every odd shift; the assertion
       that P_t is a multiple of 8 and every relative shift even in
       tce_fsmooth_ext.
   * - Two users on one comb-2 group at shifts 0 and 4, the second 1 us
       later than the first (relative phase step -1,966, 0.377 rad a
       pilot). Despreading under the relative ramp leaks the second port
       into the first port's block estimate, so the first port's
       extension points are off by that leakage. On a flat channel the
       first port fell from -43.8 dB with mirroring to -30.9 dB, while the
       second rose from -24.0 to -37.6 dB.
     - Moderate
     - No fix in this release. The leakage is that of despreading under a
       relative ramp, which the plan makes a specified limit against the
       shift spacing, and at 0.25 us both ports stay within 1.4 dB of
       mirroring over the allocation, and the second gains 4 dB at the
       edges. The
       limit is stated in doc/design/fsmooth.rst.
     - fsmooth_ports_users reports both ports at 0.25 us and 1 us.
   * - The extension is built per job before its IDFT, so a multi-port job
       with edge points holds the feed for (n + 1) X + (n + 2) B cycles.
       Four ports on one comb-2 group at 273 PRBs have two edges of 12
       points and four blocks each, about 190 cycles, and the widest edge
       of the table (57 points at 77 PRBs, 15 blocks, four ports) about
       380. A group of one port must not change at all.
     - Minor
     - dft_full_4port stood at 45,407 cycles against 53,000, so the build
       fits the budget. A group of one port takes no extension step and
       keeps the mirror path, so dft_full, dft_single and full_load_req
       are unchanged.
     - dft_full_4port, dft_full, dft_single and full_load_req with their
       figures; the one-port fsmooth runs unchanged.

Review of the changes after the third build
-------------------------------------------

One reviewer read the changed parts of the plan (the per-port means kept in
a window of eight open segments, and the rules that size each datapath to
its work) and worked the full-load cases through them step by step.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Users X (DFT smoothing) and Y (linear interpolation) share PRBs 0 to
       272. A pass that reads every user once in subcarrier order fills the
       window of eight segments with Y's estimates within about 192 cycles,
       while X's wait for a whole 1,728-point sub-band, so the read stops
       and the window never drains.
     - Serious
     - The pass reads the DFT-smoothed groups first (the pre-read) and then
       every user in subcarrier order, so tce_fsmooth has all its input
       before a linear estimate can wait on it.
     - full_load_req_mixed, the mix of full_load_req with the three-layer
       user on every PRB under DFT smoothing and the 15 one-layer users on
       the other offset under linear interpolation, passes with the last
       output 52,517 cycles after the last input beat on the RTL of
       09c8617.
   * - Four ports of one user on one comb-2 group at 273 PRBs. The 32
       forward DFTs of a sub-band run four at a time, so no segment closes
       before the last round, and with no place for the output of the first
       28 transforms the engines stall on ports 0 to 2 and the pass
       deadlocks.
     - Serious
     - tce_fsmooth keeps the smoothed estimates of a pass in a whole-pass
       output buffer and sends every port of a PRB together.
     - dft_full_4port and dft_single.
   * - MMSE-IRC at 273 PRBs with pilots {2, 11} under DFT smoothing. The
       covariance and noise sums form during the ring read, which ends
       about 3,500 cycles into the pass, while the segment means arrive up
       to 15,800 cycles later, and pilot 11 needs the sums and means of
       pilot 2. A window of means has nowhere to keep them.
     - Serious
     - The covariance and noise sums of every segment are kept over the
       slot, and the previous pilot symbol's means for Doppler. README
       (Known issues) gives the window of eight segments that tce_stats
       keeps for the means.
     - full_load_req_2_11, the mix of full_load_req in MMSE-IRC under DFT
       smoothing with pilots {2, 11}, every lane bit for bit against the
       model, so the weights of both pilot symbols are checked. It passes
       (last output 35,862 cycles after the last input beat, RTL of
       09c8617).
   * - The layout build kept RAM words sized for eight antennas and four
       layers, so its weight store and record queue tiled the same macros
       as the default build.
     - Moderate
     - RAM widths and depths, engine counts and the transform size limit
       follow the configuration struct.
     - lint-layout elaborates the layout build. Of the units, only tce_ras
       has a cell count at the layout build (``make pnr PNR_TOP=tce_ras``,
       31,569 cells, doc/synthesis.rst), so the sizing is not shown for the
       others.
   * - With fewer than four ports the solver's pace fills the queue of 64
       segment records about 730 cycles into a pass, so the estimate stream
       is held, and the mixed case of one user on 256 PRBs beside 17
       one-PRB users has 18 users, above the limit of 16.
     - Minor
     - The queue back-pressures the merge, which target 1 absorbs because
       the solver sets the pace. The mixed case has 15 one-PRB users.
     - dft_full and mix_256_b2b.
