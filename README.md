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
  symbol until its estimation pass ends, so a double-bit error at a pilot RE
  is corrected from the mirror (tce_ring).
- Least-squares pilot estimates with cover and cyclic-shift despreading over
  blocks of four pilots, removal of each port's timing ramp before
  estimation, and a pre-read of the comb group sequences for DFT smoothing
  (tce_ls).
- Linear interpolation with edge extrapolation (tce_finterp), and DFT
  smoothing with edge extension, a delay window per port and a sub-band
  split on four tce_dft engines (tce_fsmooth). tce_fsmooth_merge hands each
  user's estimates from its own estimator to tce_stats. tce_dft is a
  streaming mixed-radix DFT and IDFT of every size 12 x 2^a x 3^b x 5^c up
  to 3,072 at four points a cycle.
- Per-port timing ramps, residuals with each port's ramp put back, noise
  variance, segment mean channels, the 8x8 interference-plus-noise
  covariance per segment, and the per-port SNR and RMS delay spread and
  per-user Doppler measurements (tce_stats).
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
banks loaded over the AXI4 master, and the adaptive estimator choice. The
bank loader, BANK_STATUS and its failure record work at the top level, and
the choice is in force, but validation still refuses the LMMSE policy (see
Known issues).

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
from the runs of commit f81ed0e. The target 1 rows and the smoothing pass
rows were made again on the commit that merged the pipelined solver, the
reordered smoothing engines and the shared-PRB fault handling (the runs
named beside them), and `solve_seed1` at commit 01ccecf.
doc/verification.rst gives the test plan and the details.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Last output after a slot's last input beat, 273 PRBs, 8 antennas, four layers on every PRB, pilots {0, 1, 2, 13}, linear interpolation, 16 users in eight shared pairs | 53,000 cycles | 49,665 cycles, no input back-pressure | `make test` (run `full_load`) |
| Same with nearly collinear users, so that every segment is solved by the retry | 53,000 cycles | 49,599 cycles, 576 of 576 segments by the retry | `make test` (run `full_load_collinear`) |
| Same with DFT smoothing on every user, four ports on four combs | 53,000 cycles | 49,933 cycles | `make test` (run `dft_full`) |
| Same with one user on 256 PRBs under DFT smoothing | 53,000 cycles | 45,279 cycles | `make test` (run `dft_single`) |
| Same with the load that target 1 names (a three-layer user on every PRB, 15 one-layer users at odd PRB boundaries), linear interpolation | 53,000 cycles | 48,243 cycles, no input back-pressure | `make test` (run `full_load_req_linear`) |
| Same under DFT smoothing | 53,000 cycles | 53,017 cycles (missed), no input back-pressure | `make test` (run `full_load_req`) |
| Same on the reduced build under DFT smoothing | 53,000 cycles | 51,382 cycles | `make test` (run `reduced_full_load_req`) |
| Same with 16 single-layer users, linear interpolation | 53,000 cycles | 31,280 cycles | `make test` (run `latency`) |
| DFT smoothing pass of one pilot symbol at full load, first and last segment after the symbol's last beat | about 6,000 and 10,500 cycles | 6,519 and 19,935 cycles | `make test` (run `dft_full`) |
| Same for one user on 256 PRBs, first segment | about 10,750 cycles | 4,904 cycles | `make test` (run `dft_single`) |
| Noiseless flat-channel 256-QAM EVM through MRC, MMSE and MMSE-IRC | below -40 dB | -80.5, -79.6 and -81.4 dB | `make test` (runs `evm`, `evm_mmse`, `evm_irc`) |
| Same with timing offsets up to 2 us | below -40 dB | -58.7, -55.7 and -54.6 dB | `make test` (runs `evm_timing`, `evm_timing_mmse`, `evm_timing_irc`) |
| Same through DFT smoothing, without and with timing offsets | below -40 dB | -80.5 and -55.2 dB | `make test` (runs `dft_evm`, `dft_evm_timing`) |
| Post-equalization SINR gain of MMSE-IRC over diagonal-noise MMSE against a strong unscheduled interferer | the double-precision model's gain (6.91 dB) within 2.1 dB | 7.63 dB | `make test` (run `irc_gain`) |
| Noise-only MSE at pilots, interpolated and extrapolated, D = 2, 4, 8, offset 0, relative to the reference study's terms | within 5% | within 2% | `make test` (runs `mse_d2`, `mse_d4`, `mse_d8`), `make mse-full` with 20,480 realizations a comb factor |
| DFT smoothing noise term against L/M, flat channel, top level | within 5% | 0.41% (393,216 samples) | `make test` (run `dft_noise`) |
| Smoothed estimates against a NumPy double-precision model of the smoothing page | within quantization (4 LSB rms, 24 LSB peak) | 0.39 LSB rms | `make test` (run `dft_numpy`) |
| Estimate MSE of linear interpolation against the double-precision model, Pedestrian-A at 3 and 120 km/h, Vehicular-B at 120 km/h, SUI-5, -5 to 30 dB SNR (target 2) | within 0.25 dB | within 0.017 dB at every point | `make mse-grid` (32 points), `make test` (runs `faded_*`) |
| Same for DFT smoothing (target 2) | within 0.25 dB | within 0.011 dB at every point | `make mse-grid GRID_POLICIES=dft` (32 points), `make test` (run `faded_dft`, 0.026 dB) |
| Adaptive MSE above that of the better fixed estimator, double precision, same grid (target 3) | at most 0.5 dB | 0.60 dB worst with the best values found (missed), 2.52 dB with the reset values | `make adaptive-grid` |
| Record latency behind a 16-beat sounding report burst, write channel ready 4% of cycles | 2,000 cycles | 447 cycles | `make test` (run `report_burst`) |
| Fault record latency after detection, and detection after the stimulus event | 2,000 cycles | 38 cycles and 19 cycles at most; in `record_slverr` and `record_decerr`, whose record writes fail on purpose, 13,216 cycles | `make test` (fault runs) |
| Input back-pressure | none | none in every run | `make test` |
| Solver rate, back-to-back four-layer MMSE-IRC segments at eight antennas, unit level | one segment every 64 cycles | 55.8 cycles a segment, also when every segment retries | `make test` (run `solve_seed1`) |
| DFT engine rate, back-to-back transforms of 12 and 3,072 points | 4 points a cycle | 4.000 in and out | `make test` (run `dft_seed1`) |
| DFT accuracy against a double-precision transform and numpy.fft | 0.5 LSB RMS, 2.0 LSB peak (doc/design/dft.rst) | 0.38 LSB RMS, 1.37 LSB peak | `make test` (runs `dft_seed1` to `dft_seed3`) |
| Equalizer output at full load, four layers on every PRB, unit level | 32,760 beats a slot at one RE a cycle | 32,760 beats in 32,769 cycles | `make test` (run `eq_full`) |

