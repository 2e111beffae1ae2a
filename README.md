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
                                                  |  (12 engines)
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
  blocks of four pilots, and a pre-read of the comb group sequences for DFT
  smoothing (tce_ls). The timing ramp of each RE's first user is taken off
  the pilot before despreading, so the ports of that user stay orthogonal
  under any measurable offset, and other users' ports keep only their
  ramp relative to it, a leakage that doc/design/ls.rst gives as a limit
  against the shift spacing. A long pilot symbol is estimated as a good one.
- Linear interpolation with edge extrapolation (tce_finterp), and DFT
  smoothing with a delay window per port and a sub-band split on four
  tce_dft engines (tce_fsmooth). A one-port comb group is extended at the
  allocation edges by mirroring. A group of several ports is extended port
  by port: each port's despread edge estimates are continued, re-spread with
  its own code and relative ramp and summed, so the group keeps one shared
  IDFT and no port gets a phase kink at the edge. tce_fsmooth_merge hands each
  user's estimates from its own estimator to tce_stats, the smoothed ones
  two a cycle. tce_dft is a
  streaming mixed-radix DFT and IDFT of every size 12 x 2^a x 3^b x 5^c up
  to 3,072 at four points a cycle.
- One timing ramp per user measured over its ports, residuals with each
  port's ramp put back, noise variance, segment mean channels, the 8x8
  interference-plus-noise covariance per segment, and the per-port SNR and
  RMS delay spread and per-user Doppler measurements, each with a state
  that says when it could not be measured (tce_stats). The residual walk takes one
  antenna lane a cycle, so it keeps pace with the estimation pass.
- Joint MMSE-IRC, diagonal-noise MMSE and MRC weights of up to four layers
  by Cholesky factors in 18-bit block floating point, with a heavier-loading
  retry and an MRC fallback that cost no solver slot (tce_solve: 12 engines
  of four complex 18 by 18 bit multipliers each, shared by the segments in
  flight, with their matrix state in RAM wrappers). The reduced build has no
  IRC path.
- Time interpolation of weights, one RE a cycle through 32 complex MACs,
  timing ramp restoration at the carrier subcarrier, noise scale, output
  packing of one to four layers, and counts of flushed symbols (tce_eq).
- Sounding reports per user and slot, written through the AXI4 master when
  REPORT_CTRL enables them (tce_report, not in the reduced build).
- An AXI4 master with retries on SLVERR and DECERR (tce_dma), and a coalescing
  record queue, counters and a deadline watchdog (tce_ras).

