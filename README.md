# Tornio-CE

Tornio-CE is an uplink OFDMA channel estimation and MIMO equalization block in
SystemVerilog for a distributed-unit baseband SoC (ASAP7, one 368.64 MHz
clock). It takes frequency-domain IQ from the FFT, estimates each user's
channel from its pilots, computes per-segment equalizer weights and sends
equalized layer symbols, each with a noise scale, to the demapper.

```
              s_axil + irq                      m_axi (128-bit AXI4)
                   |                                   |
               tce_job <----- descriptors ------- tce_dma ----> records, reports
          (regs, queue, validate,            banks ^  ^   ^
           contexts, segments)              pilots |  |   | tce_ras (records,
                   | job context                   |  |   |  counters, watchdog)
                   v (all units)                   |  |   |
s_axis_iq -> tce_ingress ----------------> tce_ring (SECDED sample ring + pilot mirror)
 slot_tick      | pilot beats (measure)       |  estimation  | data reads
                v                             v  reads       v
             tce_ls --+-- comb sequences --> tce_fsmooth (4 x tce_dft)
                |     |                           |          tce_eq -> m_axis_eq
                |     +--> tce_finterp -----> tce_fsmooth_merge    ^
                |                                 |                | weights
                +-------------------------> tce_stats -------> tce_solve
                                                  |  (14 lanes)
                                                  +--> tce_report
```

## Features

The top level runs end to end with no stand-ins:

- AXI4-Lite registers, a four-entry doorbell queue, descriptor fetch and
  validation, two job contexts and per-user abort (tce_job). A PRB carries
  up to four layers (two in the layout build), of one user with up to four
  layers or of up to four users. Users of one comb group that share PRBs
  have identical PRB ranges, and users on comb groups whose pilots never
  meet may share PRBs with any ranges. Segment layer
  entries are ordered by comb offset and effective shift, so the output does
  not depend on the order of users in the descriptor.
- Symbol reassembly against a slot timer with detection of missing,
  duplicate, short, long and late symbols, pilot extraction, and counts of
  the samples that a flush removes (tce_ingress).
- A sample ring with SECDED on every sample and a SECDED mirror of each pilot
  symbol, taken at the symbol's first stored beat and freed at the last ring
  read of its estimation pass, so a double-bit error at a pilot RE is
  corrected from the mirror. Each stored word's corrected error is counted
  once, and errors of the mirror copy alone are counted too (tce_ring).
- Least-squares pilot estimates with cover and cyclic-shift despreading over
  blocks of four pilots, removal of each port's timing ramp before
  estimation, and a pre-read of the comb group sequences for DFT smoothing
  (tce_ls). A long pilot symbol is estimated as a good one.
- Linear interpolation with edge extrapolation (tce_finterp), and DFT
  smoothing with edge extension, a delay window per port and a sub-band
  split on four tce_dft engines (tce_fsmooth). tce_fsmooth_merge hands each
  user's estimates from its own estimator to tce_stats, the smoothed ones
  two a cycle. tce_dft is a
  streaming mixed-radix DFT and IDFT of every size 12 x 2^a x 3^b x 5^c up
  to 3,072 at four points a cycle.
- Per-port timing ramps, residuals with each port's ramp put back, noise
  variance, segment mean channels, the 8x8 interference-plus-noise
  covariance per segment, and the per-port SNR and RMS delay spread and
  per-user Doppler measurements (tce_stats). The residual walk takes one
  antenna lane a cycle, so it keeps pace with the estimation pass.
- Joint MMSE-IRC, diagonal-noise MMSE and MRC weights of up to four layers
  by Cholesky factors in block floating point, with a heavier-loading retry
  and an MRC fallback that cost no solver slot (tce_solve, 14 lanes of three
  candidate sequencers). The reduced build has no IRC path.
- Time interpolation of weights, one RE a cycle through 32 complex MACs,
  timing ramp restoration at the carrier subcarrier, noise scale, output
  packing of one to four layers, and counts of flushed symbols (tce_eq).
- Sounding reports per user and slot, written through the AXI4 master when
  REPORT_CTRL enables them (tce_report, not in the reduced build).
- An AXI4 master with retries on SLVERR and DECERR (tce_dma), and a coalescing
  record queue, counters and a deadline watchdog (tce_ras).

tce_finterp also holds multi-pilot averaging, per-bundle LMMSE from eight
banks loaded over the AXI4 master, and the adaptive estimator choice, which
follows every measurement of each adaptive user. Every estimator policy is
accepted by validation in the builds that have it.

