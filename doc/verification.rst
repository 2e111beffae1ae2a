Verification
============

Tornio-CE is verified at the top level by a class-based testbench in dv/top
that drives every port of tce_top and checks every output against a
transaction-level reference model. The model is written from the interface
page, the microarchitecture page and the design pages of the units, never
from the RTL. A double-precision model in dv/model supplies the closed-form
oracles and the channel stimulus files.

Testbench
---------

The testbench is a set of plain SystemVerilog classes in the package
tce_tb_pkg. tb_top instantiates tce_top, connects its ports to the interface
tce_tb_if and binds one internal probe, the chan_est stream from tce_finterp
to tce_stats, by hierarchical reference.

.. list-table::
   :header-rows: 1

   * - Class
     - File
     - Function
   * - tb_axi_mem
     - tb_axi_mem.svh
     - AXI4 memory on m_axi with random ready and valid, configurable read
       and write latency, injected SLVERR and DECERR or extra delay on chosen
       address ranges, and checks of burst size, type, WLAST and 4 KB
       crossing
   * - tb_axil
     - tb_axil.svh
     - AXI4-Lite register driver with random skew between AW and W
   * - tb_iq_driver
     - tb_iq.svh
     - s_axis_iq driver with real symbol timing (SYMBOL_PERIOD, LATE_MARGIN),
       slot_tick at each slot boundary, and missing, duplicate, short, long,
       late and wrong-slot symbols; it counts every cycle in which tready is
       low out of reset
   * - tb_eq_sink
     - tb_mon.svh
     - m_axis_eq sink with random and periodic back-pressure
   * - tb_est_monitor
     - tb_mon.svh
     - Monitor of the chan_est probe
   * - tb_rec_monitor
     - tb_mon.svh
     - Reads the record ring from the memory model, checks the sequence
       numbers and frees entries through REC_RD_PTR as software would
   * - tb_gen
     - tb_gen.svh
     - Slot and user generator: random users on disjoint PRBs, comb factors
       2, 4 and 8 with every offset, allocation sizes from one PRB to the
       carrier, QPSK pilots of unit modulus, QPSK to 256-QAM data, flat,
       linear-in-frequency or tapped-delay-line channels per user and
       antenna, noise and timing offset
   * - tb_model
     - tb_model.svh
     - Descriptor validation, LS and linear interpolation (bit-accurate),
       beat structure of the output, and a double-precision MRC reference
   * - tb_dft_model, tb_fsmooth_model
     - tb_dft.svh
     - Bit-accurate tce_dft transform and DFT smoothing of a comb group
   * - tb_chain
     - tb_chain.svh
     - Bit-accurate timing ramp, segment mean, noise, solver and equalizer
       for single-layer users, giving every output lane and noise code
   * - tb_env
     - tb_env.svh
     - Builds the environment, writes descriptors and pilot sequences,
       pushes doorbells, and holds the scoreboards
   * - tb_suite
     - tb_suite.svh
     - The tests
   * - tb_dft_suite
     - tb_suite_dft.svh
     - The DFT smoothing tests, an extension of tb_suite

The user generator randomizes each user once with randomize() and sizes its
arrays afterwards. Sample-level draws use a xorshift generator seeded from
the +seed plusarg, so every run is repeatable. The design starts from random
state (--x-initial unique and +verilator+rand+reset+2).

Scoreboards
-----------

Every test runs these checks when its traffic has drained.

* Output stream. The beats of each slot and user are compared in order with
  the model: TID, TUSER slot, symbol and first subcarrier, TKEEP, TLAST, the
  flags, every lane bit for bit, and every noise scale code. A beat can only
  match a single slot and user, and the model orders a user's beats by
  symbol, then subcarrier, then layer, so a beat that crosses a tag or
  leaves the order fails.
* Estimate stream. Every chan_est transfer is compared bit for bit with the
  LS and interpolation model, including first, last and fault.
* Records. The records written to the ring are summed by code, slot and user
  and compared with the records the test expects, with their counts where
  the specification fixes them. An unexpected record fails the test.
