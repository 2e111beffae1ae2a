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
     - Monitor of the chan_est probe, which records the one or two
       estimates of each transfer in subcarrier order
   * - tb_rec_monitor
     - tb_mon.svh
     - Reads the record ring from the memory model, checks the sequence
       numbers and frees entries through REC_RD_PTR as software would
   * - tb_gen
     - tb_gen.svh
     - Slot and user generator: random users on disjoint PRBs, comb factors
       2, 4 and 8 with every offset, allocation sizes from one PRB to the
       carrier, and users placed by a test on shared PRBs with up to four
       ports each; QPSK pilots of unit modulus, QPSK to 256-QAM data on every
       layer, flat, linear-in-frequency, tapped-delay-line or faded channels
       per port and antenna, noise, timing offset and an unscheduled QPSK
       interferer
   * - tb_model
     - tb_model.svh
     - Descriptor validation, the ring need, LS estimates with cover and
       shift despreading over blocks of four pilots, timing ramp removal and
       linear interpolation, all bit-accurate
   * - tb_solver
     - tb_solve.svh
     - The joint MMSE-IRC solver of doc/design/solve.rst: the three
       candidates, Cholesky factors and their inverses, weights, noise and
       the selection with its fallback flags, on 128-bit integers
   * - tb_dft_model, tb_fsmooth_model
     - tb_dft.svh
     - Bit-accurate tce_dft transform and DFT smoothing of a comb group
   * - tb_chain
     - tb_chain.svh
     - Segment table, per-port timing ramp, residual noise with the ramp put
       back on the references, segment mean and spread, and the equalizer
       with time interpolation, ramp restoration and noise codes, giving
       every output lane of every layer
   * - tb_env
     - tb_env.svh
     - Builds the environment, writes descriptors and pilot sequences,
       pushes doorbells, and holds the scoreboards
   * - tb_suite
     - tb_suite.svh
     - The tests
   * - tb_meas
     - tb_meas.svh
     - Bit-accurate SNR and RMS delay spread of each user and pilot symbol,
       the same formulas in double precision, and the Doppler correlation of
       the segment means
   * - tb_est
     - tb_est.svh
     - Estimator choice from the measurements, thresholds and class map,
       multi-pilot averaging, per-bundle LMMSE, and LMMSE bank images
       designed for a uniform delay profile and written in the image format
   * - tb_report
     - tb_report.svh
     - Expected sounding reports and their check against memory, the
       segment numbering of the context, and the write order of the header
   * - tb_est_suite
     - tb_suite_est.svh
     - The estimator, bank, measurement and report tests
   * - tb_dft_suite
     - tb_suite_dft.svh
     - The DFT smoothing tests, an extension of tb_suite
   * - tb_release_suite
     - tb_suite_release.svh
     - Context release, the next job of a context after a fault, and
       validation of small comb groups. Its runs push each job only once no
       context is valid, so every job uses context 0, and close each slot
       with a tick of its own, so the release after every slot is checked
       through STATUS

The user generator randomizes each user once with randomize() and sizes its
arrays afterwards. Sample-level draws use a xorshift generator seeded from
the +seed plusarg, so every run is repeatable. The design starts from random
state (--x-initial unique and +verilator+rand+reset+2).

Scoreboards
-----------

Every test runs these checks when its traffic has drained.

* Output stream. The beats of each slot and user are compared in order with
  the model: TID, TUSER slot, symbol and first subcarrier, TKEEP, TLAST, the
  flags (fallback included), every lane bit for bit, and every noise scale
  code. A beat can only match a single slot and user, and the model orders a
  user's beats by symbol, then subcarrier, then layer, so a beat that
  crosses a tag or leaves the order fails. The beats that an aborted or
  flushed user sends before it stops are compared in the same way, the
  layer missing flag included, except for users that a pilot RE replaced by
  zero reaches, because which of their estimates used the zero depends on
  timing. The EVM of the model's own lanes against the data sent is
  printed as a check of the model itself.
* Estimate stream. Every chan_est transfer is compared bit for bit with the
  LS and interpolation model, per user, port and pilot symbol, including
  first, last and fault.
* Estimator choice. Every est_choice entry of tce_finterp that turns valid or
  changes is compared with the model's choice of doc/design/finterp.rst
  (Selection) for its slot, user and pilot index. The slot of an entry is
  ctx_cfg.slot of its context in the cycle it is written, because the
  entry itself carries no slot. The compared fields are the estimator,
  the reason, the bank, the spread class and the SNR band. The model takes
  the bit-accurate measurement of doc/design/stats.rst (SNR and delay spread)
  with its states, the noise gains computed from the rule, and the EST_BIAS,
  EST_LMMSE_GAIN and EST_RULE values that the test wrote, or the reset values
  of dv/tests/cases/est_rule.txt. An entry that never comes, or comes for a
  slot, user and pilot index the model does not expect, fails the run. The
  entries of a user in a slot that a fault disturbed are not compared, and
  may be missing. Where a slot number comes back in one run (after a reset)
  and one of its slots was disturbed, that user and pilot index is not
  compared in either slot, because the matching then relies on order.
* Records. The records written to the ring are summed by code, slot and user
  and compared with the records the test expects, with their counts where
  the specification fixes them. REC_FALLBACK records are expected where the
  model's solver falls back, one count for each segment and pilot symbol
  that falls back, since a fault record counts events. An
  unexpected record fails the test.
* Sample accounting, in every run. Over the run, the samples sent plus
  those of data symbols that never arrived (missing symbols and the rest of
  short ones) must equal the equalized samples, the pilot samples, CNT_IDLE,
  CNT_DROPPED, the counts of the count records (REC_COUNT_NO_JOB left out,
  because its samples are in CNT_DROPPED too) and the counts of
  REC_SYM_LONG, which are the samples of the beats beyond a long symbol's
  length. Per slot, every sample
  of a data symbol inside an active user's allocation must be equalized or
  counted in a count record of that slot. An equalized sample is one whose
  RE has at least one output lane that is not a closing beat, erasures
  included. A pilot sample is one of a pilot symbol inside an active user's
  allocation, whether or not the symbol was stored. The counts start again
  after a hard reset, which clears the counters.
* Sounding reports, in the runs that enable them. Every beat of every
  expected report is read back from memory and compared bit for bit with
  the model, every report write must land inside an expected report, the
  two header beats must be written after every other beat of their report,
  and CNT_REPORTS and CNT_REPORT_DROP must match. A run that leaves reports
  disabled fails on any report write.
* Ports. Concurrent assertions in tb_top check that every output is quiet
  in reset and that m_axis_eq, m_axi and the s_axil responses hold their
  payload while stalled. The probed chan_est stream must hold too, except
  that a flush of the estimate's context in the stall cycle or the next may
  drop it. The driver fails the test when s_axis_iq_tready is low out of
  reset.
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

dv/model/tce_model.py is a NumPy model of the estimation chain in double
precision, written from the design pages. It follows the block's algorithms
with every rounding, saturation and table left out:

* LS estimation with the cover and cyclic-shift code removed, and
  despreading over blocks of four pilots (doc/design/ls.rst);
* the timing ramp, measured at the user's first pilot symbol of the slot
  from the products of estimates one spacing apart (doc/design/stats.rst),
  removed before every estimator and put back on its output;
* linear interpolation with edge extrapolation, multi-pilot averaging over
  two-PRB bundles and per-bundle LMMSE with a bank matrix
  (doc/design/finterp.rst);
* DFT smoothing of doc/design/fsmooth.rst on the sequence of the DFT
  pre-read (doc/design/ls.rst), which carries neither the code nor the ramp
  of the group's first port: mirror extension, the sub-band rule, the window
  at the port's relative shift and timing offset, and the rotation back of
  the ramp and of the code value at each sub-band's first pilot;
* the SNR and delay spread of doc/design/stats.rst (SNR and delay spread) on
  the same correlation sums, and the adaptive choice of
  doc/design/finterp.rst (Selection) with the reset thresholds and class map,
  which estimate_user takes for an adaptive user as the block of this release
  does;
* the measurement states and the choice by predicted MSE with its bias table
  (measure_states, user_states and choose_by_mse), and comb groups of up to
  four ports of one user with the per-user ramp taken off before despreading
  and DFT smoothing with the per-port edge extension (estimate_group), which
  check_adaptive.py uses;
* segment means, and MRC, diagonal-noise MMSE and MMSE-IRC weights.

The model computes the LMMSE banks it uses itself, and a testbench that loads
banks into the block must take them from tce_model.design_banks(), so that
both hold the same matrices. Bank b is designed for the SNR and delay of its
class: -5, 5, 15 and 25 dB for SNR classes 0 to 3, and a two-sided
exponential delay profile of 0.1 us or 3.0 us for delay classes 0 and 1. The
coefficients are rounded to 14 fraction bits, as the block holds them.
dv/model/make_cases.py writes the same banks as dv/tests/cases/lmmse_banks.txt,
the 1,728 beats of the image of doc/interface.rst (LMMSE banks) in hex, one
beat a line, which a testbench can copy into memory before it loads the banks.

Channels
~~~~~~~~

The channels are the tapped delay lines of Appendix A (Tables A.1 to A.3) of
the "Pilot-based uplink OFDMA channel estimation study". Each tap of each
antenna fades on its own by a sum of 16 sinusoids with Jakes' spectrum, and
the gains are taken at the start of every symbol (35.7 us apart). The carrier
frequency is 3.6 GHz, so 3 km/h gives a Doppler of 10.0 Hz and 120 km/h gives
400.3 Hz, the tables' 10 Hz and 400 Hz. SUI-5 has no speed and keeps the 2 Hz
of Table A.3.

.. list-table::
   :header-rows: 1

   * - Case
     - Table
     - Doppler
   * - ped_a_3
     - Pedestrian-A
     - 10.0 Hz
   * - ped_a_120
     - Pedestrian-A
     - 400.3 Hz
   * - veh_b_120
     - Vehicular-B
     - 400.3 Hz
   * - sui_5
     - SUI-5
     - 2.0 Hz

dv/model/make_cases.py writes one channel file a case, faded_<case>.txt,
with the tap gains of each realization by symbol, tap and antenna. The files
in dv/tests/cases hold 12 realizations each, drawn with the seed named in
their first line. You regenerate them, or draw other seeds into another
folder, with::

    build/venv/bin/python dv/model/make_cases.py [--out DIR] [--realizations N] [--seed S]

Estimate MSE against the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The run faded plays a channel file through the whole block. Its carrier has
24 PRBs and three users of 8 PRBs at comb factors 2, 4 and 8, with random
comb offsets and codes and pilots on symbols 2, 5, 8 and 11. Every user takes
the next realization of the file. Each slot has one SNR, with the received
power held near a tenth of full scale (amplitude A = 0.1 / sqrt(1 + 1/SNR)
and noise sigma = A / sqrt(SNR)). The run checks every scoreboard as usual.
At its end it writes a dump of the users, pilot values, received pilot REs,
the bit-accurate model's phase steps, the users' timing offsets and every
chan_est transfer, and calls dv/model/check_faded.py on it. With
+max_offset=<seconds> each user also gets a timing offset drawn uniformly up
to that value, which the true channel includes.

The script runs the model on the same received samples and compares both
with the true channel of every pilot symbol. The block's estimates are put
back on their ramp with the phase step of the bit-accurate model, and the
model's with its own. The MSE is the mean of the squared error over every
subcarrier, antenna and pilot symbol, relative to unit channel power. A grid
point fails when the two MSEs differ by more than 0.25 dB, and so does a
stream with missing estimates. The SNR grid is -5 to 30 dB in steps of 5 dB.

make test runs faded_ped_a_3, faded_ped_a_120, faded_veh_b_120 and
faded_sui_5 at -5, 12.5 and 30 dB, one slot a point, on the files in
dv/tests/cases. ``make mse-grid`` runs every case at all eight points, four
slots a point, on 48 realizations a case drawn with seeds 1000 above those of
dv/tests/cases, and collects the points in build/mse_grid/results.tsv. Each
of its runs carries a fourth user with a group of GRID_GROUP_PORTS ports of
one user (four by default) at comb 2, whose points are kept apart under the
estimator's name with the suffix _group, so target 2 covers a faded
multi-port group too. It is not part of CI. GRID_POLICIES names the estimators (linear, averaging, dft,
lmmse and adaptive by default). An estimator that validation refuses
compares no estimate and fails its points. Every policy sees the same
realizations and noise, so dv/model/grid_summary.py then gives target 2 per
estimator and, where the grid holds the adaptive policy beside fixed ones,
target 3 per point from the block's own MSEs (adaptive at most 0.5 dB above
the better fixed estimator).

For a quicker look at target 3 on the block, ``check_faded.py --target3``
takes the dump of an adaptive faded run and runs the model's four fixed
estimators on the same received samples. A point fails when the block's
adaptive MSE is more than 0.5 dB above the better of them. The run
faded_adaptive_target3 passes that option with +target3.

Results over the whole grid
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The grid below was measured on the block at commit 61d1074 with ``make
mse-grid GRID_POLICIES="averaging lmmse adaptive linear dft"``: four slots a
point, 48 realizations a case on seed 1000 and a group of four ports at comb
2. A case and estimator took 3 to 24 minutes on the loaded machine, and the
grid took about 1 h 50 min in all. To finish in time, the loop of the target was
stopped after linear interpolation on veh_b_120, and the five remaining runs
(sui_5 under linear interpolation and every case under DFT smoothing) were
started side by side with the target's own command line into the same
folder. dv/model/grid_summary.py then read the collected points.

Each cell gives the MSE of the three one-port users of the block in dB, the
block's MSE minus the model's in parentheses, and the same difference for
the group of four ports. A point marked off misses target 2 (0.25 dB).