Every top-level build binds a hold check to each valid/ready stream between
units and to the transform engine streams, so a stalled transfer that
changes or drops outside a flush of its context fails the run.

The build configuration is one struct in `rtl/tce_pkg.sv`. File lists select
the default build (`rtl/tce_default.f`: 8 antennas, 4 layers, 273 PRBs,
20-symbol ring), the reduced build (`rtl/tce_reduced.f`: no IRC path, LMMSE
banks or sounding reports) and the layout build (`rtl/tce_layout.f`: 2
antennas, 2 layers, 52 PRBs, 8-symbol ring).

## Documents

- `doc/interface.rst`: ports, beat formats, registers, descriptor and record
  formats, reset, and the outcome of requests that meet.
- `doc/microarchitecture.rst`: the internal streams, contexts and number
  formats.
- `doc/design/`: each unit's function and arithmetic.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/verification.rst`: the test plan.
- `sw/tce_regs.h`: the register header for software.

## Build and test

You need Verilator 5.052, slang, Yosys with read_slang, Verible and Python 3
with NumPy and SciPy. `.ci/run` installs the Python packages into a virtual
environment and runs the whole check:

```
make lint test elab formal mutants-ci
```

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default, reduced and layout builds (tce_top), and a Verible format check |
| `make test` | every unit test and top-level run, directed and random on fixed seeds, with assertions on |
| `make elab` | Yosys reads tce_top and checks for latches, loops, undriven and multiply driven nets; tce_solve_lane is checked once as a top of its own and stands as a port-only module with tied outputs in the check of tce_top, because each of its 14 instances would otherwise be elaborated separately |
| `make formal` | SymbiYosys proofs of ingress reassembly, job ordering and flush bounds (doc/formal.rst) |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy and run against its test |
| `make mutants-equiv` | eqy proofs that the surviving mutants with a `formal/mutant_<id>.eqy` file are equivalent to the design |
| `make coverage` | line and branch coverage of rtl/ over every run (doc/coverage.rst, not in CI) |
| `make mse-full` | the noise-only MSE runs at 20,480 realizations a comb factor (not in CI) |
| `make mse-grid` | estimate MSE of the block against the double-precision model on the four faded channel cases over the whole SNR grid, for every estimator and the adaptive choice (not in CI) |
| `make adaptive-grid` | the adaptive choice against the better fixed estimator in double precision over the same grid, with a search of thresholds and class map on seeds of their own (not in CI) |
| `make synth`, `make pnr` | synthesis of the default build and layout of the layout build (not in CI) |

`.ci/run` runs the four lint checks side by side, then elab and formal beside
test, then the mutants of the units in `dv/mutants/units.txt`, taking the
mutant baseline from the runs of make test. make test and the mutants use
every core: the top-level builds start first, and each test's runs start as
soon as it is built. When ccache is installed, the C++ of every build goes
through it (cache in build/ccache), so a mutant rebuilds only the files its
change touches. Runs outside CI, each a make target:

| Target | What it runs |
|---|---|
| `make mse-full` | the noise-only MSE runs at 20,480 realizations a comb factor |
| `make mse-grid` | target 2 over the whole grid |
| `make adaptive-grid` | target 3 in double precision |
| `make dft-noise-full` | the DFT smoothing noise term over 20,480 realizations in eight parts (`DFT_NOISE_JOBS` at once) |
| `make coverage` | line and branch coverage |

The long DFT sweeps are run by hand (doc/design/dft.rst gives the command).

## Measured results