* Sample accounting, in every run. Over the run, the samples sent plus
  those of data symbols that never arrived (missing symbols and the rest of
  short ones) must equal the equalized samples, the pilot samples, CNT_IDLE,
  CNT_DROPPED and the counts of the count records (REC_COUNT_NO_JOB left
  out, because its samples are in CNT_DROPPED too). Per slot, every sample
  of a data symbol inside an active user's allocation must be equalized or
  counted in a count record of that slot. An equalized sample is one whose
  RE has at least one output lane that is not a closing beat, erasures
  included. A pilot sample is one of a pilot symbol inside an active user's
  allocation, whether or not the symbol was stored. The counts start again
  after a hard reset, which clears the counters.
* Ports. Concurrent assertions in tb_top check that every output is quiet
  in reset and that m_axis_eq, m_axi and the s_axil responses hold their
  payload while stalled. The driver fails the test when s_axis_iq_tready is
  low out of reset.
* Watchdog. A test that runs past its cycle budget fails.

Fault tests run three slots with the same samples and no reset between
them: a fault-free slot, the slot with the fault, and a fault-free slot
again. The output of every user that the fault does not touch must be
identical, bit for bit, to the fault-free slot, and so must the whole third
slot. Both are also compared with the model, so a fault that changed an
untouched user in the same way in every slot would still fail. The beats of
a symbol that a symbol fault removes for every user are left out of the
comparison. The latency of every fault record is printed as the cycle of its
ring write minus the cycle stamp of its detection, and a latency above 2,000
cycles fails the run. The stamp is the design's own, so the symbol fault
runs, the software aborts, deadline and pilot_late also name the stimulus
event that settles their fault (the beat that decides a symbol, the ABORT
write, DEADLINE cycles after the slot's last beat, the first beat of the pilot
symbol). The detection stamp must then lie within 20 cycles of that event
and the ring write within 2,020 cycles. DMA errors, ECC errors and the
ring-full flush are measured from the stamp alone.

Flushes (abort_slot, deadline, ring_full, soft_reset) accept REC_COUNT_FLUSHED
records of the flushed slot without requiring them, and the sample
accounting then decides whether the counts are right.

Double-precision model
----------------------

dv/model/tce_model.py holds LS estimation, despreading over blocks of four
pilots, linear interpolation with edge extrapolation, segment means and MRC
in double precision, and Jakes-faded tapped delay lines for Pedestrian-A,
Vehicular-B and SUI-5 from Appendix A (Tables A.1 to A.3) of the
"Pilot-based uplink OFDMA channel estimation study". dv/model/check_model.py
checks the model against the noise-only MSE terms of section 5.3.1 of that
study. dv/model/make_cases.py writes the channel files in dv/tests/cases,
each of which names the script in its first line. Run them from the venv
that .ci/run creates::

    build/venv/bin/python dv/model/check_model.py
    build/venv/bin/python dv/model/make_cases.py

The top-level tests do not read the channel files yet.

Measurement accuracy
--------------------

The SNR and RMS delay spread of the measurement pass (doc/design/stats.rst,
SNR and delay spread) are integer approximations of a double-precision
formula on the same correlation sums. Their bias is stated against that
formula in double precision and against the SNR and delay spread of the
generated channel, per comb factor and channel model, with the run that
measured it. No figure has been measured yet, so the table is empty.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Against
     - Bias
     - Run
   * - snr
     - double-precision formula
     - not measured
     - none
   * - delay spread
     - double-precision formula
     - not measured
     - none

Tests
-----