Every output lane and every channel estimate compared at the top level is
bit-identical to the reference model written from the specification. The
synthesis figures of single units are in doc/synthesis.rst.

## Known issues

Features of the requirements that are not in force at the top level:

- Per-bundle LMMSE is built in tce_finterp and passes its unit runs, but
  validation still refuses EST_LMMSE, so only adaptive users whose class
  maps to a loaded bank reach it, and they can meet the stall below.
  With LMMSE accepted, `est_policies` stalled its second slot (8 users on
  32 PRBs, two forced LMMSE users and one adaptive user choosing LMMSE):
  one LMMSE stream stopped inside its last bundle, the ring filled and the
  slot was flushed. The cause is not found. `faded_lmmse` and
  `bank_traffic` are known failures for this reason.
- Target 2 is measured over the whole grid on the block for linear
  interpolation and DFT smoothing only. Averaging and adaptive are checked
  by the short runs of make test (`faded_averaging`, `faded_adaptive`). Target 3 is not measured on the block. The selection
  rule misses it in double precision with the model's banks after two
  attempts at the thresholds and class map. The adaptive MSE is up to
  2.52 dB above that of the better fixed estimator with the reset values,
  and up to 0.60 dB with the best values found, which are not the reset
  values (`make adaptive-grid`, doc/verification.rst). No run of make test
  checks target 3 on the block, because the faded test cannot yet pass
  `--target3` to dv/model/check_faded.py.