.. list-table:: Linear interpolation (make mse-grid)
   :header-rows: 1

   * - SNR (dB)
     - ped_a_3
     - ped_a_120
     - veh_b_120
     - sui_5
   * - -5
     - 3.86 (-0.001), group -0.001
     - 3.86 (-0.001), group -0.001
     - 4.15 (0.000), group -0.001
     - 4.35 (0.000), group -0.001
   * - 0
     - -1.16 (-0.001), group -0.001
     - -1.16 (-0.001), group -0.001
     - -0.25 (0.000), group -0.001
     - 0.59 (0.000), group -0.001
   * - 5
     - -6.18 (0.000), group 0.000
     - -6.18 (-0.001), group -0.001
     - -4.21 (0.000), group -0.001
     - -2.73 (0.000), group 0.000
   * - 10
     - -11.16 (0.000), group -0.001
     - -11.16 (-0.001), group 0.001
     - -6.28 (-0.001), group -0.001
     - -4.28 (0.000), group -0.001
   * - 15
     - -16.16 (-0.001), group 0.000
     - -16.15 (0.001), group -0.002
     - -6.83 (0.000), group -0.001
     - -4.05 (0.000), group -0.001
   * - 20
     - -21.18 (-0.001), group -0.001
     - -21.18 (-0.001), group 0.002
     - -8.27 (0.000), group 0.000
     - -5.24 (0.000), group 0.000
   * - 25
     - -26.16 (0.004), group 0.015
     - -26.16 (0.000), group 0.015
     - -8.02 (0.000), group 0.000
     - -5.24 (0.000), group 0.000
   * - 30
     - -31.00 (0.019), group 0.019
     - -31.02 (0.011), group 0.022
     - -7.36 (0.000), group 0.000
     - -4.32 (0.000), group -0.001

.. list-table:: Multi-pilot averaging (make mse-grid)
   :header-rows: 1

   * - SNR (dB)
     - ped_a_3
     - ped_a_120
     - veh_b_120
     - sui_5
   * - -5
     - -1.68 (-0.001), group 0.000
     - -1.59 (-0.001), group -0.001
     - -0.47 (0.000), group -0.001
     - -0.07 (0.000), group 0.000
   * - 0
     - -7.02 (0.000), group -0.001
     - -7.03 (-0.001), group -0.001
     - -4.27 (0.000), group -0.001
     - -1.14 (0.000), group 0.000
   * - 5
     - -12.21 (-0.001), group 0.001
     - -12.24 (0.000), group -0.001
     - -6.93 (0.000), group -0.001
     - -3.09 (0.000), group 0.000
   * - 10
     - -16.56 (0.000), group 0.000
     - -16.62 (-0.002), group -0.001
     - -7.19 (0.000), group -0.001
     - -3.77 (-0.001), group 0.000
   * - 15
     - -20.74 (-0.001), group -0.004
     - -20.76 (0.002), group 0.000
     - -6.99 (0.000), group -0.001
     - -2.12 (0.000), group 0.000
   * - 20
     - -23.16 (0.001), group 0.001
     - -23.39 (0.001), group 0.001
     - -8.22 (0.000), group 0.000
     - -3.65 (0.000), group 0.000
   * - 25
     - -24.62 (0.002), group 0.003
     - -25.11 (-0.001), group 0.002
     - -7.82 (0.001), group -0.001
     - -4.03 (-0.001), group 0.000
   * - 30
     - -25.46 (0.001), group 0.002
     - -25.50 (-0.001), group 0.003
     - -7.19 (0.001), group -0.001
     - -2.20 (0.000), group 0.000

.. list-table:: DFT smoothing (make mse-grid)
   :header-rows: 1

   * - SNR (dB)
     - ped_a_3
     - ped_a_120
     - veh_b_120
     - sui_5
   * - -5
     - 2.71 (-0.001), group -0.001
     - 2.70 (-0.001), group -0.001
     - 3.03 (-0.001), group -0.001
     - 3.46 (0.000), group -0.001
   * - 0
     - -2.30 (-0.001), group 0.000
     - -2.31 (-0.001), group -0.002
     - -1.25 (-0.001), group -0.001
     - 0.57 (0.000), group -0.001
   * - 5
     - -7.38 (0.000), group -0.001
     - -7.38 (-0.001), group -0.001
     - -5.11 (0.000), group -0.001
     - -2.42 (0.000), group -0.001
   * - 10
     - -12.18 (-0.001), group -0.001
     - -12.19 (-0.001), group 0.001
     - -6.85 (-0.001), group -0.001
     - -3.20 (-0.001), group 0.000
   * - 15
     - -17.20 (-0.002), group 0.000
     - -17.23 (0.002), group 0.000
     - -7.35 (0.000), group -0.001
     - -2.44 (0.000), group -0.001
   * - 20
     - -22.12 (0.000), group 0.005
     - -22.14 (0.002), group 0.000
     - -8.70 (0.000), group 0.000
     - -4.09 (0.000), group 0.000
   * - 25
     - -26.89 (0.002), group 0.011
     - -26.94 (0.002), group 0.023
     - -8.42 (0.000), group 0.000
     - -3.85 (0.000), group -0.001
   * - 30
     - -31.09 (0.020), group 0.030
     - -31.26 (0.008), group 0.029
     - -7.87 (0.000), group -0.001
     - -2.63 (0.000), group -0.001

.. list-table:: LMMSE (make mse-grid)
   :header-rows: 1

   * - SNR (dB)
     - ped_a_3
     - ped_a_120
     - veh_b_120
     - sui_5
   * - -5
     - -2.19 (0.000), group -0.001
     - -2.27 (0.000), group -0.001
     - -1.97 (0.000), group -0.001
     - -0.83 (0.305, off), group 0.000
   * - 0
     - -4.98 (-0.075), group -0.001
     - -5.13 (0.000), group -0.001
     - -3.38 (0.000), group -0.001
     - -1.68 (0.023), group -0.001
   * - 5
     - -8.84 (0.000), group -0.001
     - -8.78 (0.000), group 0.000
     - -5.61 (0.041), group 0.000
     - -3.65 (0.000), group -0.001
   * - 10
     - -12.10 (0.437, off), group 0.001
     - -12.37 (0.331, off), group 0.000
     - -6.10 (0.000), group -0.001
     - -4.01 (-0.114), group 0.000
   * - 15
     - -17.82 (0.001), group 0.002
     - -16.29 (3.403, off), group 0.000
     - -5.90 (0.000), group 0.000
     - -3.88 (0.000), group 0.000
   * - 20
     - -19.95 (3.576, off), group 0.003
     - -23.59 (0.004), group 0.002
     - -6.96 (0.000), group 0.000
     - -5.18 (0.000), group 0.000
   * - 25
     - -27.82 (0.002), group 0.026
     - -21.27 (6.584, off), group 0.025
     - -6.96 (-0.003), group 0.000
     - -4.30 (-0.025), group 0.000
   * - 30
     - -32.66 (0.028), group 0.019
     - -32.78 (0.020), group 0.012
     - -6.11 (0.000), group -0.001
     - -3.98 (0.000), group -0.001

.. list-table:: The adaptive choice (make mse-grid)
   :header-rows: 1

   * - SNR (dB)
     - ped_a_3
     - ped_a_120
     - veh_b_120
     - sui_5
   * - -5
     - -2.24 (0.000), group -0.001
     - -2.42 (0.000), group -0.001
     - -1.98 (0.000), group 0.000
     - -0.81 (0.216), group 0.000
   * - 0
     - -6.56 (-0.273, off), group -0.001
     - -6.66 (-0.003), group 0.000
     - -3.80 (0.000), group -0.001
     - -1.72 (0.012), group 0.000
   * - 5
     - -11.21 (-0.005), group -0.001
     - -11.44 (-0.001), group -0.001
     - -6.59 (0.029), group 0.000
     - -3.70 (0.049), group -0.001
   * - 10
     - -15.68 (0.047), group 0.003
     - -16.01 (0.007), group -0.002
     - -7.32 (0.000), group -0.001
     - -4.59 (-0.057), group -0.001
   * - 15
     - -18.73 (0.001), group 0.000
     - -19.23 (0.017), group 0.000
     - -7.26 (0.000), group 0.000
     - -3.65 (0.000), group 0.000
   * - 20
     - -22.50 (-0.002), group -0.084
     - -22.88 (-0.199), group 0.003
     - -8.45 (0.000), group 0.000
     - -4.87 (0.000), group 0.000
   * - 25
     - -26.03 (0.055), group 0.390, off
     - -26.13 (0.105), group 0.025
     - -8.22 (0.000), group 0.000
     - -4.91 (-0.008), group -0.001
   * - 30
     - -31.24 (0.129), group -4.705, off
     - -31.26 (0.013), group -1.698, off
     - -7.56 (-0.001), group -0.001
     - -3.77 (-0.005), group -0.001

Linear interpolation, averaging and DFT smoothing meet target 2 at every
point, one port and group, within 0.030 dB. The points that miss it are
these. At all of them except the LMMSE point of sui_5, the block's choices
and estimates equal the bit-accurate model, so the difference lies between
the bit-accurate and the double-precision measurement.

* LMMSE on ped_a_3 at 10 and 20 dB and on ped_a_120 at 10, 15 and 25 dB
  (0.33 to 6.58 dB). At each, one user at D = 8 has a delay spread of 7.5
  to 7.9 units in double precision, which the block reads as 8 whole units.
  n = 64 then gives spread class 2 and a bank of the 3 us design where the
  model takes class 1 and the 0.1 us design. The 3 us banks at D = 8 give
  -4 to -6 dB MSE on Pedestrian-A at every SNR, so that one pilot symbol
  moves the point by up to 6.6 dB.