Each test is one line of dv/top/runs.txt. Run one with
``python3 scripts/regress.py <run>``, or all with ``make test``.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
     - Checks and figures
   * - clean
     - 2 slots, 1 to 8 random users on a 32-PRB carrier, random pilot sets
     - all scoreboards
   * - back_to_back
     - 4 consecutive slots with different pilot sets
     - all scoreboards, two contexts in turn
   * - backpressure
     - 3 slots, m_axis_eq ready 60% with a 700-cycle stall every 3,000
     - all scoreboards
   * - linear
     - noiseless channel linear in frequency
     - every estimate on the line within 4 LSB, including extrapolated ones
   * - selective
     - 2 slots on Pedestrian-A taps, independent per user and antenna
     - all scoreboards
   * - comb_offset
     - D = 4 offset 1 and D = 8 offset 3, so pilots leave subcarriers below
       the first and above the last
     - extrapolation at both edges, bit for bit
   * - one_prb
     - 16 one-PRB users, every comb factor, including D = 8 users with a
       single pilot
     - all scoreboards
   * - mse_d2, mse_d4, mse_d8
     - flat Rayleigh channel per user, antenna and slot, noise sigma 0.01 at
       pilot amplitude 0.125, offset 0, 16 users of 2 PRBs, 4 pilot symbols
     - MSE at pilot, interpolated and extrapolated subcarriers over sigma^2/A^2
       against 1, (2D-1)/(3D) and (8D-1)/(3D), each within 5%
   * - evm
     - noiseless flat channel, 256-QAM, MRC
     - EVM below -40 dB
   * - evm_timing
     - as evm, with timing offsets up to 2 us
     - EVM below -40 dB
   * - latency
     - 273 PRBs, 8 antennas, 16 users, pilots {0, 1, 2, 13}
     - cycles from the slot's last input beat to its last output beat,
       against 53,000
   * - sym_missing, sym_duplicate, sym_short, sym_long, sym_late
     - one data symbol of the middle slot broken
     - records and counts, other symbols bit-identical
   * - pilot_missing, pilot_short, pilot_late_sym, pilot_duplicate
     - one pilot symbol broken
     - REC_PILOT_LOST per user, next slot bit-identical
   * - missing_resize
     - a data symbol missing, then a slot with new allocation sizes
     - records, both slots against the model
   * - no_job
     - a slot without a descriptor
     - REC_NO_JOB, REC_COUNT_NO_JOB with every sample, next slot
       bit-identical
   * - invalid
     - one job per whole-job rule, and one job whose users break the user
       rules one each
     - REC_JOB_INVALID, REC_USER_INVALID per user, valid users equalized
   * - desc_slverr, desc_decerr_retry
     - three failures (job dropped) or two failures (recovered by retry) on
       the descriptor
     - REC_DESC_ERROR or no record
   * - pilot_slverr, pilot_decerr
     - three failures on one user's pilot sequences
     - REC_PILOT_ERROR, the other users bit-identical
   * - record_slverr, record_decerr
     - three failures on the record ring
     - records written after the retry
   * - pilot_late
     - the last user's second pilot fetch delayed past its symbol
     - REC_PILOT_LATE, the other users bit-identical
   * - abort_user, abort_slot
     - ABORT written in mid-slot
     - REC_SW_ABORT_USER or REC_SW_ABORT_SLOT, closing beats, next slot
       bit-identical
   * - ecc_data, ecc_pilot
     - ECC_INJECT mode 2 on a data RE, or on both copies of a pilot RE
     - erasure flag and code 255 on exactly one lane, or REC_ECC_PILOT;
       CNT_ECC_UNCORR is 1
   * - ring_full
     - m_axis_eq stalled for two slots
     - REC_RING_FULL, the slot after the stall against the model
   * - deadline
     - DEADLINE set to 3,000 cycles and m_axis_eq stalled from symbol 6 of
       the middle slot until past its deadline
     - REC_DEADLINE, closing beats, next slot bit-identical
   * - pilot_long
     - a pilot symbol 7 beats too long
     - REC_SYM_LONG, every user equalized as in the fault-free slot
   * - desc_decerr, pilot_slverr_retry, record_decerr_retry
     - DECERR on every descriptor beat, and two failures that the retries
       recover on a user's pilots and on the record ring
     - REC_DESC_ERROR and REC_NO_JOB, or no record and every output
       bit-identical
   * - ecc_pilot_mirror
     - ECC_INJECT mode 2 on the main copy of a pilot RE
     - no record, every output bit-identical, CNT_ECC_CORR 1 and
       CNT_ECC_UNCORR 0
   * - pilots_2_11
     - pilots {2, 11} on a 32-PRB carrier, causal bit clear
     - all scoreboards, with causal hold where the ring need exceeds the
       build's ring
   * - late_pilots
     - pilots {9, 10, 11, 12} and {10, 11, 12, 13}
     - all scoreboards; on a ring too small for them the jobs are rejected
       whole and no ring-full flush occurs
   * - symbol_ranges
     - three users with different symbol ranges
     - all scoreboards, sample accounting
   * - hard_reset
     - rst_n with the memory peer reset in mid-slot, a register read and
       write from the first cycle after reset, then the same slot again
     - the slot after reset bit-identical to the slot before
   * - soft_reset
     - CTRL bit 1 in mid-symbol 7 of the middle slot with the peers running
     - IRQ_STATUS bit 6, the slot after it bit-identical, records and
       sample accounting of the flushed slot