Each figure comes from the make target named beside it, on the default build,
from the runs of commit 0ce4f63 in a full `.ci/run`. doc/verification.rst gives the test plan and the details.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Last output after a slot's last input beat, 273 PRBs, 8 antennas, four layers on every PRB, pilots {0, 1, 2, 13}, linear interpolation, 16 users in eight shared pairs | 53,000 cycles | 43,959 cycles, no input back-pressure | `make test` (run `full_load`) |
| Same with nearly collinear users, so that every segment is solved by the retry | 53,000 cycles | 43,893 cycles | `make test` (run `full_load_collinear`) |
| Same with DFT smoothing on every user, four ports on four combs | 53,000 cycles | 46,182 cycles | `make test` (run `dft_full`) |
| Same with four ports of one user on one comb-2 group on every PRB under DFT smoothing | 53,000 cycles | 45,407 cycles | `make test` (run `dft_full_4port`) |
| Same with one user on 256 PRBs under DFT smoothing | 53,000 cycles | 36,706 cycles | `make test` (run `dft_single`) |
| Same with the load that target 1 names (a three-layer user on every PRB, 15 one-layer users at odd PRB boundaries), linear interpolation | 53,000 cycles | 43,949 cycles, no input back-pressure | `make test` (run `full_load_req_linear`) |
| Same under DFT smoothing | 53,000 cycles | 46,921 cycles, no input back-pressure | `make test` (run `full_load_req`) |
| Same on the reduced build under DFT smoothing | 53,000 cycles | 46,350 cycles | `make test` (run `reduced_full_load_req`) |
| Same with 16 single-layer users, linear interpolation | 53,000 cycles | 25,076 cycles | `make test` (run `latency`) |
| Eight pilot symbols in a row ({10, 11, 12, 13} then {0, 1, 2, 3}) at four layers on every PRB, with a double-bit error at a pilot RE of the eighth | no mirror miss, error corrected | CNT_MIRROR_MISS 0, CNT_ECC_CORR 1, last outputs 13,528 and 3,313 cycles after each slot's last beat | `make test` (run `full_load_back_to_back`) |
| DFT smoothing pass of one pilot symbol at full load, first segment and last estimate after the symbol's last beat | about 6,000 and 13,000 cycles | 6,471 and 15,604 cycles (missed) | `make test` (run `dft_full`) |
| Same for four ports of one user on every PRB | about 6,000 and 13,000 cycles | 5,328 and 14,378 cycles (missed) | `make test` (run `dft_full_4port`) |
| Same for one user on 256 PRBs, first segment | about 10,750 cycles | 4,892 cycles | `make test` (run `dft_single`) |
| Noiseless flat-channel 256-QAM EVM through MRC, MMSE and MMSE-IRC | below -40 dB | -80.5, -79.6 and -81.4 dB | `make test` (runs `evm`, `evm_mmse`, `evm_irc`) |
| Same with timing offsets up to 2 us | below -40 dB | -58.7, -55.7 and -54.6 dB | `make test` (runs `evm_timing`, `evm_timing_mmse`, `evm_timing_irc`) |
| Same through DFT smoothing, without and with timing offsets | below -40 dB | -80.5 and -55.2 dB | `make test` (runs `dft_evm`, `dft_evm_timing`) |
| Post-equalization SINR gain of MMSE-IRC over diagonal-noise MMSE against a strong unscheduled interferer | the double-precision model's gain (6.91 dB) within 2.1 dB | 7.63 dB | `make test` (run `irc_gain`) |
| Noise-only MSE at pilots, interpolated and extrapolated, D = 2, 4, 8, offset 0, relative to the reference study's terms | within 5% | within 4.2% (the extrapolated terms, over 2,048 to 14,336 samples a run; the others within 1.3%) | `make test` (runs `mse_d2`, `mse_d4`, `mse_d8`); `make mse-full` with 20,480 realizations a comb factor was not rerun |
| DFT smoothing noise term against L/M, flat channel, top level | within 5% | 0.41% (393,216 samples) | `make test` (run `dft_noise`) |
| Smoothed estimates against a NumPy double-precision model of the smoothing page | within quantization (4 LSB rms, 24 LSB peak) | 0.39 LSB rms | `make test` (run `dft_numpy`) |
| Estimate MSE of linear interpolation against the double-precision model, Pedestrian-A at 3 and 120 km/h, Vehicular-B at 120 km/h, SUI-5, -5 to 30 dB SNR (target 2) | within 0.25 dB | within 0.017 dB at every point (earlier release) | `make mse-grid` (32 points, not rerun), `make test` (runs `faded_*`) |
| Same for DFT smoothing (target 2) | within 0.25 dB | within 0.011 dB at every point (earlier release) | `make mse-grid GRID_POLICIES=dft` (32 points, not rerun), `make test` (run `faded_dft`) |
| Same for averaging, LMMSE and the adaptive choice, short runs (target 2) | within 0.25 dB | pass | `make test` (runs `faded_averaging`, `faded_lmmse`, `faded_adaptive`) |
| Adaptive MSE above that of the better fixed estimator, double precision, same grid (target 3) | at most 0.5 dB | 0.60 dB worst with the best values found (missed), 2.52 dB with the reset values | `make adaptive-grid` (earlier release) |
| Record latency behind a 16-beat sounding report burst, write channel ready 4% of cycles | 2,000 cycles | 241 cycles | `make test` (run `report_burst`) |
| Fault record latency after detection, and detection after the stimulus event | 2,000 cycles | 33 cycles and 15 cycles at most; in `record_slverr` and `record_decerr`, whose record writes fail on purpose, 13,216 cycles, and in `flush_record_full`, whose write channel is held off for 18,344 cycles, 18,140 | `make test` (fault runs) |
| Input back-pressure | none | none in every run | `make test` |
| Solver rate, back-to-back four-layer MMSE-IRC segments at eight antennas, unit level | one segment every 64 cycles | 55.8 cycles a segment, also when every segment retries | `make test` (run `solve_seed1`) |
| DFT engine rate, back-to-back transforms of 12 and 3,072 points | 4 points a cycle | 4.000 in and out | `make test` (run `dft_seed1`) |
| DFT accuracy against a double-precision transform and numpy.fft | 0.5 LSB RMS, 2.0 LSB peak (doc/design/dft.rst) | 0.38 LSB RMS, 1.33 LSB peak | `make test` (runs `dft_seed1` to `dft_seed3`) |
| Equalizer output at full load, four layers on every PRB, unit level | 32,760 beats a slot at one RE a cycle | 32,760 beats in 32,770 cycles | `make test` (run `eq_full`) |