tce_finterp also holds multi-pilot averaging, per-bundle LMMSE from eight
banks loaded over the AXI4 master, and the adaptive estimator choice. For
each adaptive user and pilot symbol it predicts the MSE of every estimator
from the measured SNR (the reference study's noise terms) plus a bias from
a table that software can load (EST_BIAS, indexed by comb factor, port
count, allocation size and delay spread class), and takes the smallest. A
user whose SNR or delay spread cannot be measured takes its default
estimator (EST_RULE). Every estimator policy is accepted by validation in
the builds that have it.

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
| `make elab` | Yosys reads the whole tce_top with every instance and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of ingress reassembly, job ordering and flush bounds (doc/formal.rst) |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy and run against its test |
| `make mutants-equiv` | eqy proofs that the surviving mutants with a `formal/mutant_<id>.eqy` file are equivalent to the design |
| `make coverage` | line and branch coverage of rtl/ over every top-level run and the unit tests that reach lines the top level cannot (doc/coverage.rst, not in CI) |
| `make coverage-all` | the same over every unit test as well |
| `make mse-full` | the noise-only MSE runs at 20,480 realizations a comb factor (not in CI) |
| `make mse-grid` | estimate MSE of the block against the double-precision model on the four faded channel cases over the whole SNR grid, for every estimator and the adaptive choice (not in CI) |
| `make adaptive-grid` | the adaptive choice against the better fixed estimator in double precision over the same grid, with the reset values of the bias table on seeds other than the one they were derived on (not in CI) |
| `make synth`, `make pnr` | synthesis of the default build, and layout of the layout build unit by unit (`PNR_TOP=<unit>`, one syn/config.mk and syn/constraint.sdc), which fails unless every net is routed with no DRC violation and no negative setup or hold slack at WC and BC (not in CI) |
| `make gate`, `make gate-top` | the synthesized netlist started from X in Icarus Verilog, with every control output known after reset, and one top-level run with a netlist in place of its RTL (not in CI) |

`.ci/run` starts elab and formal first, runs the four lint checks side by
side, then make test and the mutants of the units in `dv/mutants/units.txt`
at a lower priority, taking the mutant baseline from the runs of make test.
make test and the mutants use every core: the top-level builds start first,
and each test's runs start as soon as it is built. When ccache is installed,
the C++ of every build goes through it (cache in build/ccache), and every
build groups its C++ into eight files, so a mutant recompiles only the groups
its change touches. Runs outside CI, each a make target:

| Target | What it runs |
|---|---|
| `make mse-full` | the noise-only MSE runs at 20,480 realizations a comb factor |
| `make mse-grid` | target 2 over the whole grid |
| `make adaptive-grid` | target 3 in double precision |
| `make dft-noise-full` | the DFT smoothing noise term over 20,480 realizations in eight parts (`DFT_NOISE_JOBS` at once) |
| `make coverage` | line and branch coverage |

The long DFT sweeps are run by hand (doc/design/dft.rst gives the command).

## Measured results

Each figure comes from the make target named beside it, on the default build.
The `full_load`, `full_load_collinear`, `evm_irc_zero_cov`, `evm_weak_user`,
`irc_gain` and solver rate rows, and the MMSE-IRC figures of `evm_irc` and
`evm_timing_irc`, were measured on the solver of this release, and the
`evm_collinear` rows at aac4231 (`make test RUNS="evm_collinear
evm_collinear_sweep"`). The other
rows come from the runs of a full `.ci/run` of commit 2ddd30e and were not
read again, and the runs themselves pass on this release, each checking the
target of its row.
doc/verification.rst gives the test plan and the details.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Last output after a slot's last input beat, 273 PRBs, 8 antennas, four layers on every PRB, pilots {0, 1, 2, 13}, linear interpolation, 16 users in eight shared pairs | 53,000 cycles | 45,720 cycles, no input back-pressure | `make test` (run `full_load`) |
| Same with pilots {2, 5, 8, 11}, {9, 10, 11, 12} and {2, 3, 10, 11}, measured on the RTL of 09c8617 | 53,000 cycles | 12,146, 28,677 and 20,648 cycles, no input back-pressure | `make test` (runs `full_load_2_5_8_11`, `full_load_9_10_11_12`, `full_load_2_3_10_11`) |
| Same with exactly collinear users, so that every segment is solved by the retry | 53,000 cycles | 45,721 cycles, 576 of 576 segments by the retry | `make test` (run `full_load_collinear`) |
| Same with DFT smoothing on every user, four ports on four combs | 53,000 cycles | 46,005 cycles | `make test` (run `dft_full`) |
| Same with four ports of one user on one comb-2 group on every PRB under DFT smoothing | 53,000 cycles | 46,661 cycles | `make test` (run `dft_full_4port`) |
| Same with one user on 256 PRBs under DFT smoothing | 53,000 cycles | 37,100 cycles | `make test` (run `dft_single`) |
| Same with the load that target 1 names (a three-layer user on every PRB, 15 one-layer users at odd PRB boundaries), linear interpolation | 53,000 cycles | 45,647 cycles, no input back-pressure | `make test` (run `full_load_req_linear`) |
| Same under DFT smoothing | 53,000 cycles | 48,691 cycles, no input back-pressure | `make test` (run `full_load_req`) |
| Same with the three-layer user under DFT smoothing and the one-layer users under linear interpolation | 53,000 cycles | 52,549 cycles, no input back-pressure | `make test` (run `full_load_req_mixed`) |
| Same under DFT smoothing with pilots {2, 11} | 53,000 cycles | 35,868 cycles, no input back-pressure | `make test` (run `full_load_req_2_11`) |
| Same on the reduced build under DFT smoothing | 53,000 cycles | 48,692 cycles | `make test` (run `reduced_full_load_req`) |
| Same with 16 single-layer users, linear interpolation | 53,000 cycles | 25,530 cycles | `make test` (run `latency`) |
| Eight pilot symbols in a row ({10, 11, 12, 13} then {0, 1, 2, 3}) at four layers on every PRB, with a double-bit error at a pilot RE of the eighth | no mirror miss, error corrected | CNT_MIRROR_MISS 0, CNT_ECC_CORR 1, last outputs 15,293 and 3,320 cycles after each slot's last beat | `make test` (run `full_load_back_to_back`) |
| DFT smoothing pass of the slot's last pilot symbol at full load, first segment and last estimate after the symbol's last beat | about 6,000 and 13,000 cycles | 6,576 and 15,063 cycles (missed) | `make test` (run `dft_full`) |
| Same for four ports of one user on every PRB | about 6,000 and 13,000 cycles | 5,370 and 13,891 cycles (missed) | `make test` (run `dft_full_4port`) |
| Same for one user on 256 PRBs, first segment | about 10,750 cycles | 4,909 cycles | `make test` (run `dft_single`) |
| Noiseless flat-channel 256-QAM EVM through MRC, MMSE and MMSE-IRC | below -40 dB | -79.9, -78.2 and -79.7 dB | `make test` (runs `evm`, `evm_mmse`, `evm_irc`) |
| Same for two MMSE-IRC users with a segment of one pilot RE each, whose covariance is zero | below -40 dB | -75.1 and -79.4 dB | `make test` (run `evm_irc_zero_cov`) |
| Same for 16 two-user MMSE-IRC segments at channel correlation 0.995 whose covariance holds only the rounding of the input, unit level | below -40 dB | -42.1 dB at worst | `make test` (run `solve_seed1`) |
| Same for a strong MMSE user beside a user 30 or 40 dB weaker with channel correlation 0.99 (strong user) | below -40 dB | -43.3 and -44.9 dB | `make test` (run `evm_weak_user`) |
| Same for two users of equal power at channel correlation 0.999, MMSE and MMSE-IRC, where an exact solve of the same input reaches -66 dB | below -40 dB | -31.2 and -45.0 dB at worst (missed for MMSE) | `make test` (run `evm_collinear`) |
| Same at correlation 0.995, 0.998 and 0.9995, MMSE and MMSE-IRC | below -40 dB | -47.5 and -57.6, -41.5 and -51.1, -29.8 and -38.0 dB at worst (missed at 0.9995) | `make test` (run `evm_collinear_sweep`) |
| Same with timing offsets up to 2 us | below -40 dB | -58.7, -55.7 and -55.0 dB | `make test` (runs `evm_timing`, `evm_timing_mmse`, `evm_timing_irc`) |
| Same through DFT smoothing, without and with timing offsets | below -40 dB | -79.8 and -55.2 dB | `make test` (runs `dft_evm`, `dft_evm_timing`) |
| Post-equalization SINR gain of MMSE-IRC over diagonal-noise MMSE against a strong unscheduled interferer | the double-precision model's gain (6.91 dB) within 2.1 dB | 7.63 dB | `make test` (run `irc_gain`) |
| Noise-only MSE at pilots, interpolated and extrapolated, D = 2, 4, 8, offset 0, relative to the reference study's terms | within 5% | within 4.2% (the extrapolated terms, over 2,048 to 14,336 samples a run; the others within 1.3%) | `make test` (runs `mse_d2`, `mse_d4`, `mse_d8`); `make mse-full` with 20,480 realizations a comb factor was not rerun |
| DFT smoothing noise term against L/M, flat channel, top level | within 5% | 0.42% (393,216 samples) | `make test` (run `dft_noise`) |
| Smoothed estimates against a NumPy double-precision model of the smoothing page | within quantization (4 LSB rms, 24 LSB peak) | 0.39 LSB rms | `make test` (run `dft_numpy`) |
| Estimate MSE against the double-precision model of the same estimator, Pedestrian-A at 3 and 120 km/h, Vehicular-B at 120 km/h, SUI-5, -5 to 30 dB SNR, one-port users and a four-port group (target 2) | within 0.25 dB | linear interpolation, averaging, DFT smoothing and LMMSE within 0.084 dB at every point; adaptive off at 3 (0.37 dB on one port, up to 4.67 dB on the group), all three from the model's scoring and within 0.112 dB after its fix on two-point runs | `make mse-grid` with the bank rule of 1b593d6, and its command line narrowed to two SNR points (doc/verification.rst) |
| Same, short runs (target 2) | within 0.25 dB | pass | `make test` (runs `faded_*`) |
| Adaptive MSE above that of the better fixed estimator on the block, same grid, one-port users (target 3) | at most 0.5 dB | 14 of 32 points off, worst 2.16 dB (missed) | `make mse-grid` with the bank rule of 1b593d6 |
| Adaptive MSE above that of the better fixed estimator, double precision, same grid (target 3) | at most 0.5 dB | 1.59, 1.71 and 1.85 dB on seeds 2, 5 and 6 with the reset values, and 1.16, 1.52 and 1.64 dB with the best table found (missed) | `make adaptive-grid`, and check_adaptive.py at 1b593d6 (doc/verification.rst) |
| Record latency behind two 16-beat sounding report bursts, write channel ready 4% of cycles | 2,000 cycles | 782 cycles | `make test` (run `report_burst`) |
| Fault record latency after detection, and detection after the stimulus event | 2,000 cycles | 33 cycles and 15 cycles at most; in `record_slverr` and `record_decerr`, whose record writes fail on purpose, 13,216 cycles, in `flush_record_full` and `flush_record_dup`, whose write channel is held off for 18,344 cycles, 18,140, and in `record_queue_counts`, whose write channel is held off until the record queue is full, 33,924 | `make test` (fault runs) |
| Input back-pressure | none | none in every run | `make test` |
| Solver rate, back-to-back four-layer MMSE-IRC segments at eight antennas, unit level | one segment every 64 cycles | 55.1 cycles a segment, 53.0 on segments drawn to retry, 43.0 on segments drawn to fall back | `make test` (run `solve_seed1`) |
| DFT engine rate, back-to-back transforms of 12 and 3,072 points | 4 points a cycle | 4.000 in and out | `make test` (run `dft_seed1`) |
| DFT accuracy against a double-precision transform and numpy.fft | 0.5 LSB RMS, 2.0 LSB peak (doc/design/dft.rst) | 0.38 LSB RMS, 1.33 LSB peak | `make test` (runs `dft_seed1` to `dft_seed3`) |
| Layout build through `make pnr`, unit by unit: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | as stated | tce_ras passes: 40,001 of 40,001 nets routed, 0 DRC violations, setup +55.7 ps and hold +71.5 ps at WC, setup +877.6 ps and hold +3.9 ps at BC; no other unit run | `make pnr PNR_TOP=tce_ras PNR_CORES=3 CORE_UTILIZATION=15` on the design files of 10caffc with the hold margin of 4639ecd |
| Equalizer output at full load, four layers on every PRB, unit level | 32,760 beats a slot at one RE a cycle | 32,760 beats in 32,769 cycles | `make test` (run `eq_full`) |

Every output lane and every channel estimate compared at the top level is
bit-identical to the reference model written from the specification. The
synthesis figures of single units are in doc/synthesis.rst.

## Known issues

Features of the requirements that are not in force, and targets that are
missed:

- Target 3 is missed. In double precision the choice by predicted MSE with
  the reset values of the bias table (derived on seed 1) is up to 1.59 dB
  worse than the better fixed estimator on seed 2, and 1.71 and 1.85 dB on
  seeds 5 and 6, against 0.5 dB (`make adaptive-grid`). On the block 14 of
  the 32 grid points miss, worst 2.16 dB on Pedestrian-A at 3 km/h and
  15 dB (`make mse-grid`, one-port users). The best rule found, a table
  fitted to the choice on seeds 1, 3 and 4 with the long-delay LMMSE bank
  taken from a delay spread of 64 units, still misses by 1.16, 1.52 and
  1.64 dB (0.68, 0.95 and 0.92 dB for one-port users), so the reset values
  stay derived from the noiseless MSE (check_adaptive.py at 1b593d6, which
  still scored the choice in double precision, doc/verification.rst). A
  bias table for each SNR band misses by 1.59, 1.52 and 1.64 dB
  (`check_adaptive.py --bias-bands`), so the rule is unchanged. The
  measurements limit it. A group's SNR is read on its despread estimates
  4D apart, where the curvature of the channel counts as noise, so on
  Pedestrian-A at D = 8 it reads about 11 to 15 dB from 20 to 30 dB, where
  linear interpolation and DFT smoothing trade places. SUI-5 aliases at
  every comb factor and reads like Pedestrian-A at -5 to 5 dB. The same
  saturation gives about 8 dB on Vehicular-B at comb 2. Two weaknesses of
  the rule, found by reading, remain beside these: the LMMSE byte of a cell
  serves the banks of every SNR band, and the DFT noise term takes the
  window of one port, where a group of several ports uses a narrower one.
- Target 2 is met over the whole grid by linear interpolation, averaging,
  DFT smoothing and LMMSE (within 0.084 dB, `make mse-grid` with the bank
  rule of 1b593d6). Its last whole grid missed at three adaptive points:
  one port on Pedestrian-A at 120 km/h and 15 dB (0.37 dB), and the
  four-port group at 30 dB on Pedestrian-A at 3 and 120 km/h (4.67 and
  0.75 dB). The double-precision model was at fault. It scored the choice
  exactly, where the rule ties in 1/16 dB and takes the lower estimator
  code, and the block's reported delay spread and SNR agree with the
  model's. With the model scoring as the rule does, those points run on
  two SNR points each agree within 0.112 dB (doc/verification.rst,
  Adaptive choice of the model). The whole grid has not been run again.
- Noiseless flat-channel 256-QAM EVM (target 2) is missed for nearly
  collinear users. Two users of equal power at channel correlation 0.999
  reach -31.2 and -31.1 dB with MMSE and -45.0 and -45.2 dB with MMSE-IRC,
  where a double-precision zero-forcing solve of the same 16-bit input
  reaches -66.4 and -66.2 dB (`make test`, run `evm_collinear`). At 0.9995
  MMSE gives -29.8 dB and MMSE-IRC -38.0 dB against -63.1 dB
  (`evm_collinear_sweep`), on two antennas at 0.999 -34.3 and -38.2 dB
  against -60.2 dB (`layout_evm_collinear`), and on the reduced build at
  0.999 -35.9 dB against -65.9 dB (`reduced_evm_collinear`). At 0.995 and
  0.998 both receivers meet the target. The MMSE figure at 0.999 lies
  between -31 and -37 dB with other random data. A weak user beside a
  strong one misses it the same way: in `evm_weak_user` the user 30 and
  40 dB below the other at correlation 0.99 reaches only -12.9 and -4.9 dB,
  while the strong user meets the target (-43.3 and -44.9 dB), and
  `evm_weak_user_weak`, which holds the weak user, fails. Every lane of
  these runs is bit-exact to the model, and the loss is within the
  solver's own bound of 2^-12 / pmin (doc/design/solve.rst, Accuracy). Its
  cause is the relative precision of the Gram solve. The Gram matrix of two
  layers at correlation c has a condition number near (1 + c) / (1 - c),
  about 2,000 at 0.999, and the rounding of the Gram factor, its reciprocal
  square roots, its inverse and Zn to 18-bit sets adds errors of about
  2^-17 of each set's largest entry, which the solve multiplies by that
  condition number. The mend is to hold those sets to more bits and to form
  V from the wider inverse, while An, Vn and U keep 18 bits (the rounding
  of an MMSE-IRC covariance factor was not examined). Each product of those steps then takes two or three 18 by 18 bit
  multiplications, about 50 to 64 more engine turns a pass by a count of the
  operations of tce_solve_prog, with the rate kept only if the added work
  fits the turns left at one segment every 64 cycles. It changes the
  arithmetic page, both bit-accurate models and the engine datapath and
  program together, and has not been built. The segment mean channel of
  the statistics also holds one exponent for all layers, which keeps the
  weak user's estimate to about 9 bits.
- The estimation path does not yet meet timing unit by unit at full size:
  tce_stats fails and tce_fsmooth has no slack figure, and the whole block
  has not been synthesized. Unit by unit (`make synth SYN_TOP=<unit>`,
  doc/synthesis.rst gives every run):
  - tce_solve meets with +5.6 ps at WC. Its flat run with the engines
    mapped once (`make synth SYN_TOP=tce_solve SYNTH_HIERARCHICAL=0
    SYN_CORES=2` at 2e274e8) gave 2,003,307 cells and 450 macros, with the
    worst path from the ring position of an engine through the search for
    a free thread slot to the dispatch. Every stage of the engines meets
    with at least +61.1 ps (doc/synthesis.rst), and the margin before
    placement is small. It has not been laid out. The run at 4639ecd
    failed by 16,366.3 ps in the front end and by 2,129.3 ps in the
    dispatch, both since mended. A solver engine hands ABC 163,750 cells
    by the Yosys proxy at 7e88895 against an aim of about 60,000. The 16
    multipliers of an engine take about 38,000 of its cells, and most of
    the rest are the rounders and leading-one counters of the rounding and
    result stages, the alignment shifters and adders of the sums and the
    pipeline registers. A stage is not yet one arithmetic step, because
    another stage needs a ring of more than eight thread slots.
  - tce_ls now meets with +631.4 ps at WC (767,423 cells and 340 macros,
    `make synth SYN_TOP=tce_ls SYN_CORES=2 SYN_WORK=build/syn_ls` at
    bbf50a6), after its pilot store write was registered ahead of the
    macros. It has not been laid out.
  - tce_stats fails at WC by 2,803.8 ps (1,469,874 cells and 476 macros,
    `make synth SYN_TOP=tce_stats SYN_CORES=2` at 9733562, 88.6 minutes of
    Yosys at 5.4 GB), on the read pointer of its record queue, whose
    inverted reset flop output drove the address pins of 30 register file
    tiles. The queue's RAM now takes its addresses from copies without
    reset, the segment set of tce_stats_seen (-133.6 ps) is registered, and
    the measurement path has one front end, but the unit has not been
    synthesized whole again. Its record assembly alone (tce_stats_finish
    with the noise lane) meets with +455.7 ps at 114,616 cells, its Doppler
    path alone (tce_stats_doppler) with +267.8 ps at 171,851 cells, and its
    measurement front end, timing ramp and SNR and spread alone with
    +341.2, +399.3 and +346.2 ps. Its covariance (tce_stats_cov) hands ABC
    502,361 cells by the Yosys proxy. The make commands are in
    doc/synthesis.rst.
  - tce_dft now meets with +375.8 ps at WC (803,418 cells and 314 macros,
    `make synth SYN_TOP=tce_dft SYN_CORES=2` at 3cdbb5e), after the free
    record count of each stage was registered. It failed by 22.1 ps
    before.
  - tce_fsmooth has no slack figure. `make synth SYN_TOP=tce_fsmooth
    SYN_CORES=2` at d896951 gave 3,772,096 cells and 2,000 macros, but its
    timing step grew past 18 GB and was stopped by the kernel. A partial
    timing outside the make targets, with three of the four engines left
    out, found the worst paths in tce_fsmooth_out, where one gate drives
    the read address to the 64 macros of each output buffer bank. The
    address needs a register of its own for each bank, which was not done.
  - The run of the whole block with the engines mapped once was still in
    the coarse optimization when this release closed, and was stopped.
- Users of different timing offsets on one comb group leak into each other,
  because only the first user's ramp is taken off before despreading. The
  limit is specified against the shift spacing (doc/design/ls.rst), about
  -30 dB for one port at 116 ns of relative offset at comb 2, 58 ns at
  comb 4 and 29 ns at comb 8. A multi-port group's offset can be measured up
  to 1.04, 0.52 and 0.26 us at comb 2, 4 and 8.
- The timing ramp is measured through an unscheduled interferer, because
  rejecting it needs the covariance, which needs the ramp. With the
  interferer as strong as the user this limits the SINR to about 21 dB and
  costs up to 9 dB of IRC gain in the model (doc/design/stats.rst).
- DFT smoothing misses its pass budget at full load after two attempts: the
  first segment and the last estimate of a pilot symbol leave 6,576 and
  15,063 cycles after its last beat against about 6,000 and 13,000
  (`dft_full`), and 5,370 and 13,891 with four ports of one user on every
  PRB (`dft_full_4port`). Target 1 holds with margin on every full-load run
  (Measured results).
- With four ports of one user at comb 8 on Pedestrian-A, the edge PRBs of DFT
  smoothing stay at about -14 dB NMSE, because four ports leave a window of
  128 samples (unit run `fsmooth_ports_c8`).
- tce_stats keeps a channel window of eight segments, not the per-context
  store of every open segment that the architecture gives. The store would
  hold about 500 kbit behind the RAM wrappers with a read-modify-write
  accumulate at two estimates a cycle, and was not started.
- The layout build does not pass `make pnr` as a whole. It is laid out
  unit by unit, and only tce_ras has been laid out. tce_ras passes (`make
  pnr PNR_TOP=tce_ras PNR_CORES=3 CORE_UTILIZATION=15` on the design files
  of 10caffc with the 8 ps hold margin of 4639ecd): every net is routed with
  no DRC violation, and the extracted setup and hold slacks are +55.7 and
  +71.5 ps at WC and +877.6 and +3.9 ps at BC. The run took 2 hours
  41 minutes and 13.3 GB. The other units were not started, because the one
  layout run held the memory that the synthesis runs needed, and the units
  past about 60,000 cells need about 18 GB to route (doc/synthesis.rst).
- No netlist of tce_top exists, so neither `make gate` nor `make gate-top`
  has run on the whole block. Both have run only on unit netlists
  (doc/synthesis.rst).
- The size of the RTL is about twice what was expected: rtl/ holds about
  37,700 lines of SystemVerilog without the generated tables (42,500 with
  them), against 16,000 to 20,000.

Failing runs (dv/known_failures.txt):

- `evm_timing_one_pilot`: a one-PRB user at comb 8 holds one pilot a
  symbol, so its timing ramp cannot be measured (doc/design/stats.rst states
  the limit).
- `adaptive_model` and `faded_adaptive_target3`: target 3 (above).
- `evm_weak_user_weak`: target 2 EVM of the weak user beside a strong one
  (above).
- `evm_collinear`, `evm_collinear_sweep`, `layout_evm_collinear` and
  `reduced_evm_collinear`: target 2 EVM of two nearly collinear users of
  equal power (above).

Weaknesses found by reading or by probes, and checks that are weaker than
the specification:

- A lost first pilot symbol with stale residual sums is covered by a stats
  unit run only, because no top-level stimulus reproduced it.

- tce_ring (109,207 cells beside 304 macros, +779.4 ps), tce_ras (31,239
  cells, +677.1 ps) and tce_dma (23,161 cells and 10 macros, +799.5 ps)
  meet at the slow corner when synthesized alone, in an earlier release,
  and tce_job (97,635 cells, +1,104.9 ps, at ce79215), tce_eq (479,302
  cells and 227 macros, +274.2 ps, at 9733562) and tce_finterp (557,229
  cells and 130 macros, +144.0 ps, on the unit files of 1e86542) in
  this one. tce_job
  holds a job context three times in flops, and the bias table adds 3,264
  flops and a 96-way
  multiplexer to tce_job_regs, which stays in flops because every register
  must read its reset value and take any byte strobes from the first cycle
  after reset (doc/design/finterp.rst).
- `make elab` checks loops across modules with Verilator on the flattened
  synthesis view (UNOPTFLAT as an error), which is conservative at the level
  of whole variables, and runs the Yosys checks module by module, because a
  flat Yosys check of the block with the engine solver went past 10 GB.
- Three mirror slots hold only while the estimation passes keep pace with
  the symbols. A pass that falls behind by more than a symbol holds a fourth
  pilot symbol without a slot, which is counted in CNT_MIRROR_MISS.
- A tracker job that finds the ingress record job queue full of 32 jobs of
  other keys is lost and only CNT_REC_LOST counts it. A lost REC_SYM_LONG
  then leaves its extra beats uncounted. A fault record that finds the
  tce_ras queue full with no record of its key on chip is lost and counted
  the same way.
- A count record waits in tce_ras for as long as the host record ring is
  full. That wait ends only when software reads the ring, not by a flush or
  the deadline watchdog.
- A segment of tce_stats that waits for a lost channel estimate is finished
  after 16,384 idle cycles with its layers faulted. Only the stats unit
  testbench reaches the time-out, because no stimulus that the
  specification allows loses an estimate (`ecc_pilot_last` is the nearest).
- tce_finterp numbers its passes modulo 8, which is safe only while fewer
  than four passes are in the unit. Its shared stages (tce_finterp_state,
  tce_finterp_open, tce_finterp_output) were checked by the unit and
  top-level runs, and an equivalence proof against the old code did not
  finish in 10 minutes.
- In `full_load_collinear` every segment's first attempt fails its pivot
  test by rounding, at up to 0.798 of the threshold, not by a wide margin.
  With noise on every antenna one or two of 576 segments pass at the first
  attempt whatever the noise level.
- The SNR and delay spread cannot be measured on one PRB at comb 8, and up to
  a third of readings at -5 dB on one or two PRBs are flagged as not
  measurable (`make meas-accuracy`). The LMMSE noise gains are registers,
  so software must keep them consistent with the banks it loads.
- tce_stats queues up to 64 finished segment records ahead of the solver in
  a RAM, which gave no measured gain in the full-load runs.
- The reach of a zeroed pilot RE is taken from the allocation of the lowest
  user with a port on it, which is exact because validation gives every
  user of a comb group that overlaps the same PRB range.
- Files past the guideline of about 600 lines of logic, not counting
  comments and blank lines: tce_top (604). The package tce_pkg holds 897 such lines of types and
  functions.
- The owner state of tce_eq_flush takes a context's user table some cycles
  after validation loads it, which is safe only because users are loaded
  long before the first data symbol of the context. The assertion
  owners_taken_before_count_a stops a simulation in which the samples of a
  symbol are counted before the owner state has taken its context's users
  table. It only detects the hazard in simulation, and the logic does not
  hold such a symbol back.
  `eq_early_data` sends slot_tick as soon as STATUS shows the job loaded and
  a short data symbol 0 right after the tick, which ends about 24 cycles
  after the job's first pilot read, and it passes with one of its slots
  flushed after that symbol. The interface allows no earlier data symbol,
  because a job must be loaded before its tick, and it is loaded only once
  the pilots of its first pilot symbol are on chip (doc/design/job.rst).
- The RE owner logic of tce_eq_flush and tce_ingress_rec is checked in
  simulation only, with no formal proof. The assertions owners_disjoint_a and
  owners_cover_a check that no PRB of a context has two owners and that every
  PRB of an accepted user has one. tce_eq_flush checks each owner table once,
  when it has taken a new users table, and tce_ingress_rec checks the owned
  runs of each record job that counts by owner, after its last user. Users
  that share PRBs in a comb group meet both checks as stated, because the
  shared PRBs go to the user that precedes the others.
- The event queue of tce_ls_shared is two deep, and only an assertion guards
  its overflow.
- Mutants: the table holds 39 rows. M018 and M025 survive and are the two
  waivers that sign-off allows, each with its reason in
  `dv/known_failures.txt`. M028 and M035 are proved equivalent by `make
  mutants-equiv`. M041 (tce_finterp) survives every finterp run, the
  several-bundle LMMSE run finterp_lmmse_gap included, because its linear
  hold is not reached from the unit's ports while passes arrive one at a
  time (doc/verification.rst, Mutant table). It is listed in
  `dv/known_failures.txt` and is not a waiver. M042 and M043
  (tce_fsmooth_merge) are killed by dft_mixed (`make mutants ONLY="M042
  M043"` at 9ef089e).
- The est_choice check matches entries by the slot of their context, probed
  when the entry is written, and skips only the entries of a slot that a
  fault disturbed. Where a slot number repeats in one run after a disturbed
  slot of that number, it falls back to matching by order. The model's
  LMMSE ignores the fault flag.
- `make coverage` is not in CI, because it could not be shown to finish in
  about 25 minutes on this machine. `make coverage-all` on the RTL of
  4d40f11 took about 83 minutes beside syntheses and a layout run, and gave
  96.4% of lines and 96.6% of branches, with every unit at or above 90%
  (doc/coverage.rst). The 28 runs of the reduced and layout builds are not
  in that figure, because the memory guard killed their instrumented builds.
  The test plan's cover points are counted from logs, not measured as cover
  properties.
- The formal proofs of `make formal` are bounded at 15 to 20 cycles and cover
  tce_ingress, tce_job and tce_finterp (linear and averaging paths) only.
- A full `.ci/run` in a fresh clone with an empty HOME and ../shared beside
  it took about 1,850 s (31 minutes) on the 8-core machine at 05af9a3, with
  no other build running, against the aim of about 10 minutes: make test
  1,442 s and the mutants about 400 s after it, with elab (202 s) and formal
  (135 s) beside them. It gave 372 passed and 0 failed. The four collinear
  EVM runs added about 620 s of run time, evm_collinear_sweep alone about
  370 s.
- The DMA gives each read client at most 64 beats in flight, which limits its
  read rate when memory latency is long.