DFT smoothing
-------------

The model of the DFT path is in dv/top/tb_dft.svh. tb_dft_model computes a
tce_dft transform from the Arithmetic section of doc/design/dft.rst, stage by
stage, with the same shifts, roundings and twiddle residues, so its output
and exponent match the engine bit for bit. It matched the engine on every
output of the six NumPy cases that tb_dft dumps with +test=numpy +dump=FILE.
tb_fsmooth_model plans each allocation's sub-bands from the rule of
doc/design/fsmooth.rst (Sub-band table), without reading the generated
table, and follows the seven steps of its Arithmetic section for every port
of a comb group: the mirrored extension, one IDFT per antenna, the window
length from the spacing of the group's shifts and FSMOOTH_WINDOW, the
window position from each port's shift and phase step, the forward DFT,
the kept range of each sub-band, and the ramp removal with the rotation
table of doc/design/eq.rst. A user is smoothed when its estimator is DFT and
it has at least D PRBs, and otherwise it gets the linear estimates, as
doc/design/ls.rst (DFT pre-read) states. The smoothed estimates then enter
the same statistics, solver and equalizer model as every other estimate, so
the output lanes of a smoothed user are compared bit for bit as well.

dv/model/check_dft.py is an independent double-precision version of the same
algorithm. It plans the sub-bands in Python, transforms with numpy.fft and
removes the ramp with exact cosine and sine at the angle that the rotation
table's index rule selects, so that only the fixed-point rounding separates
it from the block. It reads the
conjugate products z, the parameters of each pass and the estimates that
dft_numpy dumps and checks every estimate component. The bound is that of
doc/design/fsmooth.rst: 4 LSB rms over a pass and 24 LSB on any component.
You can also check the bit-accurate model alone: +dump_model makes
dft_numpy dump the model's estimates instead of the block's, and on the
stimulus of dft_numpy they stayed within 0.42 LSB rms and 1.6 LSB of the
double-precision model.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
     - Checks and figures
   * - dft_mixed
     - 3 slots of 3 to 6 users on a 48-PRB carrier, every second user with
       the DFT estimator, Pedestrian-A taps and timing offsets up to 1 us
     - all scoreboards, smoothed and linear users side by side
   * - dft_factor7, dft_factor13
     - 259 and 260 PRBs (three sub-bands, of 576 IDFT points at D = 2 and
       of 144 at D = 8) beside 7 and 13 PRBs at D = 4, on a 273-PRB carrier
     - all scoreboards, sub-band splits and overlap discard
   * - dft_one_prb
     - DFT users on fewer PRBs than their comb factor at D = 2, 4 and 8,
       beside the smallest smoothed allocations (n = D)
     - all scoreboards, linear estimates for the users below D
   * - dft_offset
     - D = 4 offsets 1 and 2 and D = 8 offset 5 on odd first PRBs, so the
       first and last pilots lie inside the allocation, FSMOOTH_WINDOW 300
     - all scoreboards, extrapolation by mirroring at both edges
   * - dft_noise
     - noise-only flat channel, 4 users of 32 PRBs at D = 2 a slot, sigma
       0.01 at pilot amplitude 0.125, the reset window
     - estimate MSE over sigma^2 against L / P_t = 54 / 216, within 5%
   * - dft_numpy
     - three users at D = 2, 4 and 8 on a six-tap channel with delays up to
       2.5 us, timing offsets up to 1.5 us
     - all scoreboards, and check_dft.py on the dumped estimates
   * - dft_single
     - one user on 256 PRBs at D = 2, pilots {0, 1, 2, 13}, full symbol
       rate
     - all scoreboards, cycles from each pilot symbol's last beat to its
       first complete segment and its last estimate, and the last output
       against 53,000 cycles
   * - dft_full
     - four users on the four combs of D = 4 over 273 PRBs, pilots
       {0, 1, 2, 13}
     - as dft_single, for the worst port mix of the budget
   * - dft_two_ports
     - two users on one comb, shifts 0 and 4, timing offsets +1 us and -1 us
     - all scoreboards
   * - dft_overrun
     - two users on one comb at D = 4, shifts 0 and 4, taps up to 6 us, so
       each user's delay spread runs past the 4.2 us window
     - all scoreboards