Every output lane and every channel estimate compared at the top level is
bit-identical to the reference model written from the specification. The
synthesis figures of single units are in doc/synthesis.rst.

## Known issues

Features of the requirements that are not in force, and targets that are
missed:

- The solver is not sized for a chip. Each of its 14 lanes holds a dot
  product of eight complex products on 32-bit operands and a 72 by 25 bit
  scaling multiply, one stage each, so no tool has synthesized it, make elab
  checks one lane on its own beside a port-only stand-in in tce_top, and the
  default top level takes about 4 minutes to build on an idle machine and up
  to 17 on a loaded one. The datapath that the architecture sizes for the
  chip (18-bit mantissas at every multiplier input, about 32 to 48 complex
  multipliers shared by the segments in flight) is not in this release.
- Target 3 is not measured on the block. The selection rule misses it in
  double precision with the model's banks after two attempts at the
  thresholds and class map: the adaptive MSE is up to 2.52 dB above that of
  the better fixed estimator with the reset values, and up to 0.60 dB with
  the best values found, which are not the reset values (`make
  adaptive-grid`, doc/verification.rst). The rule by predicted MSE that the
  architecture now gives is not built.
- Target 2 is measured over the whole grid on the block for linear
  interpolation and DFT smoothing only. Averaging, LMMSE and adaptive are
  checked by the short runs of make test (`faded_averaging`, `faded_lmmse`,
  `faded_adaptive`).
- Despreading still runs with each port's timing ramp on the samples, so
  ports of one comb group leak into each other under a timing offset (about
  -8 dB in all for four ports at comb 2 and 1 us). DFT smoothing mirrors the
  group sequence at the edges, so ports other than the first keep a
  relative code and ramp, and the edge PRBs are about 10 to 20 dB worse than
  the inside on tapped channels (`dft_numpy`, `dft_two_ports`). The per-user
  timing offset and the per-port edge extension are not built.
- DFT smoothing misses its pass budget: at full load the first segment and
  the last estimate of a pilot symbol leave 6,471 and 15,604 cycles after its
  last beat against about 6,000 and 13,000 (`dft_full`), and 5,328 and 14,378
  with four ports of one user on every PRB (`dft_full_4port`), after two
  attempts. The estimate path now takes two estimates a cycle, so the
  smoothing engines bound the pass. Target 1 holds with margin on every
  full-load run (Measured results).
- tce_stats keeps a channel window of eight segments, not the per-context
  store of every open segment that the architecture gives, so estimates of a
  smoothing pass are taken in any port order only within that window.
- The SNR measurement reads far low on small allocations at high SNR (down
  to -17 dB against the channel at 28 dB) and reads +127.9 dB when its noise
  term is zero or negative. The delay spread cannot be measured above about
  461/S units, and ports without three estimates in a row read -128 dB. The
  Doppler correlation works on 8-bit segment means and ignores the exponent.
  The timing ramp is measured through an unscheduled interferer, which costs
  up to 9 dB of IRC gain in the model when the interferer is as strong as
  the user.

Failing runs (dv/known_failures.txt):

- `evm_timing_one_pilot`: a one-PRB user at comb 8 holds one pilot a
  symbol, so its timing ramp cannot be measured (doc/design/stats.rst states
  the limit).
- `flush_record_dup`: when the ingress record job queue is full, jobs of the
  symbol tracker (duplicate, wrong-slot, no-job and pilot-late records) are
  lost without a count, so REC_SYM_DUP counts 31 of about 300 duplicates. No
  sample goes uncounted, because flush jobs wait for room.