- Target 1 is missed by 17 cycles on the load that the requirements name
  (one three-layer user on every PRB and the fourth layer split among 15
  users at odd PRB boundaries) under DFT smoothing, the slowest estimator:
  in `full_load_req` the last output leaves 53,017 cycles after the last
  input beat, after the second attempt at the smoothing pass (it was
  54,435). The same load under linear interpolation leaves its last output
  after 48,243 cycles (`full_load_req_linear`).
- An estimation pass waits, with no time-out, for the estimator choice of
  each adaptive user in it. The choice logic visits each user once every 32
  cycles at the pilot index that its measurement holds then, so when one
  user's measurements come less than 32 cycles apart (a carrier of one or
  two PRBs) the choice of the earlier pilot symbol can be skipped, and the
  pass waits until the ring fills and the slot is flushed. This was found
  by reading and no run reaches it.
- A comb group of DFT smoothing takes its output slots first-fit in user
  order. With different PRB ranges on one PRB, first-fit can need a fifth
  slot although no PRB carries more than four ports. This was found by
  reading and no run reaches it.
- The reach of a zeroed pilot RE is taken from the allocation of the lowest
  user with a port on it, which is exact because validation gives every
  user of a comb group that overlaps the same PRB range.

Failing or missing checks:

- `full_load_req` fails by 17 cycles (see above). Every output lane and
  estimate is bit-exact.
- `full_load_back_to_back` fails: eight pilot symbols in a row at four
  layers on every PRB leave one pilot symbol without a mirror slot
  (CNT_MIRROR_MISS 1). Every lane is otherwise bit-exact.
- `evm_timing_one_pilot` fails: a one-PRB user at comb 8 holds one pilot a
  symbol, so its timing ramp cannot be measured (doc/design/stats.rst states
  the limit). It passed in one regression of this release, whose random
  stream drew no such user.
- `pilot_long` fails: a pilot symbol 7 beats too long loses a third of its
  estimates and stalls the rest of its slot until a ring-full flush, because
  tce_ls starts the estimation pass only for a pilot symbol of status OK.
- DFT smoothing misses its pass budget: at full load the first and last
  segments of a pilot symbol leave 6,519 and 19,935 cycles after its last
  beat against about 6,000 and 10,500 (`dft_full`). The last is bound by one
  estimate a cycle into tce_stats (13,104 estimates), so the budget of the
  last segment cannot be met without a wider estimate path. The first waits
  for the latency of the forward DFTs of all four comb groups. On one user
  on 256 PRBs a 3,072-estimate pass leaves at about one estimate every 3.8
  cycles at the top level against 1.25 in the unit (`fsmooth_single`), for a
  reason not found. With pilots {0, 1, 2} the passes queue, so pilot 2's
  first segment leaves about 24,900 cycles after its last beat
  (`dft_single`).
- DFT smoothing: ports other than the first of a comb group keep a relative
  code and ramp, and the edge PRBs are about 10 to 20 dB worse than the
  inside on tapped channels (`dft_numpy`, `dft_two_ports`). The pre-read
  reads smoothed pilot REs twice, so their corrected ECC errors are counted
  twice.
- The SNR measurement reads far low on small allocations at high SNR (down
  to -17 dB against the channel at 28 dB) and reads +127.9 dB when its noise
  term is zero or negative. The delay spread cannot be measured above about
  461/S units, and ports without three estimates in a row read -128 dB. The
  Doppler correlation works on 8-bit segment means and ignores the exponent.
- The timing ramp is measured through an unscheduled interferer, which costs
  up to 9 dB of IRC gain in the model when the interferer is as strong as
  the user.
- An early layout-build run under back-pressure saw the channel estimate
  stream change its payload while stalled around a ring-full flush. The
  present suite does not reach that case, and its cause is not found.