A realization in dft_noise is one flat channel coefficient of one user and
antenna in one pilot symbol, as in the MSE runs. runs.txt uses 2,048 of
them, and ``make dft-noise-full`` runs 20,480 outside make test.

The first and last times of dft_single and dft_full are taken on the chan_est
probe: the first segment is complete when the last estimate of the pass's
lowest two-PRB bundle has been taken, and the last time is that of the
pass's last estimate. They are compared with the budget of about 6,000 and
10,500 cycles (four ports) and 10,750 cycles for the first segment of one
user on 256 PRBs, but only the 53,000-cycle target fails a run.

dft_full, dft_two_ports and dft_overrun need users that share a PRB, which
validation refuses in this release (one layer a PRB), so they fail at their
first check and stay in dv/known_failures.txt until multi-layer PRBs land.

Other builds
------------

The same testbench runs on the reduced and the layout builds, from
dv/top_reduced and dv/top_layout, whose tb.f selects the build's file list.
The model takes the antennas, layers, PRBs and ring size from TCE_CFG.

.. list-table::
   :header-rows: 1

   * - Run
     - Build
     - Test
   * - reduced_clean, reduced_back_to_back, reduced_sym_missing,
       reduced_abort_user, reduced_soft_reset
     - reduced
     - clean, back_to_back, sym_missing, abort_user, soft_reset
   * - layout_clean, layout_backpressure
     - layout
     - clean and backpressure, with pilot sets that leave the 8-symbol ring
       two symbols to spare
   * - layout_sym_missing
     - layout
     - sym_missing
   * - layout_pilots_2_11
     - layout
     - pilots_2_11, whose ring need of 10 exceeds the ring, so the job runs
       with causal hold
   * - layout_late_pilots
     - layout
     - late_pilots, both jobs rejected whole on the 8-symbol ring

The ring need counts the data symbols before the first pilot, which wait for
it in both kinds of time interpolation, and a job whose first pilot symbol
plus two exceeds the ring is rejected whole (REJECT 6). The layout runs pick
pilot sets whose need leaves the 8-symbol ring two symbols to spare, and
layout_late_pilots checks that pilots {9, 10, 11, 12} and {10, 11, 12, 13}
are rejected, with REC_JOB_INVALID and the slot counted as a slot without a
job.

Cover points
------------

The tests cover these points by construction. They are not yet measured by
covergroups, so a change of a generator can lose one without a failure.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Runs
   * - comb factor 2, 4 and 8, every offset
     - clean, back_to_back, comb_offset, one_prb, mse_*
   * - extrapolation below the first and above the last pilot
     - comb_offset, mse_*
   * - a stream with a single pilot
     - one_prb
   * - one to four pilot symbols, first pilot at 0 and last at 13
     - clean, back_to_back, latency
   * - causal and bracketed time interpolation
     - clean, back_to_back
   * - both contexts in use at once
     - back_to_back, fault tests
   * - every symbol fault on a data and on a pilot symbol
     - sym_*, pilot_*
   * - every whole-job and user validation rule except REJ_PILOT_COUNT, which
       users on disjoint PRBs cannot reach
     - invalid
   * - SLVERR and DECERR on each read client and on record writes
     - desc_*, pilot_*, record_*
   * - record ring wrap
     - invalid, which writes about 125 records into a ring of 64

Results
-------