Weaknesses found by reading or by probes, and checks that are weaker than
the specification:

- Three mirror slots hold only while the estimation passes keep pace with
  the symbols. A pass that falls behind by more than a symbol (a slow
  statistics path did it before this release) holds a fourth pilot symbol
  without a slot, which is counted in CNT_MIRROR_MISS.
- A count record lost because the tce_ras queue is full loses its samples
  from the accounting, and only CNT_REC_LOST counts it.
- A segment of tce_stats that waits for a lost channel estimate is finished
  after 16,384 idle cycles with its short layers faulted. A lost estimate at
  the very end of a pass, while the channel window is empty, still waits for
  a flush or the deadline watchdog. Only the stats unit testbench reaches
  the time-out.
- tce_finterp sends the output of the pass it sent last first. When its two
  outputs come from two passes that both differ from that one, the linear
  output goes first, so an older LMMSE pass could be overtaken. This was
  found by reading and no run reaches it.
- tce_stats queues up to 64 finished segment records ahead of the solver in
  a RAM, which gave no measured gain in the full-load runs.
- The reach of a zeroed pilot RE is taken from the allocation of the lowest
  user with a port on it, which is exact because validation gives every
  user of a comb group that overlaps the same PRB range.
- Timing and synthesis (`make synth SYN_TOP=<unit>`, doc/synthesis.rst):
  tce_ring (109,207 cells beside 304 macros, +779.4 ps), tce_ras (31,239
  cells, +677.1 ps), tce_dma (23,161 cells and 10 macros, +799.5 ps) and
  tce_job (72,643 cells, +1,220.9 ps) meet at the slow corner when
  synthesized alone. tce_job holds a job context three times in flops.
  tce_dft now passes the memory check but its synthesis was stopped in ABC,
  so it has no figure. tce_ls, tce_stats, tce_eq, tce_fsmooth, tce_ingress,
  tce_report and the solver have not been timed, and the tce_finterp figure
  predates this release's changes. In the LMMSE filter the coefficient
  select and a 16x16 multiply share a stage, a likely long path. The whole
  block has not been synthesized, and `make pnr` of the layout build did
  not finish. tce_eq's flushed-sample counts per symbol and owner add about
  6,700 flops.
- One file is past the guideline of about 600 lines of logic:
  tce_solve_pass (609), not counting comments and blank lines. The package
  tce_pkg holds over 800 such lines of types and functions.
- tce_ls_est has no assertion block since its split, and the RE owner logic
  of tce_eq_flush and tce_ingress_rec has no assertion that the owned ranges
  are disjoint and cover every allocated PRB. The event queue of
  tce_ls_shared is two deep, and only an assertion guards its overflow.
- Mutants: the table holds 29 rows, one short of the 30 that sign-off asks
  for. M012 left it because the segment time-out of tce_stats rewrote its
  line, and no row was drawn in its place this release. M018 and M025 survive and are the two
  waivers that sign-off allows, each with its reason in
  `dv/known_failures.txt`. M028 and M035 are proved equivalent by `make
  mutants-equiv`. The solver, estimator, smoothing merge and report units
  have no rows of their own.
- `report_burst` holds one 16-beat report burst ahead of the record, not the
  two that the specification allows. No run compares est_choice or est_meas
  directly (they are seen through the estimates and report beats). The
  layer missing flag is not checked on aborted users, and
  REC_SHARED_FLAGGED is checked by its summed count, not by the symbol of
  each record. The model's LMMSE ignores the fault flag.
- `make coverage` was not rerun on this release. Its last figures (94.2% of
  lines and 95.8% of branches) were merged from three runs on an older tree,
  and the test plan's cover points are counted from logs, not measured as
  cover properties.
- The formal proofs of `make formal` are bounded at 15 to 20 cycles and cover
  tce_ingress, tce_job and tce_finterp (linear and averaging paths) only.
- A full `.ci/run` in a fresh clone with an empty HOME took
  47 minutes on an 8-core machine at commit 0ce4f63, over the aim of about
  30: lint 4 of 4, make test 253 passed and 0 failed with the two known
  failures aside (about 29 minutes, elab and formal beside it), and the
  mutants 25 passed and 1 failed, because M012's line was gone. That row
  left the table in the next commit, and `make mutants-ci` on that commit,
  with the baseline of the same make test, gave 25 passed and 0 failed.
- The DMA gives each read client at most 64 beats in flight, which limits its
  read rate when memory latency is long.