- Timing and synthesis: tce_ring (+633.5 ps) and tce_ras (+820.0 ps) meet at
  the slow corner when synthesized alone (`make synth SYN_TOP=<unit>`).
  tce_ls, tce_stats, tce_eq, tce_dft, tce_fsmooth, tce_finterp's new
  estimators, tce_report and the joint tce_solve have not been timed. The
  solver lane is pipelined (no arithmetic step of 128 bits in one cycle),
  but its synthesis runs stopped at the memory check (doc/synthesis.rst), so
  it has no slack figure. In the LMMSE filter the coefficient select and a
  16x16 multiply share a stage, a likely long path. The whole block has not been
  synthesized to the end (doc/synthesis.rst gives the attempts). `make pnr`
  of the layout build did not finish.
- The joint solver is large: 14 lanes of three candidate passes. The default
  top level takes 13 to 17 minutes to build on a loaded machine, and make
  elab checks one lane on its own because Yosys could not elaborate all 14.
- Mutants: the table holds 30 rows. M018 and M025 survive and are the two
  waivers that sign-off allows, each with its reason in
  `dv/known_failures.txt`. M028 and M035 (a reset value of the pair
  check's load register) are proved equivalent by `make mutants-equiv`.
  M029 (new_sym of the LS join tag held low) is killed by `ls_flush_open`,
  which flushes a context while its despreading blocks are open and no RE
  is in the despreading stage, so only the next pass's first RE can clear
  them (the mutant trips multi_lane_has_slot_a of tce_ls_calc). M024 (a sine table entry) is killed again by `eq_sine_sweep`. The new solver, estimator, smoothing
  merge and report units have no rows of their own yet.
- One file is past the guideline of about 600 lines of logic:
  tce_solve_pass (609, after its split), not counting comments and blank
  lines. The package tce_pkg holds 838 such lines of types and functions.
- tce_ls_est has no assertion block since its split, and the RE owner logic
  of tce_eq_flush and tce_ingress_rec has no assertion that the owned ranges
  are disjoint and cover every allocated PRB. The event queue of
  tce_ls_shared is two deep, and only an assertion guards its overflow.
- Checks that are weaker than the specification: `report_burst` holds one
  16-beat report burst ahead of the record, not the two that the
  specification allows; no run compares est_choice or est_meas directly
  (they are seen through the estimates and report beats); the layer missing
  flag is not checked on aborted users, and REC_SHARED_FLAGGED is checked by
  its summed count, not by the symbol of each record; the model's LMMSE
  ignores the fault flag.
- tce_dft failed the synthesis memory check: Yosys inferred a 35,200-bit
  memory in it, against the 4,096-bit limit (doc/synthesis.rst).
- `make coverage` was not rerun on this release. Its last figures (94.2% of
  lines and 95.8% of branches) were merged from three runs on an older tree,
  and the test plan's cover points are counted from logs, not measured as
  cover properties.
- The formal proofs of `make formal` are bounded at 15 to 20 cycles and cover
  tce_ingress, tce_job and tce_finterp (linear and averaging paths) only.
- A pilot symbol gets a mirror slot only if its first stored beat is
  subcarrier 0 of antenna group 0, and an error in the mirror copy alone is
  not counted.
- A flush request is lost, and not counted, when the ingress record queue is
  full. A flushed-sample record of tce_eq carries the context's lowest
  unfinished symbol, not one per owner.
- tce_stats takes about three cycles a pilot RE for the residuals, so it can
  stall tce_ls, and a missing estimate beat holds its segment with no
  time-out. tce_report stalls the weight records about four cycles each when
  reports are on.
- A full `.ci/run` in a fresh clone took 43 minutes on an 8-core machine at
  commit b44d158 (276 checks passed, 0 failed), over the aim of about 30:
  make test took about 27 minutes and the mutants 16, with other jobs on the
  machine for part of the run. The heavy unit testbenches (tce_stats, tce_ls,
  tce_solve) finish their builds late, so their runs end the test step, and
  each mutant rebuilds its unit testbench.
- The DMA gives each read client at most 64 beats in flight, which limits its
  read rate when memory latency is long.