The table gives the last run of each top-level test, with the seeds of the
runs.txt files, from ``python3 scripts/regress.py`` over every run of
dv/top, dv/top_reduced and dv/top_layout on the tree of this page. Every
output lane and every estimate compared in the passing runs was
bit-identical to the model.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Figures
   * - clean, back_to_back, backpressure, comb_offset, one_prb, selective
     - pass
     - all lanes, noise codes, flags and estimates bit-exact
   * - linear
     - pass
     - every estimate within 4 LSB of the line, extrapolated ones included
   * - mse_d2, mse_d4, mse_d8
     - pass
     - each term within 2% of theory (see below)
   * - evm
     - pass
     - EVM -81.5 dB
   * - evm_timing
     - fails (known)
     - EVM -10.4 dB with offsets up to 2 us
   * - latency
     - pass
     - 28,908 cycles from the last input beat to the last output beat at
       273 PRBs, 8 antennas, 16 single-layer users, pilots {0, 1, 2, 13},
       against 53,000
   * - sym_missing, sym_duplicate, sym_short, sym_long, sym_late,
       pilot_missing, pilot_short, pilot_late_sym, pilot_duplicate,
       missing_resize, no_job, invalid
     - pass
     - records and counts as specified, sample accounting closed, other
       users and the next slot bit-identical
   * - pilot_long
     - fails (known)
     - a third of the estimates of the long pilot symbol are lost and the
       slot stalls until a ring-full flush
   * - desc_slverr, desc_decerr, desc_decerr_retry, pilot_slverr,
       pilot_decerr, pilot_slverr_retry, record_slverr, record_decerr,
       record_decerr_retry
     - pass
     - a failed record write is written after the ring is writable again
   * - pilot_late, abort_user, ecc_data, ecc_pilot, symbol_ranges,
       hard_reset
     - pass
     - other users and the next slot bit-identical, sample accounting
       closed
   * - abort_slot, deadline, ring_full, soft_reset
     - fail (known)
     - records, closing beats and the next slot as specified; the sample
       accounting of the flushed slot misses every sample that the flush
       removed
   * - ecc_pilot_mirror
     - pass
     - every output and record bit-identical, CNT_ECC_CORR 1 and
       CNT_ECC_UNCORR 0
   * - reduced_clean, reduced_back_to_back, reduced_sym_missing,
       reduced_abort_user
     - pass
     - as on the default build
   * - reduced_soft_reset
     - fails (known)
     - as soft_reset
   * - layout_clean, layout_backpressure, layout_sym_missing,
       layout_pilots_2_11
     - pass
     - as on the default build, with causal hold for pilots {2, 11}
   * - layout_late_pilots
     - pass
     - both jobs rejected whole, REC_JOB_INVALID and the slots counted as
       slots without a job

Every fault record of these runs was written within 34 cycles of its
detection stamp, apart from those of record_slverr and record_decerr, which
wait on purpose until the ring is writable again.

A realization in the MSE runs is one flat channel coefficient of one user
and antenna in one pilot symbol. The runs in runs.txt use 2,048 a comb
factor, and +realizations=20480 runs the full count, which is not part of
make test. The full count was run once with the seeds of runs.txt, and
every term was within 1.5% of theory:

.. list-table::
   :header-rows: 1

   * - D
     - Pilot
     - Interpolated
     - Extrapolated
   * - 2
     - 0.9995 (theory 1)
     - 0.4988 (theory 0.5000)
     - 2.5006 (theory 2.5000)
   * - 4
     - 0.9973 (theory 1)
     - 0.5815 (theory 0.5833)
     - 2.5475 (theory 2.5833)
   * - 8
     - 1.0041 (theory 1)
     - 0.6276 (theory 0.6250)
     - 2.6479 (theory 2.6250)

These runs checked 153,600 output lanes and 61,440 estimates each, all
bit-exact. A top-level run of clean through scripts/regress.py, with the
project's file lists and flags, built and passed. With comb
factor D and 30 kHz spacing, the pilot spacing leaves a timing offset
unambiguous up to 1/(2 D 30 kHz): 8.3 us for D = 2, 4.2 us for D = 4 and
2.1 us for D = 8.