* LMMSE on sui_5 at -5 dB (0.31 dB). Two users read a low SNR, which
  tce_stats reported as high at 61d1074, so the block took bank 6 where the
  model takes bank 0. With the SNR state fixed (commit 4ba4645), the same
  run gives -1.13 dB against -1.13 dB, and the adaptive run of sui_5 agrees
  at every point (the target's command lines on commit 2ed8aba).
* Adaptive, one port, on ped_a_3 at 0 dB (-0.27 dB). The double-precision
  choice takes exact measurements and noise gains and differs from the
  block's near a tie, as in faded_adaptive.
* Adaptive group on ped_a_3 at 25 and 30 dB and on ped_a_120 at 30 dB (up
  to 4.71 dB). The model was at fault (Adaptive choice of the model,
  below). These group figures come from check_faded.py with the group's
  choice by predicted MSE, run again on the dumps of the grid. At 61d1074
  the check chose a group's estimator by the class map of an earlier rule,
  which put the failing group points at 15, 20 and 25 dB on ped_a_3 and at
  10, 15 and 20 dB on ped_a_120 (worst 1.78 dB).

Target 3 on the block compares the adaptive MSE of the one-port users with
the best of the block's four fixed estimators at the same point, because
grid_summary.py does not pair the group points. 13 of the 32 points lie
more than 0.5 dB above it, and the worst is 2.01 dB (ped_a_3 at 15 dB). On
Pedestrian-A the choice takes linear interpolation or LMMSE where averaging
or LMMSE with another bank is better, which agrees with the misses of the
bias table in double precision (Adaptive selection in double precision).
Each cell gives the excess in dB and the better fixed estimator.

.. list-table:: Target 3 on the block, adaptive MSE above the better fixed estimator in dB (make mse-grid)
   :header-rows: 1

   * - SNR (dB)
     - ped_a_3
     - ped_a_120
     - veh_b_120
     - sui_5
   * - -5
     - -0.05 (lmmse)
     - -0.14 (lmmse)
     - -0.01 (lmmse)
     - 0.02 (lmmse)
   * - 0
     - 0.45 (averaging)
     - 0.38 (averaging)
     - 0.47 (averaging)
     - -0.04 (lmmse)
   * - 5
     - 0.99 (averaging, off)
     - 0.80 (averaging, off)
     - 0.35 (averaging)
     - -0.05 (lmmse)
   * - 10
     - 0.88 (averaging, off)
     - 0.61 (averaging, off)
     - -0.12 (averaging)
     - -0.31 (linear)
   * - 15
     - 2.01 (averaging, off)
     - 1.54 (averaging, off)
     - 0.09 (dft)
     - 0.41 (linear)
   * - 20
     - 0.66 (averaging, off)
     - 0.71 (lmmse, off)
     - 0.25 (dft)
     - 0.37 (linear)
   * - 25
     - 1.80 (lmmse, off)
     - 0.81 (dft, off)
     - 0.20 (dft)
     - 0.33 (linear)
   * - 30
     - 1.41 (lmmse, off)
     - 1.52 (lmmse, off)
     - 0.31 (dft)
     - 0.55 (linear, off)

Model checks
~~~~~~~~~~~~

dv/model/check_model.py checks the model itself and runs in CI:

* the noise-only MSE of linear interpolation at pilots, interpolated and
  extrapolated subcarriers against the terms of section 5.3.1 of the study,
  within 5%;
* the noise of DFT smoothing against the study's L/M, within 5%;
* the MSE of DFT smoothing of a one-port user on a noiseless Pedestrian-A
  channel of 8 PRBs at comb factor 2, below -35 dB at timing offsets of 0,
  0.25 and 1 us and every cyclic shift;
* noiseless flat-channel 256-QAM EVM below -40 dB through MRC, MMSE and
  MMSE-IRC, with timing offsets of 0, 0.8 and -2.0 us at comb factor 4, and
  through MMSE-IRC with one co-channel interferer in the covariance.

dv/model/check_adaptive.py compares the adaptive choice by predicted MSE of
doc/design/finterp.rst (Selection) with the better fixed estimator over the
grid in double precision. It is not part of CI. A grid point is a case, an
SNR, an allocation of 12 or 144 PRBs and one, two or four ports of one user
on one comb group. Its realizations take comb factors 2, 4 and 8 in turn,
with a random comb offset and random orthogonal shifts, and each is one pilot
symbol of its own, so every choice is made on a slot's first pilot symbol as
in a slot with one pilot symbol. Every realization is measured by the
second-difference SNR and the lag S and 2S delay spread of
doc/design/stats.rst with their states (tce_model.measure_states), combined
over the user's ports, and the choice takes the noise gains of the rule
computed from its definition, the LMMSE bank of the rule and the bias
table of dv/tests/cases/est_rule.txt, quantized as the registers hold it.

The reset values of EST_BIAS and EST_LMMSE_GAIN in dv/tests/cases/est_rule.txt
are generated by the same script (``make adaptive-table``) on seed 1, 18
realizations a point, over the four cases, -5 to 30 dB and allocations of 2,
8, 12 and 144 PRBs, so that every size class holds realizations. Each bias
byte is the mean MSE of its estimator on the noiseless samples of the
realizations of its cell. Because every estimator is linear in its input,
that is exactly the part of the MSE above the noise term. A cell that no
realization reaches takes the nearest spread class, then the nearest size
class, of the same comb and port class. Each LMMSE gain is that of the
corresponding matrix of tce_model.design_banks(). ``make adaptive-grid``
measures these values on seeds 2, 5 and 6, which the derivation did not use,
and the run adaptive_model of make test measures a subset of 24 points on
seed 9.

Adaptive selection in double precision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The choice by predicted MSE misses target 3 in double precision, before any
fixed-point effect. The worst excess is the largest amount by which the
adaptive MSE exceeds that of the better fixed estimator at one point. Every
row was measured at commit 1b593d6 with ``check_adaptive.py --realizations
18 --seed 2 5 6 --cache build/adaptive_grid``, with ``--derive-seed`` and
``--method`` as given, and ``--bank-class`` where the LMMSE bank takes its
delay class from spread class 2 or 3 instead of the delay spread of the
rule, on seeds that its derivation did not use. Those rows score the
choice in double precision. The first row and the last two were measured
after the model took the scoring of the rule (Adaptive choice of the model),
the first with ``make adaptive-grid``. The run adaptive_model gives 1.46 dB
over its 24 points on seed 9 with the same reset values, with either
scoring.

.. list-table:: Worst excess in dB and points above 0.5 dB of 192, per seed (check_adaptive.py, 18 realizations a point)
   :header-rows: 1

   * - Derivation (--method)
     - Derivation seeds
     - LMMSE bank
     - Seed 2
     - Seed 5
     - Seed 6
   * - noiseless (the reset values)
     - 1
     - delay spread 64 units or more
     - 1.59 (41)
     - 1.71 (40)
     - 1.85 (34)
   * - noiseless
     - 1
     - spread class 2 or 3
     - 1.59 (45)
     - 2.19 (42)
     - 2.15 (40)
   * - noiseless-high
     - 1
     - 2 sb + (sc >= 2)
     - 2.90 (26)
     - 2.46 (25)
     - 2.39 (23)
   * - lmmse-high
     - 1
     - 2 sb + (sc >= 2)
     - 1.89 (34)
     - 2.48 (31)
     - 1.71 (26)
   * - excess
     - 1
     - 2 sb + (sc >= 2)
     - 5.37 (52)
     - 5.50 (51)
     - 4.62 (47)
   * - fit
     - 1, 3, 4
     - spread class 2 or 3
     - 1.25 (13)
     - 1.52 (14)
     - 1.64 (10)
   * - fit
     - 1, 3, 4
     - delay spread 64 units or more
     - 1.16 (10)
     - 1.52 (9)
     - 1.64 (8)
   * - noiseless, a table for each SNR band
     - 1
     - delay spread 64 units or more
     - 1.59 (17)
     - 1.52 (17)
     - 1.64 (13)
   * - noiseless, a table for each SNR band
     - 1, 3, 4
     - delay spread 64 units or more
     - 1.59 (17)
     - 1.52 (17)
     - 1.64 (13)

The noiseless method takes each bias byte from the mean noiseless MSE of its
cell, noiseless-high does so over the realizations measured at 10 dB or
more, lmmse-high does so for the LMMSE byte alone, and excess takes the noisy
MSE less the rule's noise term at the measured SNR. The fit method starts
from the noiseless table and sweeps every byte of every cell over 0 to 254
in steps of 2, three times, keeping the value that lowers the sum over the
derivation points of max(0, e - 0.2)^2 + 0.01 e, with e the excess of the
point in dB. The best figure against the 0.5 dB of target 3 is therefore a
worst excess of 1.16, 1.52 and 1.64 dB on seeds 2, 5 and 6, with the table
fitted on seeds 1, 3 and 4 and the bank rule of the block. With it, one-port users miss at 2, 2 and 1 points (worst 0.68, 0.95
and 0.92 dB), and groups of two or four ports at 8, 7 and 7 (worst 1.16,
1.52 and 1.64 dB). The reset values stay those of the noiseless method,
because no fitted table meets the target.

The last two rows take one table of bias bytes for each SNR band of the
measured SNR (``--bias-bands``, 384 cells of the noiseless method), so that
the LMMSE byte belongs to the bank of its band and a channel that reads a
high SNR is not averaged with one whose curvature reads as noise. They were
measured with ``check_adaptive.py --realizations 18 --derive-seed 1 --method
noiseless --bias-bands --seed 2 5 6 --cache build/adaptive_grid``, and with
``--derive-seed 1 3 4``. With a table derived on seed 1, 9, 9 and 5
one-port points stay off on seeds 2, 5 and 6 (29, 28 and 25 with the reset
values), worst 1.41 dB. All of them lie on SUI-5 at 10 to 30 dB except one
Pedestrian-A point of seed 5 (0.52 dB). The groups keep 8 misses on every
seed, with the same worst excess as the fitted table. The rule
therefore does not meet target 3 either, and the reset values and the rule
of doc/design/finterp.rst are unchanged.

The misses that remain lie where both measurements read the same for
channels that need different estimators, so no bias table can separate them:

* Groups of several ports on Pedestrian-A at 20 to 30 dB. The SNR of a group
  is measured on its despread estimates, 4D apart, where the curvature of
  the channel counts as noise. At D = 8 it reads about 11 to 15 dB whatever
  the SNR from 20 dB up, and at D = 4 it rises only from about 17 to 21 dB
  between 20 and 30 dB. Linear interpolation is the better estimator at
  20 dB and DFT smoothing at 30 dB (two ports on 144 PRBs, seed 2: -25.54
  against -23.30 dB, and -29.30 against -30.03 dB), and the realizations
  that decide it cannot be told apart.
* One port on SUI-5 from 10 to 30 dB. Its taps at 5 and 10 us alias at every
  comb factor, so it reads an SNR of about -3 to 8 dB and a delay spread
  from 0 to over 100 units, as Pedestrian-A does from -5 to 5 dB. Linear
  interpolation is better by about 2 dB on SUI-5, and averaging by about
  6 dB on Pedestrian-A.

Target 3 on groups therefore needs a group SNR that does not saturate, which
is a change to the measurement of doc/design/stats.rst, not to the choice.

LMMSE bank and the delay spread in whole units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block takes the bank of the long delay from a delay spread of 64 units
(0.52 us) or more, or a delay spread flagged high (doc/design/finterp.rst,
Selection). A delay class from spread class 2 or 3 would fall at n = 64,
which is a delay spread of 8 units at D = 8, where Pedestrian-A reads about
4 to 8 units, so the bank would follow the rounding of the reading.
``check_adaptive.py --rounded-spread`` reads the double-precision delay
spread rounded to whole units, as the block does, and gives how far the
fixed LMMSE MSE of the one-port points moves. With the rule of the block it
moves by at most 0.00, 0.00 and 0.07 dB on seeds 2, 5 and 6, and with
``--bank-class`` by up to 12.10, 0.31 and 7.57 dB (7, 1 and 6 of 64 points
by more than 0.25 dB). Against ``--bank-class``, the rule of the block also
lowers the MSE of the fixed LMMSE estimator over the one-port points of the
three seeds by 1.10, 1.12, 1.44 and 0.29 dB on average on ped_a_3,
ped_a_120, veh_b_120 and sui_5, and raises it at no point by more than
0.23 dB. The LMMSE results of ``make mse-grid`` above were measured with
the class rule. These figures are those of 1b593d6. The model's choice now
reads the delay spread in whole units itself (Adaptive choice of the
model), so ``--rounded-spread`` no longer moves any point.

``make mse-grid`` with every estimator, run with the bank rule of 1b593d6 on
the tree of 1eb63be and the same bank rule in the bit-accurate model, gives
the following. Linear interpolation, averaging, DFT smoothing and LMMSE meet
target 2 at every point, one port and group, within 0.084 dB. The adaptive
choice misses it at three points: one port on ped_a_120 at 15 dB
(-0.373 dB), and the group at 30 dB on ped_a_3 (-4.665 dB) and ped_a_120
(-0.748 dB). Target 3 on the block, compared as above, misses at 14 of the
32 points, worst 2.16 dB on ped_a_3 at 15 dB: at 0 to 30 dB on ped_a_120
except 5 dB, at 10 to 30 dB on ped_a_3, and at 15, 20 and 30 dB on sui_5
(0.53 to 0.66 dB). Vehicular-B meets it at every point (at most 0.42 dB).

Adaptive choice of the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adaptive misses of target 2 came from the double-precision model, not
from the block. With sounding reports enabled in a faded run, every port of
the four-port group reported the delay spread and SNR that the model reads,
within the rounding of the fields (the model's 8.14 to 8.54 units were
reported as 8 and 9). Such a group falls in spread class 2, where the reset
bias bytes of its four estimators are equal and lie more than 24 dB above
every noise term, so the power sum adds nothing in 1/16 dB. The rule of
doc/design/finterp.rst then gives the same score to all of them and takes linear interpolation, the lowest
code. The model added the terms exactly, so averaging won by a few
thousandths of a dB. tce_model.choose_by_mse now reads the SNR in 1/16 dB
and the delay spread in whole units, as est_meas holds them, and scores with
the table gains, the power sum table SP and the tie rule of the page.

The points were run again with the command line of ``make mse-grid``
(adaptive, GRID_SLOTS = 4, four-port group, the channel files of seed 1000),
narrowed to two SNR points each with +snr_first, +snr_step and +snr_count.
The whole grid was not run again.

.. list-table:: Adaptive runs after the model fix, block MSE minus model MSE in dB (check_faded.py)
   :header-rows: 1

   * - Case
     - SNR (dB)
     - One port
     - Group of four ports
   * - ped_a_3
     - 25
     - 0.029
     - 0.007
   * - ped_a_3
     - 30
     - 0.077
     - 0.027
   * - ped_a_120
     - 15
     - -0.112
     - 0.000
   * - ped_a_120
     - 30
     - 0.019
     - 0.041

IRC gain against an interferer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

dv/model/irc_gain.py writes dv/tests/cases/irc_interferer.txt for the run
irc_gain. One user of one layer has a flat channel over 48 PRBs at comb 2,
offset 0, pilots on symbols 2 and 11, amplitude 0.125 and noise sigma 0.01
(31 dB SNR on each antenna). An unscheduled interferer sends a fresh QPSK
symbol on every RE of every symbol at amplitude 0.0625 through a channel of
its own, 16 dB above the noise on each antenna. Both channels are drawn once
with a fixed seed and scaled to unit mean gain, and the file holds them.

The script models the same algorithms in double precision over 200 slots: LS
estimates, the timing ramp measured at the first pilot symbol and removed,
linear interpolation, the statistics' reference, residuals with the ramp put
back and free REs taken whole, the covariance and noise summed over the pilot
symbols so far, the weights of solver pass 0 (MMSE-IRC with a loading of 1/16
of the noise but at least 2^-30, or diagonal-noise MMSE), linear time
interpolation of the weights and the ramp restored on the output. The
post-equalization SINR of a slot is fitted from its lanes and the symbols
sent, and the gain is the IRC SINR minus the MMSE SINR of the same samples.
The file holds the mean gain, its spread over slots, the number of slot pairs
the run averages and the tolerance, three times the spread of that average
rounded up to 0.1 dB and at least 1 dB.

The run sends each slot twice, first with the user in MMSE-IRC and then the
same samples with the user in MMSE, checks both against the bit-accurate
model, fits the SINR of each slot from the block's output, and fails when the
mean gain over the pairs lies outside the tolerance of the file's mean.

The timing ramp is measured from LS estimates that carry the interferer, so
its error grows with the interferer's power, and the script also reports the
two SINRs with the ramp left unmeasured. The figures are in Results.

Measurement accuracy
--------------------

The SNR and RMS delay spread of the measurement pass (doc/design/stats.rst,
SNR and delay spread) are integer approximations of a double-precision
formula on the same correlation sums. The run meas_bias measures their bias
in the top-level model (tb_meas), whose values the sounding report must
match bit for bit. For each allocation size of 1, 2, 4, 8, 16 and 32 PRBs
and each nominal SNR of 0, 10, 20 and 30 dB it draws slots on a 32-PRB
carrier with pilots {2, 11} and up to 8 users of that size side by side,
with comb factors 2, 4 and 8 in turn and two-tap channels (0, 0.2, 0.5 and
1 us between equal taps), 32 measurements a cell. It writes every
measurement with its LS estimates to one dump per size
(build/meas_bias_<size>.dump), and dv/model/check_meas.py evaluates the
measurement of the double-precision model (tce_model.measure_states) on the
same estimates and prints the bias per comb factor, spread and noise level.
The bias against the channel uses the mean SNR per antenna and pilot RE of
the generated taps. A measurement whose state is not valid is left out of
the means and counted.

check_meas.py also checks every measurement on its own and fails the run on
any of these:

* an SNR state that differs from double precision, unless the
  double-precision SNR lies within 0.1 dB of -20 or 50 dB;
* a delay spread state that differs;
* an SNR more than 0.2 dB from double precision where both are valid and the
  double-precision SNR is below 30 dB (above it the noise term is a small
  difference of large sums, which the magnitude steps move);
* a delay spread more than 3% plus one unit from double precision where both
  are valid.

The block's own values leave it in the sounding report, which the report
scoreboard compares bit for bit with the model, so the meas_* runs with
reports on check the block against double precision through the model.
These bounds are the verification's own, not the specification's.

.. list-table:: SNR bias against the double-precision formula, in dB (meas_bias)
   :header-rows: 1

   * - Allocation
     - 0 dB
     - 10 dB
     - 20 dB
     - 30 dB
   * - 1 PRB
     - -0.000
     - -0.000
     - -0.001
     - -0.006
   * - 2 PRBs
     - +0.006
     - -0.009
     - +0.012
     - +0.007
   * - 4 PRBs
     - -0.004
     - -0.005
     - -0.000
     - +0.011
   * - 8 PRBs
     - +0.002
     - -0.003
     - +0.007
     - +0.010
   * - 16 PRBs
     - -0.004
     - +0.001
     - +0.008
     - +0.007
   * - 32 PRBs
     - +0.011
     - -0.003
     - -0.006
     - +0.007

The largest group mean that dv/model/check_meas.py prints against the
double-precision model is 0.090 dB for the SNR (8 PRBs) and 0.76 units for
the delay spread (1 PRB), over groups of 2 to 4 measurements.

.. list-table:: SNR bias against the generated channel, in dB, and measurements without a finite value out of 32 (meas_bias)
   :header-rows: 1

   * - Allocation
     - 0 dB
     - 10 dB
     - 20 dB
     - 30 dB
   * - 1 PRB
     - -0.07 (12)
     - -1.50 (11)
     - -2.65 (22)
     - -12.97 (20)
   * - 2 PRBs
     - +0.13 (2)
     - -0.16 (3)
     - -1.93 (12)
     - -11.52 (13)
   * - 4 PRBs
     - -0.32 (0)
     - +0.32 (0)
     - +1.02 (8)
     - -3.87 (18)
   * - 8 PRBs
     - -0.09 (0)
     - +0.22 (0)
     - +0.64 (3)
     - -4.40 (9)
   * - 16 PRBs
     - -0.02 (0)
     - +0.04 (0)
     - -0.46 (0)
     - -0.05 (6)
   * - 32 PRBs
     - +0.13 (0)
     - -0.28 (0)
     - -0.73 (0)
     - -3.81 (6)

At 1 PRB about a third of the measurements are at comb factor 8, which has
no triple and always reads -2048. The cells hold 10 to 32 measurements, so a
single wide-spread user moves a cell by a few dB at 30 dB.

The integer arithmetic adds almost nothing to the formula. The formula
itself reads the SNR low on small allocations at high SNR, most at comb
factor 8 and wide spread, because the noise term 3 Q0 - 4 a1 + a2 is then a
small difference of large, noisy sums. With few triples the difference can
also reach zero or below, and the SNR then reads 2047 (+127.9 dB). The run
est_adaptive shows such cases (slot 0 user 2, at comb factor 4 and noise
sigma 0.04, reads +127.9 dB at its first two pilot symbols and 8.4 and
6.3 dB at the next two).

The unit testbench in dv/unit/stats checks the block's own est_meas bit for
bit against its model and also computes the formula in double precision for
every stream. The SNR is compared there only where the double-precision
value lies between -5 and 30 dB, and the delay spread only where a1 > a2.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Run
     - Streams
     - Mean difference
     - Largest difference
   * - snr
     - stats_seed1
     - 35
     - 0.004 dB
     - 0.061 dB
   * - snr
     - stats_seed5
     - 39
     - 0.003 dB
     - 0.062 dB
   * - delay spread
     - stats_seed1
     - 19
     - 0.066 units
     - 0.488 units
   * - delay spread
     - stats_seed5
     - 18
     - -0.013 units
     - 0.711 units

A unit of delay spread is 1/4096 of the useful symbol time.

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
   * - saturate
     - 2 slots of 4 to 8 random users on a 16-PRB carrier at 1.5 times full
       scale, so that many input samples clip
     - all scoreboards, CNT_SATURATE above 0 and no record
   * - evm
     - noiseless flat channel, 256-QAM, MRC
     - EVM below -40 dB
   * - evm_timing
     - as evm, with timing offsets up to 2 us
     - EVM below -40 dB
   * - noise_timing
     - 16-QAM at 30 dB SNR with timing offsets up to 2 us, MMSE
     - all scoreboards (every noise code against the model), and the mean
       noise scale within 3 dB of the measured error power per lane
   * - evm_mmse, evm_timing_mmse
     - as evm and evm_timing, every user in MMSE mode
     - EVM below -40 dB
   * - evm_irc, evm_timing_irc
     - as evm and evm_timing, every user in MMSE-IRC mode
     - EVM below -40 dB
   * - faded_ped_a_3, faded_ped_a_120, faded_veh_b_120, faded_sui_5
     - faded channel files of dv/tests/cases at -5, 12.5 and 30 dB SNR
     - all scoreboards, and estimate MSE within 0.25 dB of the
       double-precision model at each point
   * - faded_timing
     - as faded_ped_a_120, with a timing offset per user drawn up to 2 us
     - as faded_ped_a_120
   * - faded_group, faded_group_linear
     - as faded_ped_a_3 and faded_veh_b_120 on a 32-PRB carrier, with a
       fourth user on PRBs 24 to 31 at comb 2 that holds a group of four
       (faded_group, DFT smoothing) or three (faded_group_linear, linear
       interpolation) ports on orthogonal shifts, each port on its own
       realization of the file
     - as faded_ped_a_3, with the ports of the group compared with
       tce_model.estimate_group as a point of their own
   * - faded_averaging, faded_dft, faded_lmmse, faded_adaptive
     - one faded case each, every user on that estimator policy, the
       model's banks loaded for LMMSE and adaptive users
     - as faded_ped_a_3. faded_adaptive is a known failure
       (dv/known_failures.txt)
   * - latency
     - 273 PRBs, 8 antennas, 16 users, pilots {0, 1, 2, 13}
     - cycles from the slot's last input beat to its last output beat,
       against 53,000
   * - sym_missing, sym_duplicate, sym_short, sym_long, sym_late
     - one data symbol of the middle slot broken
     - records and counts (REC_SYM_LONG as for pilot_long), other symbols
       bit-identical
   * - pilot_missing, pilot_short, pilot_late_sym, pilot_duplicate
     - one pilot symbol broken
     - REC_PILOT_LOST per user, next slot bit-identical
   * - sym_group, pilot_group
     - the group field of one beat in the middle of a data or pilot symbol
       set to the other group, every beat of the symbol sent with TLAST in
       place
     - as sym_short and pilot_short, with the beats before the misplaced
       one kept, and REC_SYM_SHORT detected within 20 cycles of that beat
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
     - a pilot symbol 7 beats too long, with TLAST on its last beat
     - REC_SYM_LONG counting the samples of the 7 extra beats (28 at eight
       antennas) within 20 cycles of that beat, the extra beats outside
       CNT_DROPPED, every user equalized as in the fault-free slot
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
   * - shared, shared_mrc, shared_irc
     - users that share PRBs in MMSE, MRC or MMSE-IRC mode: two users on one comb
       group with different covers, a two-port user starting on an odd PRB,
       two users on two comb offsets of the same PRBs, and a one-port user
       on one PRB at comb 8, offset 4 (a single pilot RE); then the same
       slot with the users in another order in the descriptor
     - all scoreboards, and every beat of each user identical in the two
       orders
   * - four_layer
     - a four-port user with every port on one offset at comb 8 (three pilot
       REs a two-PRB segment for four layers), one-port users on one PRB at
       comb 8, and a two-port user at comb 4
     - all scoreboards
   * - collinear
     - two users on one comb group whose channels differ by 60 dB, in
       MMSE-IRC where validation accepts it and MMSE otherwise, once at
       noise sigma 0.001 and once at 0.0002
     - all scoreboards, REC_FALLBACK records and fallback flags as the
       model's solver predicts, and at least one segment solved by pass 1
       and one by the MRC candidate
   * - irc_gain
     - eight pairs of slots from dv/tests/cases/irc_interferer.txt, one
       user in MMSE-IRC and then in MMSE against an unscheduled interferer
     - all scoreboards, and the mean SINR gain of IRC within the file's
       tolerance of the double-precision gain
   * - abort_shared, pilot_error_shared
     - a user that shares PRBs aborted by software with its pilots on chip,
       or its pilot fetch failing
     - the users that share its PRBs bit-identical to the fault-free slot,
       or equal to the model with the missing user's layers at zero mean
       channel, one REC_SHARED_FLAGGED event per pilot symbol and the layer
       missing flag (TUSER bit 59) on every beat whose weight sets have a
       layer fault. Each REC_SHARED_FLAGGED record must carry the symbol of
       the first pilot symbol whose event it holds, detected within 20
       cycles of that symbol's first beat
   * - ecc_shared_mirror, ecc_shared_both, ecc_free_both
     - ECC_INJECT mode 2 at a pilot RE of a segment that two users share on
       two comb offsets, in the main copy or in both copies, and in both
       copies of an RE of the one-PRB user that no port occupies
     - every output bit-identical, or every user that the zeroed RE reaches
       aborted with one REC_ECC_PILOT record (users 3 and 4, or user 5
       alone) and every other user bit-identical to the fault-free slot
   * - full_load
     - 273 PRBs, 8 antennas, four layers on every PRB in eight pairs of a
       three-layer and a one-layer user, ranges starting on odd PRBs,
       pilots {0, 1, 2, 13}
     - no input back-pressure, last output beat within 53,000 cycles of the
       last input beat, all scoreboards
   * - full_load_2_5_8_11, full_load_9_10_11_12, full_load_2_3_10_11
     - as full_load with pilots {2, 5, 8, 11}, {9, 10, 11, 12} and
       {2, 3, 10, 11} (+pilot_mask)
     - as full_load
   * - full_load_req
     - the full load of target 1: 273 PRBs, 8 antennas, a three-layer user
       on every PRB (comb 2, offset 0) and the fourth layer split among 15
       one-layer users on offset 1 whose ranges meet at odd PRBs (19, 37 and
       so on to 253), pilots {0, 1, 2, 13}, every user on the estimator of
       +policy (DFT smoothing in runs.txt), MMSE-IRC where the build has it,
       no output back-pressure
     - as full_load
   * - full_load_req_linear
     - as full_load_req with linear interpolation on every user
     - as full_load
   * - full_load_req_mixed, full_load_req_2_11
     - as full_load_req with the three-layer user under DFT smoothing and
       the one-layer users under linear interpolation (+first_policy), or
       with pilots {2, 11} (+pilot_mask)
     - as full_load
   * - overlap_ranges
     - six users on a 24-PRB carrier that overlap on different comb groups
       with different ranges, most of them starting or ending on odd PRBs,
       among them a one-PRB user at comb 8 and four layers on PRBs 13 to
       17, m_axis_eq ready 60% with a 700-cycle stall every 3,000; the first
       slot linear with pilots {2, 11}, the second DFT smoothing with pilots
       {0, 1, 2, 13} and data symbol 5 missing
     - all scoreboards, and REC_COUNT_SYMBOL of each owner over the REs it
       owns
   * - full_load_collinear
     - as full_load, with flat channels of unit gain and the one-layer user
       of each pair on exactly the first layer's channel, in MMSE-IRC where
       validation accepts it. In the pilot symbols the pilot REs carry no
       noise and the free REs carry noise on antenna 0 alone (see below)
     - as full_load, and every segment of every pilot symbol solved by pass
       1, with the model's pivot margins printed
   * - full_load_back_to_back
     - two full-load slots at the air interface's 13,166 cycles a symbol,
       pilots {10, 11, 12, 13} and then {0, 1, 2, 3}, and ECC_INJECT mode 2
       on the main copy of a pilot RE of the eighth pilot symbol in a row
     - as full_load, for each slot from its own last input beat, every
       output bit-identical to the model, CNT_ECC_CORR 1, CNT_ECC_UNCORR 0
       and CNT_MIRROR_MISS 0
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
   * - soft_reset_first_access
     - as soft_reset with IRQ_ENABLE bit 6 alone, and the doorbell of the
       next job written from the first cycle after irq rises, address and
       data together
     - as soft_reset, irq low before the soft reset and high within 20,000
       cycles of it, and CTRL bit 1 clear once irq is high
   * - est_policies
     - 3 slots of 8 users on a 32-PRB carrier, policies linear, averaging,
       LMMSE and adaptive in turn, flat and two-tap channels, noise sigma
       0.04, 0.01 and 0.002, banks loaded first where LMMSE is in force
     - all scoreboards, every estimate bit for bit with the estimator the
       model chooses, validation of every policy
   * - est_adaptive
     - as est_policies with adaptive users only, SNR thresholds 5, 15 and
       25 dB, delay threshold 40 units and a class map that names every
       estimator (0x42341412)
     - all scoreboards; the choice of every user and pilot symbol is
       printed
   * - est_unloaded
     - LMMSE and adaptive users whose classes all map to LMMSE, no bank
       ever loaded
     - all scoreboards, linear interpolation where LMMSE is in force
   * - meas_bias
     - measurement groups of the model by allocation size and SNR (see
       Measurement accuracy) and two slots through the block
     - bias figures, all scoreboards, and check_meas.py on every
       measurement
   * - meas_1prb_low, meas_1prb_high, meas_2prb_low, meas_2prb_high
     - two slots of adaptive users of one or two PRBs side by side on a
       24-PRB carrier at comb factors 2, 4 and 8 in turn, two-tap channels
       of 0 to 0.9 us, at -5 or 30 dB, reports on
     - all scoreboards, so every port's SNR, delay spread and states leave
       the block in its report bit for bit and every choice matches, and
       check_meas.py on the model's measurements
   * - meas_273prb_low, meas_273prb_high
     - as meas_1prb_low with one user on all 273 PRBs
     - as meas_1prb_low
   * - meas_zero_noise
     - users of four PRBs on a noiseless flat channel, so the noise term of
       the SNR is zero
     - as meas_1prb_low, and the SNR state high where double precision
       gives it
   * - meas_interferer
     - users of eight PRBs at 20 dB with an unscheduled QPSK interferer as
       strong as the users on every RE
     - as meas_1prb_low
   * - est_rule_registers
     - EST_RULE, EST_LMMSE_GAIN and EST_BIAS read after reset, then random
       biases and default written and read back, then three slots of
       adaptive users
     - every register at the reset value of dv/tests/cases/est_rule.txt,
       every choice as the model makes it
   * - faded_adaptive_target3
     - as faded_adaptive on Pedestrian-A at 3 km/h, with check_faded.py
       --target3
     - target 2 of the adaptive estimates, and target 3 of the block's
       adaptive MSE against the model's better fixed estimator on the same
       samples
   * - bank_load, bank_slverr, bank_decerr, bank_decerr_retry
     - the model's bank image loaded after reset, with no error, with
       persistent SLVERR or DECERR on the bank reads of one 4 KB page, or
       with two DECERR that the retries recover, then 2 slots of LMMSE and
       adaptive users whose classes all map to LMMSE
     - BANK_STATUS 2 (loaded) or 4 (failed), REC_BANK_ERROR, CNT_DMA_ERR
       and IRQ_STATUS bit 7 after a failed load, all scoreboards with LMMSE
       or, after a failed load, linear interpolation
   * - bank_traffic
     - banks loaded, then a second image loaded from symbol 4 of a slot
       with pilots {2, 11} and LMMSE users
     - the first image at pilot symbol 2 and the second at pilot symbol 11,
       bit for bit, and the load ended before symbol 11
   * - report_contents, report_doppler
     - REPORT_CTRL set, 3 slots of 2 to 8 users, timing offsets up to
       0.5 us, and for report_doppler the faded Pedestrian-A channel file at
       120 km/h
     - every report beat bit for bit, header written last, CNT_REPORTS
   * - report_slverr, report_decerr
     - persistent SLVERR or DECERR on every report write of user 1 beyond
       its first six beats, in the middle slot
     - REC_REPORT_ERROR, no header for user 1, the other reports whole,
       CNT_REPORT_DROP 1 and CNT_DMA_ERR at least 1 (one count a failed
       burst)
   * - report_burst
     - REPORT_CTRL set, a 64-PRB carrier with pilots {2, 11}, one reported
       user on PRBs 0 to 47 and one unreported user on PRBs 48 to 63. In
       the middle slot m_axi W ready is held low from symbol 2 until half
       way through symbol 3, so that the report queue fills, then set to 4%
       with B after 100 cycles, and user 1 is aborted once two 16-beat
       report bursts are issued and not yet written out
     - REC_SW_ABORT_USER within 2,000 cycles of detection with two 16-beat
       report bursts (32 beats, the most that doc/interface.rst allows
       ahead of a record) written between its detection and its write, all
       reports bit for bit
   * - report_small_dft
     - REPORT_CTRL set and EST_RULE set to DFT smoothing, one slot on a
       48-PRB carrier with pilots {2, 5, 8, 11}, users with the DFT
       estimator on fewer PRBs than their comb factor (1 PRB at D = 2, 4
       and 8, 3 PRBs at D = 4 and 7 at D = 8), at the limit (n = D) and on
       16 PRBs at D = 2, and two adaptive users on one PRB at D = 8 (one
       pilot a symbol each). The adaptive users cannot be
       measured, so they want their default estimator, and the choice by
       predicted MSE never offers DFT smoothing below D, so this is the only
       way an adaptive user reaches the size fallback
     - every estimate, lane and report beat bit for bit, the model's choice
       of every adaptive user at EST_WHY_SMALL (6), and beat 18 + j of
       each forced DFT user read against the size rule: linear with
       EST_WHY_SMALL (6) below D, DFT with EST_WHY_FORCED (0) from D on
   * - lmmse_multi
     - banks loaded with the model's image, two slots on a 48-PRB carrier
       (pilots {2, 5, 8, 11}, then {0, 1, 2, 13}) with six forced LMMSE
       users of 1 to 12 PRBs, most starting or ending on odd PRBs, beside a
       linear user and an adaptive user whose classes all map to LMMSE,
       m_axis_eq ready 60% with a 700-cycle stall every 3,000
     - every user accepted, all scoreboards, every estimate bit for bit,
       last output of each slot after its last input beat
   * - adaptive_small_b2b
     - adaptive users with SNR thresholds 5, 15 and 25 dB and class map
       0x42341412, pilots {0, 1, 2, 3} and then {10, 11, 12, 13}: two slots
       of one user on a one-PRB carrier at a symbol period of 30 cycles, so
       that one user's measurements arrive less than 32 cycles apart, then
       four slots on a two-PRB carrier at 56 cycles, with one two-PRB user
       or two one-PRB users
     - all scoreboards, every estimate bit for bit with the choice that the
       model makes at each pilot symbol, no ring-full flush
   * - dft_slot_ranges
     - DFT smoothing at D = 4 on a 36-PRB carrier: two ports on PRBs 0 to 7,
       two ports on 28 to 35, a group of two one-port users on 20 to 31 and
       one port on 4 to 23, in that user order, so that output slots taken
       first-fit in user order would need a fifth slot while no PRB carries
       more than four ports; the second slot puts the first and third groups
       on one offset
     - all scoreboards, every estimate bit for bit
   * - flush_record_full, flush_record_dup
     - eight users on a 16-PRB carrier, pilots {2, 11}. In the middle slot
       data symbols 3 to 10 are missing or one beat long and sent at once,
       then 600 one-beat duplicates of symbols 3 and 4 change the symbol
       field on every beat, m_axi W ready is held low from 200 cycles before
       them to the end of the slot, and the whole slot is aborted in
       mid-burst
     - sample accounting of every slot once the W channel is released, the
       slot after it bit-identical, REC_COUNT_FLUSHED and CNT_REC_LOST
       printed. flush_record_dup (+count_duplicates) also requires
       REC_SYM_MISSING and REC_SYM_SHORT to count four symbols each,
       CNT_REC_LOST 0, and REC_SYM_DUP to count at least the duplicates
       taken before the ABORT write (less one) and at most those taken
       until 32 cycles after it, because the flush reaches tce_ingress a
       few cycles after the write
   * - record_queue_counts
     - 16 users on a 32-PRB carrier, pilots {2, 11}. In the middle slot
       m_axi W ready is held low from symbol 3 to 200 cycles after the
       slot, 15 users are aborted by one ABORT write early in symbol 3, and
       data symbols 6 and 8 are missing, so that the abort records,
       REC_SYM_MISSING and the REC_COUNT_SYMBOL records of the 16 owners
       fill the 32 entries of the tce_ras queue before the REC_COUNT_ABORTED
       records are due
     - every record present, CNT_REC_LOST 0 and the sample accounting of
       every slot closed, the slot after it bit-identical
   * - ecc_pilot_last
     - four users on a 16-PRB carrier, pilots {2, 11}, ECC_INJECT mode 2
       on both copies of the last pilot RE of the allocation that ends
       highest, in pilot symbol 11, so that the zeroed sample is among the
       last REs of the estimation pass
     - REC_ECC_PILOT for each user that the RE reaches, CNT_ECC_UNCORR 1,
       no REC_DEADLINE and no REC_COUNT_FLUSHED (the slot ends without a
       flush), sample accounting closed, every other user bit-identical
   * - mix_256_b2b
     - one user on 256 PRBs and 15 one-PRB users at D = 2, 4 and 8 on
       PRBs 256 to 270 (the slot's limit of 16 users), every user on DFT
       smoothing, two slots at 13,166 cycles a symbol with pilots
       {10, 11, 12, 13} and then {0, 1, 2, 3}, and ECC_INJECT mode 2 on the
       main copy of subcarrier 100 in the eighth pilot symbol in a row
     - every lane and estimate bit-identical to the model, CNT_MIRROR_MISS
       0, CNT_ECC_CORR 1, CNT_ECC_UNCORR 0, pass times and last output of
       each slot
   * - pilot_first_missing_ecc
     - four users on a 16-PRB carrier, pilots {2, 11}. In the middle slot
       data symbol 1 stops after half its beats without TLAST, so the first
       beat of pilot symbol 2 ends it, and ECC_INJECT mode 2 hits the main
       copy of a pilot RE in the upper half of the highest user
     - REC_SYM_SHORT settled by that beat, REC_COUNT_SYMBOL of each owner,
       CNT_MIRROR_MISS 0, CNT_ECC_CORR 1, CNT_ECC_UNCORR 0, every user
       bit-identical to the fault-free slot outside symbol 1
   * - dft_full_4port
     - 273 PRBs, one user with four ports (shifts 0, 2, 4 and 6) on comb 2
       offset 0 over every PRB, DFT smoothing, pilots {0, 1, 2, 13},
       symbols 6,952 cycles apart as in dft_full
     - last output within 53,000 cycles of the last input beat, no input
       stall, every lane and estimate bit for bit
   * - pilot_cut_next_job, pilot_open_next_job, pilot_late_next_job,
       pilot_group_next_job
     - three jobs on a 4-PRB carrier, each pushed once no context is valid,
       so all use context 0, and each slot closed by a tick of its own: two
       one-layer users on PRB 0 at comb 2 offset 1 (shifts 1 and 3, pilots
       {2}, noiseless), then one user on PRBs 1 to 3 whose pilot symbol 2
       ends with TLAST after 40 of its 96 beats, ends without TLAST at the
       first beat of symbol 3, ends after its window, or has the group
       field of beat 41 misplaced, then the first job again
     - REC_PILOT_LOST for the cut job, the third job bit-identical to the
       first and to the model, and the context free within DEADLINE plus
       4,000 cycles of each closing tick
   * - abort_pilot_next_job, soft_reset_pilot_next_job
     - the first job of pilot_cut_next_job with pilots {1, 6, 11}, then
       four pairs of jobs in context 0: three one-layer users of one comb
       group on PRB 0 flushed by a whole-slot abort or a soft reset 96, 60,
       36 or 12 cycles before the last beat of pilot symbol 1, and a copy
       of the first job
     - every clean copy bit-identical to the first job and to the model,
       the soft reset complete, every context free after its slot
   * - deadline_stats_finish, deadline_seg_rec_held
     - one job a slot in context 0 on a 3-PRB carrier, one user with two
       layers (shifts 0 and 2), pilots {1, 13}, only symbols 1 and 13 sent,
       and DEADLINE written before each job, one value a slot (240 to 250,
       and 251 to 253)
     - REC_DEADLINE settled DEADLINE cycles after the last beat of symbol
       13, REC_COUNT_SYMBOL of the twelve missing data symbols, the sample
       accounting closed and the context free within 20,000 cycles of each
       closing tick, with no assertion firing
   * - report_release_a to report_release_e
     - one job on a 3-PRB carrier with REPORT_CTRL set, a report address of
       zero and DEADLINE 3,000: (a) pilots {1, 10, 11} and user symbols 5
       to 12, (b) pilots {1, 10, 13} and user symbols 0 to 11, (c) pilots
       {4} with symbol 4 missing, (d) pilots {1, 9, 12} and a whole-slot
       abort in symbol 6, (e) as (d) with a soft reset instead
     - the context free within DEADLINE plus 4,000 cycles of the slot's
       closing tick, REC_PILOT_LOST in (c), and in (e) CTRL bit 1 and
       STATUS bit 4 clear and IRQ_STATUS bit 6 set after the soft reset
   * - job_passed
     - twelve ticks 40 cycles apart, then a job for slot 6 loads in slot 11
       and two more ticks follow
     - REC_JOB_LATE for slot 6 and the context free 300 cycles after the
       second tick
   * - group_few_pilots
     - three jobs on a 2-PRB carrier with pilots {2, 8}, one a slot in
       context 0: a two-layer user at comb 4 with three pilots, a two-layer
       user at comb 8 with one pilot, and two one-layer users of one comb
       group at comb 8 with two pilots
     - JOB_STATUS bits 31:16 and REC_USER_INVALID for every user that
       validation refuses, because a multi-port comb group needs four
       pilots, and all scoreboards for the users it accepts
   * - ring_full_smoothing
     - one MMSE user with four ports (shifts 0, 2, 4 and 6) at comb 2 on
       every PRB of a 16-PRB carrier under DFT smoothing, two slots with
       pilots {10, 11, 12, 13} and then {0, 1, 2, 3} at 392 cycles a symbol
     - REC_RING_FULL, the sample accounting closed, no assertion firing
   * - abort_smoothing
     - six pairs of slots with one MMSE user with four ports (shifts 0, 2, 4
       and 6) at comb 2 on every PRB of a 24-PRB carrier under DFT
       smoothing, pilots {10, 11, 12, 13} and then {0, 1, 2, 3}, and a
       whole-slot abort of the first slot of each pair at a random cycle of
       the second
     - all scoreboards for the second slot of each pair, the sample
       accounting closed, no assertion firing
   * - first_pilot_lost_stats
     - the first job after reset, one user with four layers at comb 4
       offset 3 on a 3-PRB carrier, pilots {3, 10}, user symbols 2 to 10,
       symbol 3 missing
     - REC_PILOT_LOST and the count records of the aborted user, no
       REC_FALLBACK and no assertion firing
   * - ecc_data_record
     - as ecc_data
     - as ecc_data, and one REC_ECC_DATA record for the slot within 2,000
       cycles of its detection
   * - bank_load_stop
     - RETRY_LIMIT 1 and a bank load whose burst at image beat 256 returns
       SLVERR on every attempt
     - BANK_STATUS failed, REC_BANK_ERROR, CNT_DMA_ERR and IRQ_STATUS bit 7,
       and no read burst of image beats 864 and up after the failing
       response
   * - evm_irc_zero_cov
     - two one-layer MMSE-IRC users at comb 8, user 0 on PRBs 2 and 3 at
       offset 6 and user 1 on PRBs 0 to 2 at offset 7, on a 5-PRB carrier
       with pilots {2, 8, 13}, flat noiseless channels and 256-QAM, so PRB
       2 is a segment with one pilot RE of each user
     - all scoreboards, the EVM of each user below -40 dB, and at least
       one segment that the model solves from an all-zero covariance
       without fallback
   * - evm_weak_user
     - two one-layer MMSE users on every PRB of a 4-PRB carrier at comb 2,
       offsets 0 and 1, pilots {1, 4}, noiseless 256-QAM. The strong user's
       channel is 0.1 v with v_a = exp(j 2 pi 0.37 a) on antenna a, and the
       weak user's is 30 dB (first slot) or 40 dB (second slot) lower with
       correlation 0.99 to v
     - all scoreboards, the EVM of the strong user below -40 dB, and
       weight exponents of the two layers of a segment at least 4 apart in
       the model. The weak user is not held to -40 dB (README, Known
       issues)
   * - evm_irc_rounding, evm_mmse_rounding
     - three one-layer users at comb 8 on a 5-PRB carrier with pilots
       {0}, in MMSE-IRC and in MMSE on the same seed: user 0 on PRBs 0 and
       1 at offset 7, user 1 on PRBs 3 and 4 at offset 2 and user 2 on
       PRBs 1 and 2 at offset 3. The channels are flat and noiseless on
       antennas 0 and 1 only (user 0 -0.007908 + 0.092689j and -0.113168 +
       0.043691j, user 1 0.114026 - 0.084961j and -0.061857 + 0.032295j,
       user 2 0.072605 - 0.011663j and 0.035828 + 0.083992j), at a slot
       amplitude of 1.0, so users 0 and 2 have correlation 0.995 on the
       shared PRB 1. That segment's covariance holds only the rounding of
       its three pilot REs. Eight slots, each with its own data and with
       constant-modulus pilots at random phases, because QPSK pilots leave
       residuals that round to exactly zero here
     - all scoreboards and the EVM of every user below -40 dB
   * - evm_collinear, evm_collinear_sweep
     - two one-layer users on every PRB of a 4-PRB carrier at comb 2,
       offsets 0 and 1, shift and cover 0, linear interpolation, pilots
       {2, 9} and symbols 0 to 13, with every register at its reset value.
       User 0 is on 0.2 v and user 1 on 0.2 (c v + sqrt(1 - c^2) w), with
       v_a = exp(j 2 pi 0.37 a) and w_a = (-1)^a v_a, so their channels
       have correlation c. The input is noiseless 256-QAM at a slot
       amplitude of 1.0, with constant-modulus pilots at random phases.
       Each c is one MMSE job and one MMSE-IRC job on the same samples, one
       slot each, at c = 0.999 in evm_collinear and at 0.995, 0.998, 0.999
       and 0.9995 in evm_collinear_sweep
     - all scoreboards, no REC_FALLBACK record and no beat with the
       fallback flag, and a table of the EVM of each user beside that of a
       zero-forcing solve in double precision from the true channels on the
       same 16-bit input. A user whose exact-solve EVM is -60 dB or lower
       must reach -40 dB
   * - eq_early_data
     - four jobs on a 4-PRB carrier with pilots {3, 10}, alternating
       between the two contexts, with memory reads answered after one
       cycle. Each job is pushed once the input of the slot before has
       ended, STATUS is read back to back, and slot_tick follows the read
       that shows the new context loaded, with the first beat of data
       symbol 0 in the cycle after the tick. Symbol 0 of the second and
       fourth jobs is short (two subcarriers). The third and fourth jobs
       have three users on shared PRBs whose owners differ from those of
       the context's previous job, and the third is aborted whole once
       its symbol 0 has been stored
     - all scoreboards, the short-symbol records, and the sample
       accounting of every slot, which takes the flushed counts of the
       third from the owners of its own job

DFT smoothing
-------------

The model of the DFT path is in dv/top/tb_dft.svh. tb_dft_model computes a
tce_dft transform from the Arithmetic section of doc/design/dft.rst, stage
by stage, with the same shifts, roundings and twiddle residues, so its
output and exponent match the engine bit for bit. It matched the engine on
every output of the six NumPy cases that tb_dft dumps with +test=numpy
+dump=FILE. tb_fsmooth_model plans each allocation's sub-bands from the rule
of doc/design/fsmooth.rst (Sub-band table), without reading the generated
table, and follows the seven steps of its Arithmetic section for every port
of a comb group: the mirrored extension, one IDFT per antenna, the window
length from the spacing of the group's shifts and FSMOOTH_WINDOW, the window
position from each port's shift and phase step, the forward DFT, the kept
range of each sub-band, and the ramp removal with the rotation table of
doc/design/eq.rst. The model takes as the group's sequence the single-port
estimate of the group's first port (port 0 of its lowest user) with that
port's timing ramp removed, and places every port's window at its shift and
phase step relative to that port, rotating back the code value at each
sub-band's first pilot. This is the rule that tce_ls and tce_fsmooth follow
once tce_fsmooth is wired into tce_top. The earlier rule, which kept the
code and ramp in the sequence, lost up to 16 dB at the first and last PRB of
an allocation and gave dft_evm -24 dB with no timing offset, because
mirroring reverses a code or ramp at both edges. A user is smoothed when its
estimator is DFT and it has at least D PRBs, and otherwise it gets the
linear estimates, as doc/design/ls.rst (DFT pre-read) states. The smoothed
estimates then enter the same statistics, solver and equalizer model as
every other estimate, so the output lanes of a smoothed user are compared
bit for bit as well.

dv/model/check_dft.py is an independent double-precision version of the same
algorithm. It plans the sub-bands in Python, transforms with numpy.fft and
removes the ramp with exact cosine and sine at the angle that the rotation
table's index rule selects, so that only the fixed-point rounding separates
it from the block. It reads the
sequence z of each comb group, the parameters of each pass, the true
channel of every port and the estimates that dft_numpy, dft_two_ports and
dft_overrun dump, and checks every estimate component. The bound is that of
doc/design/fsmooth.rst: 4 LSB rms over a pass and 24 LSB on any component.
Against the true channel, the NMSE of the block's estimates of each port
must lie within 0.25 dB of that of the double-precision estimates. For a
group of several ports the script also smooths the noiseless sequence of
the other ports alone, as the true channels and codes give it, and prints
the power that they leave in the port's estimate over the port's own power.
This is the leakage between ports, which grows when a delay spread or a
timing difference runs past the spacing of the shifts. It is printed, not
bounded, because the specification allows it. The script also prints the
NMSE of the first and last PRB of each allocation beside that of the PRBs
inside.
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
     - three users at D = 2, 4 and 8 with cyclic shifts 0, 6 and 3 on a
       six-tap channel with delays up to 2.5 us, timing offsets up to 1.5 us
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
     - all scoreboards, and check_dft.py with the leakage between the ports
   * - dft_overrun
     - two users on one comb at D = 4, shifts 0 and 4, taps up to 6 us, so
       each user's delay spread runs past the 4.2 us window
     - all scoreboards, and check_dft.py with the leakage between the ports
   * - dft_evm, dft_evm_timing
     - noiseless flat channel, 256-QAM, MRC, 2 slots of 2 to 4 random users
       with random cyclic shifts, every user with the DFT estimator, timing
       offsets of zero or up to 2 us
     - all scoreboards, EVM below -40 dB
   * - timing_ports_linear, timing_ports_dft
     - three slots on a 72-PRB carrier, each with one user of two, three and
       four ports on 24 PRBs at comb factors 2, 4 and 8 in turn, so that
       every port count meets every comb factor, port 0 on every effective
       shift over the run and cover codes on half the users, a timing offset
       of half to 0.99 of the group's limit of doc/design/stats.rst
       (Measurable offsets) of either sign, noiseless flat channel, 256-QAM,
       MMSE, linear interpolation or DFT smoothing
     - all scoreboards, EVM below -40 dB, and the estimate NMSE of every port
       below -40 dB over its two edge PRBs at each side and over the inside,
       each printed
   * - timing_ports_ped_a_linear, timing_ports_ped_a_dft
     - as timing_ports_linear and timing_ports_dft on Pedestrian-A taps
     - all scoreboards, the edge and inside NMSE of every port printed
   * - timing_users_linear, timing_users_dft
     - two users of one port each at shifts 0 and 4 on 36 PRBs at comb 2
       with offsets 116 ns apart, and two users of two ports each at shifts
       0 and 4 and 2 and 6 on 36 PRBs at comb 4 with offsets 38 ns apart
       (the -30 dB relative offsets of doc/design/ls.rst, Users of different
       offsets in one group), noiseless flat channel
     - all scoreboards, the edge and inside NMSE of every port and the EVM
       printed

The estimate NMSE of the timing runs is computed from the model's estimates,
which the estimate scoreboard holds bit-identical to the block's, against
the true channel with the measured ramp removed. dv/model/check_model.py
also checks in double precision that a port of a group of two to four ports
of one user at 30 dB, with an offset of 0.9 of the group's limit, is within
1 dB of a one-port group on a flat channel and within 1 dB of the same group
without an offset on Pedestrian-A taps.

A realization in dft_noise is one flat channel coefficient of one user and
antenna in one pilot symbol, as in the MSE runs. runs.txt uses 1,024 of
them, and ``make dft-noise-full`` runs 20,480 outside make test, as eight
parts of 2,560 with seeds 6501 to 6508, four at a time (set DFT_NOISE_JOBS
to change that). scripts/dft_noise_full.py weights each part's figure by its
sample count, checks the sum against L / P_t within 5%, and fails when a
part is missing, fails or prints no figure.

The first and last times of dft_single and dft_full are taken on the chan_est
probe: the first segment is complete when the last estimate of the pass's
lowest two-PRB bundle has been taken, and the last time is that of the
pass's last estimate. They are compared with the budget of about 6,000 and
10,500 cycles (four ports) and 10,750 cycles for the first segment of one
user on 256 PRBs, but only the 53,000-cycle target fails a run.

The model alone was run on dft_two_ports and dft_overrun with +dump_model,
in a merge with the multi-layer testbench, and stayed within 0.5 LSB rms of
check_dft.py. In dft_two_ports (D = 2, offsets of +1 us and -1 us) the
first port's NMSE was -32.7 dB with -33.0 dB of leakage from the second
port, and the second port's was -20.5 dB, -10.0 dB at the first and last
PRB against -31.9 dB inside, because it keeps a ramp relative to the first
port and mirroring reverses that ramp. In dft_overrun (D = 4, taps to 6 us
against a 4.2 us window) the leakage was -9.2 dB and -6.2 dB and the NMSE
-5.6 dB and -3.7 dB. These are model figures. The block matches the model
bit for bit in both runs.

dft_full (four ports on four combs at full load) gives its first and last
segments 6,519 and 19,935 cycles after the last beat of pilot symbol 13 and
its last output 49,909 cycles after the slot's last beat (commit 768c8da).

The full load of full_load is made of eight pairs of users with identical
ranges on one comb group. The pairs use all 16 users, and the seven range
boundaries on odd PRBs and the odd carrier end split bundles into single-PRB
segments. full_load_req runs the mix that target 1 names, which needs
overlapping users with different ranges on two comb groups. Its 14 inner
boundaries on odd PRBs give 151 segments.

The solver passes a pivot at 2^-14 of its own diagonal entry or more
(doc/design/solve.rst, Cholesky factor). In the Gram matrix plus identity,
the second of two collinear layers keeps a pivot of about 2, so its relative
pivot is about 2 / (1 + g), with g the whitened gain of the layer summed
over the antennas. Pass 0 therefore fails above g of about 2^15, and pass 1
fails once its heavier loading still leaves g above that. The computed
pivot of the collinear layer is the difference of two numbers near its
diagonal entry, and the rounding of the first column of the factor, above
all the reciprocal square root of the first pivot (exact to 1 or 2 LSB of
17 bits), moves it by up to about one threshold. A segment must therefore
lie far inside that window. In collinear the estimation noise of the two
users makes their estimates differ, and noise sigma 0.001 puts each segment
of the nearly collinear pair at pass 1 and sigma 0.0002 above both limits.

full_load_collinear gives the one-layer user of each pair exactly the
channel of the first layer and keeps the noise off the pilot REs of its
pilot symbols, so that the two estimates stay exactly collinear. Each free
RE of a pilot symbol (the odd subcarriers) carries noise on antenna 0 alone,
at 0.00412 of full scale with a random phase, which gives the noise
variance of the segment and a covariance that is zero except on antenna 0.
Antennas 1 to 7 then hold only the loading, so the whitened gain falls by
about 120 from pass 0 to pass 1, against about 8.5 with noise on every
antenna. The gain of pass 0 lies just above 2^20 (2^20.1 in a single-PRB
segment and 2^20.4 in a two-PRB one), where the first pivot lies in the
lower half of the reciprocal square root's input range and is rounded most
finely. In double precision the relative pivot of the collinear layer is
then 0.03 and 0.024 of the threshold with the normal loading and 3.6 and
2.8 with the heavier one, and the run prints the largest and smallest
ratios that the model computed. With noise on every antenna of the free
REs, Gaussian or white across the antennas, one or two of the 576 segments
passed at pass 0.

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
   * - layout_shared
     - layout
     - shared, at most two layers on a PRB
   * - reduced_shared, reduced_four_layer, reduced_collinear
     - reduced
     - shared, four_layer and collinear, in MMSE and MRC, which the reduced
       build keeps
   * - reduced_faded, layout_faded
     - reduced, layout
     - faded on Pedestrian-A at 120 km/h and on Vehicular-B at 120 km/h,
       the layout build with two antennas
   * - reduced_features
     - reduced
     - LMMSE, adaptive and linear users with every class mapped to LMMSE,
       one MMSE-IRC user, REPORT_CTRL and the bank address written: LMMSE
       and MMSE-IRC users rejected, the bank registers and REPORT_CTRL read
       zero, no report written
   * - reduced_est_policies, reduced_est_adaptive
     - reduced
     - est_policies and est_adaptive: LMMSE users rejected, and a class
       that names LMMSE estimated by linear interpolation (reason NO_LMMSE)
   * - reduced_bank_load
     - reduced
     - bank_load: the load command ignored, BANK_STATUS zero and no read
       with ID 2, LMMSE users rejected
   * - reduced_report_contents
     - reduced
     - report_contents: REPORT_CTRL reads zero and no report is written
   * - layout_evm_irc_rounding_v, layout_evm_mmse_rounding_v
     - layout
     - evm_irc_rounding_v and evm_mmse_rounding_v: the users of
       evm_irc_rounding with user 0 on 0.1 v, v_a = exp(j 2 pi 0.37 a),
       user 2 on 0.995 (0.1 v) + 0.0999 (0.1 w) with w_a = (-1)^a v_a, and
       user 1 on a random flat channel, each user's EVM below -40 dB
   * - layout_evm_collinear
     - layout
     - evm_collinear on antennas 0 and 1, where v and w are still
       orthogonal
   * - reduced_evm_collinear
     - reduced
     - evm_collinear at c = 0.998 and 0.999 with MMSE only

The ring need counts the data symbols before the first pilot, which wait for
it in both kinds of time interpolation, and a job whose first pilot symbol
plus two exceeds the ring is rejected whole (REJECT 6). The layout runs pick
pilot sets whose need leaves the 8-symbol ring two symbols to spare, and
layout_late_pilots checks that pilots {9, 10, 11, 12} and {10, 11, 12, 13}
are rejected, with REC_JOB_INVALID and the slot counted as a slot without a
job.

Continuous integration
----------------------

``.ci/run`` runs every check of a landing in a fresh clone and ends with the
counts of passed and failed checks. It installs its packages, starts ``make
elab`` and ``make formal`` in the background, runs the model check, the four
lint targets side by side, ``make test`` and ``make mutants-ci``, and then
waits for the two background targets. Each step prints the seconds since the
start (``ci: make test done at <seconds> s``), so you can read the share of
each step from the log.

The elaboration check and the longest proof are single-threaded jobs of
several minutes of CPU time. They keep normal priority, and ``make test`` and
the mutants run at ``nice -n 10``, because beside a full ``make test`` at
equal priority the elaboration check got about a third of a core and
finished last. ``make formal`` runs two proofs at a time.

Most of ``make elab`` is the Yosys part. In a run of syn/elab.tcl alone with
time stamps on the loaded machine at 61d1074, the front end's PROC_MUX and
OPT_EXPR passes took 316 and 484 s and ``check`` over 500 s of wall time. The
twelve solver engines (tce_solve_operand, tce_solve_round and
tce_solve_result) took most of PROC_MUX and ``check`` and half of OPT_EXPR,
and the two tce_ls_calc instances took 180 s of OPT_EXPR.

Builds
~~~~~~

scripts/regress.py starts the three top-level builds first, because they are
the longest, then the unit builds, and runs each test's runs as soon as its
build is done, the longest first. Verilator groups the generated C++ of every
build into eight files (``--output-groups 8``) whatever the number of compile
jobs, so that the same sources give the same files in ``make test`` and in a
mutant run.

Unit tests are built with ``--unroll-stmts 1000``. Their reference models loop
over every context, user and symbol, and with the default limit Verilator
unrolled those loops into single C++ functions. tb_ingress gave two of 17.8 MB
each, 46.7 MB of C++ in all, and compiling one of them took 1,301 s on the
loaded machine. With the lower limit its C++ is 12.1 MB and the whole build
compiled in 208 s with three jobs on the same machine. ingress_default0
printed the same lines, in 5.2 to 5.9 s of CPU time against 3.7 to 4.2 s with
the default limit. The unit runs took 464 of the 5,593 s of run time of
``make test`` in the CI run at 99247d5, so their slowdown costs far less than
the builds save. Top-level builds keep the default limit, because their C++
has no function of that size (the largest file is 2.3 MB) and the change in
their run time was not measured.

Mutants
~~~~~~~

``make mutants-ci`` takes the baseline of each mutant's run from the results
of ``make test`` and builds each mutant in a copy of the tree with the
compiler cache of ``make test`` (build/ccache), so that a group of C++ that
the mutated line leaves unchanged can be taken from the cache instead of
compiled again. Before, every mutant compiled its whole unit test alone with
one job, which took up to 875 s for tb_ingress. The mutants of the largest
unit builds start first, eight at a time with two compile jobs each. No
mutant run of this session was timed with the shared cache, so how many
groups a mutant takes from it is not measured.

Times
~~~~~

The table gives the wall-clock time of each step of two runs of ``.ci/run``
in a fresh clone with an empty HOME on the shared 8-core, 24 GB machine. The
first ran commit 99247d5. The second ran the scripts described above, those
of 29ae970, on the RTL of 61d1074, while other builds and two syntheses kept the
load average at 13 to 23 and every Verilator build waited for one of the three
build slots that the machine shares among its users. Elaboration and the
proofs run beside the other steps, so the total is not their sum.

.. list-table::
   :header-rows: 1

   * - Step
     - 99247d5
     - 29ae970 scripts
     - 2ddd30e
   * - Packages and model check
     - 43 s
     - 70 s
     - 48 s
   * - Lint, four targets side by side
     - 32 s
     - 171 s
     - 41 s
   * - ``make elab``, beside the other steps
     - 1,575 s
     - 1,967 s
     - 780 s
   * - ``make formal``, beside the other steps
     - 909 s
     - 727 s
     - 406 s
   * - ``make test``
     - 1,408 s
     - no valid time
     - 1,554 s
   * - ``make mutants-ci``
     - 1,149 s
     - not run
     - 211 s
   * - Whole run
     - 2,799 s
     - not measured
     - 1,854 s

In the second run nine builds (top, top_layout, dft, eq, eq_layout, finterp,
solve, solve_model and solve_reduced) passed the 40-minute build time-out of
scripts/regress.py while they waited for a build slot, so ``make test`` has no
valid time and the run was stopped at the start of the mutants. The 100 runs
of the other twelve builds passed, the top-level runs of the reduced build
included, and the dft, eq, eq_layout and finterp unit tests passed their 39
runs in a separate run of the same scripts. The aim of about 30 minutes is therefore not
shown to be met. ``make formal`` alone with two tasks at a time
took 1,065 s on the same loaded machine and 536 s of CPU time.

The third run, of 2ddd30e, had the machine to itself and gave 326 passed and
0 failed. Between it and 99247d5 the solver's rounding and bit length were
rewritten, and the mutants were given the compiler cache and fixed C++
groups. How much of the shorter elaboration check and mutant step each
change gave was not measured, nor why make test took 1,554 s against
1,408 s. Each mutant run
has at least 300 s of wall-clock time, and ten times its baseline, so that
a hung mutant reaches its testbench's cycle watchdog.

Mutant table
------------

dv/mutants/table.tsv holds deliberate one-line bugs, planted in copies of the
RTL to check that the tests catch them (dv/mutants/README.rst). No row is a
fault of the design. The table holds 39 rows. A row is killed when its test
run fails on the mutated copy. M018 and M025 survive and are the two waivers
that sign-off allows, and M028 and M035 are proved equivalent by ``make
mutants-equiv``. dv/known_failures.txt gives the reason of each.

Rows M040 to M045 were drawn for the three blocks that had no rows, two each
and in this order: ``make mutants-draw N=2 UNIT=finterp``, ``make
mutants-draw N=2 UNIT=fsmooth_merge RUN=dft_mixed`` and ``make mutants-draw
N=2 UNIT=report``. tce_fsmooth_merge is instantiated only by tce_top, so its
rows name the top-level run dft_mixed, which mixes linear and DFT users in
three slots. The table was committed before any of them ran. tce_report
joined dv/mutants/units.txt with them, because its unit runs pass.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test run
     - Result
   * - M040
     - tce_finterp_lmmse.sv 549
     - first flag of an LMMSE tag forced low
     - finterp_seed1
     - killed
   * - M041
     - tce_finterp.sv 330
     - linear output never held behind an older LMMSE pass
     - finterp_lmmse_gap
     - survived
   * - M042
     - tce_fsmooth_merge.sv 364
     - start condition of a pass inverted
     - dft_mixed
     - killed
   * - M043
     - tce_fsmooth_merge.sv 376
     - smoothed drop flag set at a pass start
     - dft_mixed
     - killed
   * - M044
     - tce_report.sv 626
     - write data valid kept high after its beat is taken
     - report_seed1
     - killed
   * - M045
     - tce_report.sv 250
     - pilot ordinal forced to all ones
     - report_seed1
     - killed

The four unit rows were run with ``make mutants ONLY="M040 M041 M044
M045"``. M041 also passes finterp_seed2, finterp_seed3, finterp_rule and
finterp_bank_hazard, run by hand on its mutated copy. Its row now names finterp_lmmse_gap, which
sends LMMSE passes of up to nine bundles ahead of linear passes under
back-pressure (doc/design/finterp.rst, Ordering and throughput), and ``make
mutants ONLY="M041"`` shows that M041 survives that run too.

The hold that M041 removes can decide the order only in a cycle in which
the linear side offers a transfer of a later pass while an older LMMSE
stream still has transfers to send but offers none. Such a cycle is not
reached from the unit's ports while the input keeps the pass order of the
specification. Passes arrive one at a time, so every bundle of the older
LMMSE pass is closed before the first estimate of the later pass arrives.
With the filter idle, the last bundle reaches the output 6 cycles after it
closes, ahead of the first linear output of the later pass, which needs at
least 11 cycles. With the filter busy, the closed bundles leave back to
back, so the LMMSE output stays occupied until the stream ends. This is an
argument from the stated latencies, backed by the counts of the run, and
not a proof. On seed 5, finterp_lmmse_gap counted 37,049 cycles in which a
later linear output waited beside an older LMMSE stream, and in none of them
did the LMMSE side offer nothing, on the design and on the mutant alike. An
eqy proof would need the pass order of the input as an assumption, so no
proof is given, and M041 stays in dv/known_failures.txt as a surviving
mutant. It is not one of the two waivers. M042 and M043 were run with
``make mutants ONLY="M042 M043"`` at 9ef089e, and dft_mixed kills both.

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
   * - every symbol fault on a data and on a pilot symbol, the misplaced
       group field included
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
runs.txt files, from ``python3 scripts/regress.py`` over every run at commit
f81ed0e, and for the report runs at f4333d6, which connects the report
writer. Every
output lane and every estimate compared in the passing runs was
bit-identical to the model. The full ``.ci/run`` at a593546 passed every
run that dv/known_failures.txt does not list (347 passed, 0 failed), and the
rows that say so were not read again for figures.

A full ``.ci/run`` at commit 0a220a8 gave 279 passed and 4 failed in make
test, beside the listed known failures (evm_timing_one_pilot, adaptive_model,
faded_adaptive, faded_adaptive_target3 and dft_overrun). The four were
layout_faded, report_small_dft, meas_1prb_low and meas_2prb_low, which are
now listed in dv/known_failures.txt with their reasons. The last output of
full_load, full_load_req_linear, full_load_req, dft_full, dft_full_4port
and dft_single left 45,647, 45,640, 48,544, 46,749, 47,238 and 37,052 cycles
after the last input beat, full_load_back_to_back passed with
CNT_MIRROR_MISS 0 and last outputs 15,325 and 3,313 cycles after each
slot's last beat, and flush_record_dup, record_queue_counts, sym_long and
pilot_long passed.
The unit run ls_choice_flush holds back the choice of one adaptive user,
checks that its pass sends nothing for 5,000 cycles, flushes the context
and checks that the next pass runs. The README gives the other figures of
that run.
The unit run finterp_bank_hazard commands a bank load while the outputs of
an LMMSE stream chosen before it are held by chan_est back-pressure, queued
behind another pass or not yet computed. It checks that those outputs use
the old banks, that the image is read only after they have left, and that
later choices take linear interpolation during the load and the new banks
after it (doc/design/finterp.rst, Ordering and throughput).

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
     - every estimate within 4 LSB of the line through the true channel at
       its two nearest pilots, with the measured ramp removed, extrapolated
       ones included (0.76 LSB beyond the ramp table's step)
   * - mse_d2, mse_d4, mse_d8
     - pass
     - each term within 2% of theory (see below)
   * - evm
     - pass
     - EVM -80.5 dB
   * - evm_timing
     - pass
     - EVM -58.7 dB with offsets up to 2 us
   * - evm_mmse, evm_timing_mmse
     - pass
     - EVM -79.6 dB, and -55.7 dB with offsets up to 2 us
   * - evm_irc, evm_timing_irc
     - pass
     - EVM -81.4 dB, and -54.6 dB with offsets up to 2 us
   * - evm_irc_rounding, layout_evm_irc_rounding_v
     - pass
     - worst users 0 and 2 at -47.6 and -44.9 dB, and -47.6 and -47.8 dB
       on the layout build, bit-exact to the model (9ef089e, with the
       loading floor of the solver)
   * - evm_mmse_rounding, layout_evm_mmse_rounding_v
     - pass
     - worst user -48.0 dB, and -43.8 dB on the layout build (8053e1a)
   * - evm_collinear_sweep
     - fail (known)
     - EVM of the worse user, MMSE and MMSE-IRC, against the exact solve:
       -47.4 and -57.6 dB against -73.2 dB at c = 0.995, -41.5 and -51.1
       against -69.4 dB at 0.998, -37.3 and -43.7 against -66.0 dB at
       0.999, and -29.8 and -38.0 against -63.1 dB at 0.9995. Every lane
       is bit-exact to the model and no segment falls back. The run takes
       372 s (``make test RUNS=evm_collinear_sweep`` at aac4231)
   * - evm_collinear, layout_evm_collinear, reduced_evm_collinear
     - fail (known)
     - at c = 0.999, MMSE -31.1 dB and MMSE-IRC -45.0 dB against -66.2 dB
       of the exact solve, -34.3 and -38.2 dB against -60.2 dB on two
       antennas, and MMSE -35.9 dB against -65.9 dB on the reduced build,
       which passes at c = 0.998 with -40.4 dB. Every lane is bit-exact to
       the model (``make test RUNS="evm_collinear layout_evm_collinear
       reduced_evm_collinear"`` at aac4231)
   * - eq_early_data
     - pass
     - symbol 0 from the cycle after the tick, which follows the load by
       one STATUS read and the first pilot read of the job by 16 to 20
       cycles, bit-exact, sample accounting closed in every slot (8053e1a)
   * - faded_ped_a_3, faded_ped_a_120, faded_veh_b_120, faded_sui_5,
       faded_timing, reduced_faded, layout_faded
     - pass
     - estimate MSE of linear interpolation within 0.011 dB of the
       double-precision model at -5, 12.5 and 30 dB
   * - faded_averaging, faded_lmmse
     - pass
     - passes in the .ci/run at a593546, figures not read again
   * - faded_dft
     - pass
     - estimate MSE of DFT smoothing within 0.026 dB of the
       double-precision model at -5, 12.5 and 30 dB
   * - latency
     - pass
     - 31,280 cycles from the last input beat to the last output beat at
       273 PRBs, 8 antennas, 16 single-layer users, pilots {0, 1, 2, 13},
       against 53,000
   * - sym_missing, sym_duplicate, sym_short, sym_long, sym_late,
       pilot_missing, pilot_short, pilot_late_sym, pilot_duplicate,
       missing_resize, no_job, invalid
     - pass
     - records and counts as specified, sample accounting closed, other
       users and the next slot bit-identical
   * - sym_long, pilot_long
     - pass
     - run at commit 00a3c22, with the ingress and record queue fix:
       REC_SYM_LONG counts 28 samples, detected 3 cycles after the TLAST
       beat of the long symbol and written 15 to 16 cycles after it,
       CNT_DROPPED 0, sample accounting closed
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
     - pass
     - records, closing beats and the next slot as specified, and the
       sample accounting of the flushed slot closed with the flushed counts
   * - ecc_pilot_mirror
     - pass
     - every output and record bit-identical, CNT_ECC_CORR 1 and
       CNT_ECC_UNCORR 0
   * - shared, shared_mrc, shared_irc
     - pass
     - 1,332 of 1,332 beats of the reordered slot identical to the first
       slot in each mode
   * - four_layer, abort_shared, ecc_shared_mirror, ecc_shared_both
     - pass
     - all scoreboards; the users that share PRBs with the aborted user, and
       every user after the mirror correction, bit-identical to the
       fault-free slot
   * - pilot_error_shared
     - pass
     - 14,832 lanes bit-exact, those of user 0 with the missing user's
       layer at zero mean channel, REC_SHARED_FLAGGED at pilot symbols 2
       and 11, and all 288 beats of user 0 with the layer missing flag. At
       commit 5901b50 each of the two REC_SHARED_FLAGGED records carries its
       pilot symbol and is detected 6 cycles after that symbol's first beat
   * - ecc_free_both
     - pass
     - user 5 aborted with REC_ECC_PILOT, every other user bit-identical
   * - collinear
     - pass
     - 32 segment records: 16 by pass 0 (the two-layer user), 8 by pass 1
       at noise sigma 0.001 and 8 by the MRC candidate at 0.0002, each with
       its fallback flag and REC_FALLBACK record
   * - irc_gain
     - pass
     - IRC over diagonal MMSE 7.63 dB (``make test``, run irc_gain), mean
       of eight slot pairs (4.84 to 9.79 dB a pair), against 6.91 dB of the
       double-precision model with a tolerance of 2.1 dB. The model gives 27.7 dB for IRC with the ramp
       measured through the interferer and 30.5 dB with it left at zero.
   * - full_load
     - pass
     - 32,760 beats, last output 49,626 cycles after the last input beat
       (target 53,000), no input stall, every segment by pass 0
   * - overlap_ranges, reduced_overlap_ranges
     - pass
     - passes in the .ci/run at a593546, figures not read again
   * - full_load_req
     - pass
     - passes in the .ci/run at a593546, last output 48,551 cycles after the
       last input beat at 2ddd30e (README, Measured results)
   * - reduced_full_load_req
     - pass
     - passes in the .ci/run at a593546, figures not read again
   * - sym_group, pilot_group, pilot_group_next_job,
       soft_reset_first_access
     - pass
     - run on the RTL of 09c8617: REC_SYM_SHORT detected 5 cycles after the
       misplaced beat, the next job of the context bit-identical to the
       first, and the soft reset ending 80 cycles after the CTRL write
   * - saturate
     - pass
     - run on the RTL of 2208fd1: 9,097 and 2,936 of 21,504 samples
       clipped, 2,640 lanes and 1,056 estimates bit-exact, CNT_SATURATE
       1,000, no record
   * - full_load_2_5_8_11, full_load_9_10_11_12, full_load_2_3_10_11
     - pass
     - run on the RTL of 09c8617: last output 12,146, 28,677 and 20,648
       cycles after the last input beat, no input stall
   * - full_load_req_mixed, full_load_req_2_11
     - pass
     - run on the RTL of 09c8617: last output 52,517 and 35,862 cycles after
       the last input beat, no input stall, every lane and estimate
       bit-exact
   * - full_load_collinear
     - pass
     - run at commit 5901b50, on the solver of 18-bit block floating
       point: 32,760 beats, every lane (131,040) and estimate
       (52,416) bit-exact, last output 45,643 cycles after the last input
       beat (target 53,000), no input stall, 576 of 576 segment records
       solved by pass 1 in MMSE-IRC, pass 0 failing at up to 0.798 of the
       pivot threshold and pass 1 passing at 1.977 or more
   * - full_load_back_to_back
     - pass
     - passes in the .ci/run at a593546, figures not read again
   * - lmmse_multi
     - pass
     - passes in the .ci/run at a593546, figures not read again
   * - adaptive_small_b2b
     - pass
     - passes in the .ci/run at a593546, figures not read again
   * - dft_slot_ranges
     - pass
     - run at commits d454b02 and 04978a9: 5,472 estimates and 20,064 lanes bit-exact
   * - flush_record_full
     - pass
     - run at commit 04978a9: every one of the 14,976 data samples of the
       aborted slot equalized or counted, 2,496 of them in REC_COUNT_FLUSHED,
       CNT_REC_LOST 0. At d454b02, before the held flush job, no
       REC_COUNT_FLUSHED was written and those 2,496 samples went uncounted
   * - flush_record_dup
     - pass
     - run at commit 00a3c22, with the ingress and record queue fix:
       REC_SYM_DUP counts 297 against 296 duplicates taken before the ABORT
       write and 331 until 32 cycles after it, REC_SYM_MISSING and
       REC_SYM_SHORT count four symbols each, CNT_REC_LOST 0. At 5901b50,
       before that fix, it counted 31
   * - record_queue_counts
     - pass
     - run at commit 00a3c22, with the ingress and record queue fix: every
       record present, CNT_REC_LOST 0, sample accounting closed. At 5901b50,
       before that fix, every REC_COUNT_ABORTED record was lost
       (CNT_REC_LOST 120) and the slot accounted for 13,056 of its 34,560
       data samples
   * - ecc_pilot_last
     - pass
     - run at commit 5901b50: user 3 reached and aborted with REC_ECC_PILOT,
       CNT_ECC_UNCORR 1, last output 108 cycles after the slot's last input
       beat, no REC_DEADLINE and no REC_COUNT_FLUSHED, every other user
       bit-identical
   * - mix_256_b2b
     - pass
     - passes in the .ci/run at a593546, figures not read again
   * - pilot_first_missing_ecc
     - pass
     - run at commits d454b02 and 04978a9: REC_SYM_SHORT detected 5 cycles after the
       first beat of the pilot symbol, CNT_ECC_CORR 1, CNT_ECC_UNCORR 0,
       CNT_MIRROR_MISS 0, 330 beats identical to the fault-free slot
   * - dft_full_4port
     - pass
     - run at commits d454b02 and 04978a9: last output 52,740 cycles after the last input
       beat (target 53,000), no input stall, 131,040 lanes and 52,416
       estimates bit-exact; the last estimate of pilot symbol 2 leaves
       51,787 cycles after its last beat
   * - reduced_clean, reduced_back_to_back, reduced_sym_missing,
       reduced_abort_user
     - pass
     - as on the default build
   * - reduced_soft_reset, reduced_shared, reduced_four_layer,
       reduced_collinear
     - pass
     - as on the default build, with diagonal-noise MMSE for the IRC users
   * - layout_clean, layout_backpressure, layout_sym_missing,
       layout_pilots_2_11
     - pass
     - as on the default build, with causal hold for pilots {2, 11}
   * - layout_late_pilots
     - pass
     - both jobs rejected whole, REC_JOB_INVALID and the slots counted as
       slots without a job
   * - est_policies, est_adaptive, est_unloaded
     - pass
     - averaging and LMMSE users rejected, DFT users smoothed, every other
       user estimated by linear interpolation, as the validation rows of
       this release say; all estimates and lanes bit-exact
   * - meas_bias
     - pass
     - the figures of Measurement accuracy; check_meas.py passed on every
       measurement of the six sizes, states included (run on the
       measurement-state RTL, ``make test RUNS=meas_bias``)
   * - est_rule_registers, clean, est_policies, report_contents,
       report_doppler, adaptive_small_b2b
     - pass
     - run on the measurement-state RTL: every est_choice entry equal to
       the model, every reset value of the choice registers equal to
       dv/tests/cases/est_rule.txt, every report beat bit-exact, states
       and rho_valid included
   * - meas_1prb_high, meas_zero_noise, meas_interferer, meas_273prb_high
     - see below
     - every choice equal to the model (32, 24, 12 and 4 entries) and
       check_meas.py passed on every measurement (largest differences
       0.060, 0.000, 0.052 and 0.030 dB in SNR and 0.53, 0.00, 0.44 and
       0.53 units in delay spread); meas_zero_noise reads the SNR state
       high on all 24 measurements and meas_1prb_high none on the ten at
       comb factor 8. After the report address fix of the testbench,
       meas_1prb_high, meas_zero_noise and meas_interferer pass with every
       report beat bit-exact (meas_273prb_high was not rerun)
   * - faded_adaptive
     - pass
     - run with the bank rule of 1b593d6: every choice (36) and estimate
       equal to the bit-accurate model, and the double-precision MSE within
       0.10 dB of the block's (0.098 dB at 12.5 dB)
   * - faded_adaptive_target3
     - fail (known)
     - run with the bank rule of 1b593d6: 36 choices equal to the model and
       the double-precision MSE within 0.03 dB, but the block's adaptive MSE
       exceeds the better fixed estimator by 0.96 dB at 12.5 dB and 1.66 dB
       at 30 dB on Pedestrian-A at 3 km/h (12 realizations), against 0.5 dB
   * - reduced_features
     - pass
     - LMMSE and MMSE-IRC users rejected, bank registers and REPORT_CTRL
       read zero, no report write
   * - reduced_est_policies, reduced_est_adaptive, reduced_bank_load,
       reduced_report_contents
     - pass
     - LMMSE users rejected, the bank load command ignored with BANK_STATUS
       zero and no bank read, REPORT_CTRL zero and no report write, all
       estimates and lanes bit-exact
   * - report_contents, report_doppler, report_slverr, report_decerr
     - pass
     - every report beat bit-exact, failed reports without their header
       and with REC_REPORT_ERROR
   * - report_burst
     - pass
     - REC_SW_ABORT_USER written 804 cycles after its detection behind two
       16-beat report bursts (32 beats) at W ready 4%, against 2,000, and
       every report beat bit-exact
   * - bank_load, bank_slverr, bank_decerr, bank_decerr_retry
     - pass
     - BANK_STATUS, REC_BANK_ERROR and the retries as specified
   * - bank_traffic
     - pass
     - the first image at pilot symbol 2 and the second at pilot symbol 11,
       bit for bit, and the load ended before symbol 11
   * - dft_mixed, dft_factor7, dft_factor13, dft_one_prb, dft_offset,
       dft_numpy, dft_noise, dft_two_ports, dft_overrun, dft_evm,
       dft_evm_timing
     - pass
     - smoothed estimates bit-exact; dft_noise 1.0041 of L/P_t, dft_numpy
       0.39 LSB rms against NumPy, EVM -80.5 dB and -55.2 dB
   * - dft_full, dft_single
     - pass
     - last output 49,909 (commit 768c8da) and 45,279 cycles after the
       slot's last beat; first segment of pilot symbol 13 after 6,519 and
       4,904 cycles
   * - timing_ports_linear
     - pass
     - run on the per-user timing RTL (``make test RUNS=timing_ports_linear``):
       82,944 lanes and 25,920 estimates bit-exact, EVM -53.87 dB, every
       port of the 2, 3 and 4-port groups at offsets of 0.16 to 0.89 us
       between -52.0 and -68.4 dB NMSE at the edge PRBs and -55.9 to
       -68.4 dB inside
   * - timing_ports_ped_a_linear
     - pass
     - bit-exact; ports of multi-port groups -17 to -42 dB NMSE on
       noiseless Pedestrian-A, the loss of interpolating over 4D
   * - timing_ports_ped_a_dft
     - pass
     - bit-exact, check_dft.py 0.42 to 0.45 LSB rms and every port's NMSE
       within 0.25 dB of double precision
   * - timing_users_linear
     - pass
     - bit-exact; the first user of the comb-2 group -32.7 dB with the
       second user 116 ns away, the second user -54.3 dB, the comb-4 users
       38 ns apart -32.9 to -37.0 dB, EVM -33.5 dB
   * - timing_users_dft
     - pass
     - bit-exact, check_dft.py 0.49 LSB rms and every NMSE within 0.25 dB of
       double precision; two-port users at comb 4 read -10 dB at their edge
       PRBs with the mirrored extension
   * - timing_ports_dft
     - pass
     - with the per-port edge extension, bit-exact, -50.0 to -58.8 dB NMSE
       for every port, edge PRBs included, and EVM -52.98 dB (run on the
       extension RTL); with the mirrored extension it failed at -2 to
       -35 dB for groups of three and four ports
   * - formal_sva_seed1, formal_sva_seed2, formal_sva_flush_at_tick (unit)
     - pass
     - 13, 11 and 6 context loads against floors of 4, 4 and 1

Every fault record of these runs was written within 38 cycles of its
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
