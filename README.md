# Tornio-CE

Tornio-CE is an uplink OFDMA channel estimation and MIMO equalization block in
SystemVerilog for a distributed-unit baseband SoC (ASAP7, one 368.64 MHz
clock). It takes frequency-domain IQ from the FFT, estimates each user's
channel from its pilots, computes per-segment equalizer weights and sends
equalized layer symbols, each with a noise scale, to the demapper.

```
              s_axil + irq                      m_axi (128-bit AXI4)
                   |                                   |
               tce_job <----- descriptors ------- tce_dma ----> records
          (regs, queue, validate,                     ^   ^
           contexts, segments)              pilots    |   | tce_ras (records,
                   | job context                      |   |  counters, watchdog)
                   v (all units)                      |   |
s_axis_iq -> tce_ingress ----------------> tce_ring (SECDED sample ring)
 slot_tick      | pilot beats (measure)       |  estimation  | data reads
                v                             v  reads       v
             tce_ls -------------------------+          tce_eq -> m_axis_eq
                | per-port LS estimates                   ^
                +--> tce_finterp (estimators) --+         | weights
                +--> tce_stats (timing, noise, means) ----+--> tce_solve
```

## Features

The top level runs end to end with no stand-ins:

- AXI4-Lite registers, a four-entry doorbell queue, descriptor fetch and
  validation, two job contexts and per-user abort (tce_job). A PRB carries
  up to four layers (two in the layout build), of one user or of up to four
  users. Segment layer entries are ordered by comb offset and effective
  shift, so a segment does not depend on the order of users in the
  descriptor.
- Symbol reassembly against a slot timer with detection of missing,
  duplicate, short, long and late symbols, pilot extraction, and counts of
  the samples that a flush removes (tce_ingress).
- A sample ring with SECDED on every sample and a SECDED mirror of each pilot
  symbol until its estimation pass ends, so a double-bit error at a pilot RE
  is corrected from the mirror (tce_ring).
- Least-squares pilot estimates with cover and cyclic-shift despreading over
  blocks of four pilots, and removal of each port's timing ramp before
  estimation (tce_ls).
- Linear interpolation with edge extrapolation, multi-pilot averaging,
  per-bundle LMMSE from eight banks loaded over the AXI4 master, and the
  per-user estimator choice (tce_finterp). Validation still refuses
  averaging and LMMSE, and the choice stays off until the statistics export
  their measurements, so every user is estimated linearly at the top level.
- Per-port timing ramps fixed at the first pilot symbol, residuals with each
  port's ramp put back, noise variance, segment mean channels and the 8x8
  interference-plus-noise covariance per segment (tce_stats).
- Joint MMSE-IRC, diagonal MMSE and MRC weights of up to four layers by
  Cholesky factors in block floating point, with a heavier-loading retry and
  an MRC fallback that cost no solver slot (tce_solve).
- Time interpolation of weights, one RE a cycle through 32 complex MACs,
  timing ramp restoration at the carrier subcarrier, noise scale, per-user
  output packing of one to four layers and counts of flushed symbols
  (tce_eq).
- An AXI4 master with retries on SLVERR and DECERR (tce_dma), and a coalescing
  record queue, counters and a deadline watchdog (tce_ras).

DFT smoothing runs at the top level for users whose estimator is DFT:

- tce_dft, a streaming mixed-radix DFT and IDFT of every size
  12 x 2^a x 3^b x 5^c up to 3,072 at four points a cycle.
- tce_fsmooth, DFT smoothing with edge extension, a delay window per port at
  its cyclic shift plus timing offset, and a sub-band split from a constant
  table, on four tce_dft engines. tce_ls feeds it the comb group sequences
  in a pre-read ahead of each estimation pass, and tce_fsmooth_merge brings
  its estimates and those of tce_finterp to tce_stats.

The build configuration is one struct in `rtl/tce_pkg.sv`. File lists select
the default build (`rtl/tce_default.f`: 8 antennas, 4 layers, 273 PRBs,
20-symbol ring), the reduced build (`rtl/tce_reduced.f`) and the layout build
(`rtl/tce_layout.f`: 2 antennas, 2 layers, 52 PRBs, 8-symbol ring).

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
| `make mse-grid` | estimate MSE of the block against the double-precision model on the four faded channel cases over the whole SNR grid (not in CI) |
| `make synth`, `make pnr` | synthesis of the default build and layout of the layout build (not in CI) |

`.ci/run` runs lint, then elab and formal beside test, then the mutants of the
units in `dv/mutants/units.txt`, taking the mutant baseline from the runs of
make test. Runs outside CI: `make mse-full`, `make mse-grid`, `make coverage`, the long DFT
sweeps and the long DFT smoothing noise count (doc/design/dft.rst and
doc/design/fsmooth.rst give their commands).

## Measured results

Each figure comes from the make target named beside it, on the default build.
doc/verification.rst gives the test plan and the details.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Last output after a slot's last input beat, 273 PRB, 8 antennas, pilots {0, 1, 2, 13}, 16 single-layer users | 53,000 cycles | 30,993 cycles | `make test` (run `latency`) |
| Noise-only MSE at pilots, interpolated and extrapolated, D = 2, 4, 8, offset 0, relative to the reference study's terms | within 5% | within 2% | `make test` (runs `mse_d2`, `mse_d4`, `mse_d8`), `make mse-full` with 20,480 realizations a comb factor |
| Noiseless flat-channel 256-QAM EVM through MRC | below -40 dB | -81.5 dB | `make test` (run `evm`) |
| Same with timing offsets up to 2 us | below -40 dB | -56.9 dB | `make test` (run `evm_timing`) |
| Same through MMSE, without and with timing offsets up to 2 us | below -40 dB | -78.7 dB and -58.0 dB | `make test` (runs `evm_mmse`, `evm_timing_mmse`) |
| Estimate MSE of linear interpolation against the double-precision model, Pedestrian-A at 3 and 120 km/h, Vehicular-B at 120 km/h, SUI-5, -5 to 30 dB SNR | within 0.25 dB | within 0.017 dB at every point | `make mse-grid` (32 points), `make test` (runs `faded_*`, 15 points, one of them with timing offsets up to 2 us) |
| Fault record latency after detection, and detection after the stimulus event | 2,000 cycles | 34 cycles and 19 cycles at most | `make test` (fault runs) |
| Input back-pressure | none | none in every run | `make test` |
| DFT engine rate, back-to-back transforms of 12 and 3,072 points | 4 points a cycle | 4.000 in and out | `make test` (run `dft_seed1`) |
| DFT accuracy against a double-precision transform and numpy.fft | 0.5 LSB RMS, 2.0 LSB peak (doc/design/dft.rst) | 0.38 LSB RMS, 1.37 LSB peak | `make test` (runs `dft_seed1` to `dft_seed3`) |
| DFT smoothing noise term against the study's L/M | within 5% | 1.2% | `make test` (run `fsmooth_noise`) |
| Solver rate, back-to-back four-layer MMSE-IRC segments at eight antennas, unit level | one segment every 64 cycles | 53.0 cycles a segment, also when every segment retries | `make test` (run `solve_seed1`) |
| DFT smoothing noise term at the top level, flat channel | within 5% of L/M | 0.18% | `make test` (run `dft_noise`) |
| Smoothed estimates at the top level against a NumPy double-precision model of the smoothing page | within quantization (4 LSB rms, 24 LSB peak) | 0.43 LSB rms, 2.3 LSB peak | `make test` (run `dft_numpy`) |
| Equalizer output at full load, four layers on every PRB, unit level | 32,760 beats a slot at one RE a cycle | 32,760 beats in 32,769 cycles | `make test` (run `eq_full`) |

Every output lane and every channel estimate compared at the top level is
bit-identical to the reference model written from the specification. The
synthesis figures of single units are in doc/synthesis.rst.

## Known issues

Features of the requirements that are not built yet:

- Multi-pilot averaging, the LMMSE banks and adaptive estimator selection.
  Every user whose estimator is not DFT is estimated by linear
  interpolation.
- Sounding reports, the LMMSE bank loader, and the SNR, delay spread and
  Doppler reports.
- Target 2 is measured for linear interpolation only, and target 3 not at
  all on the block, because validation refuses the other estimators and
  adaptive users are estimated by linear interpolation. The
  double-precision model has every estimator and the adaptive rule
  (doc/verification.rst, Double-precision model). The faded runs of
  averaging, DFT smoothing, LMMSE and adaptive users are known failures
  until then.
- Target 3 is missed by the selection rule itself. In double precision,
  with the model's banks, adaptive selection is up to 2.36 dB worse than
  the better fixed estimator with the reset thresholds and class map, and
  still 0.80 dB worse with values tuned on another seed
  (`dv/model/check_adaptive.py`, doc/verification.rst).
- DFT smoothing as doc/design/fsmooth.rst gives it leaves the code value
  W[(s start) mod 8] of the sub-band's first IDFT point on the estimates of
  a port with effective shift s, wherever s start is not a multiple of 8 (a
  sign flip at shift 1 and comb factor 2), and mirroring a
  sequence that still carries its timing ramp or code costs 20 to 25 dB of
  noiseless accuracy across the whole allocation. The double-precision
  model gives both figures (`dv/model/check_model.py`).
- MMSE-IRC EVM: `evm_irc` and `evm_timing_irc` fail while validation
  refuses RX_MMSE_IRC.

Failing or missing checks:

- `evm_timing_one_pilot` fails: a one-PRB user at comb 8 holds one pilot a
  symbol, so its timing ramp cannot be measured and its output keeps the
  ramp. doc/design/stats.rst states the limit.
- `pilot_long` fails: a pilot symbol 7 beats too long loses a third of its
  estimates and stalls the rest of its slot until a ring-full flush, because
  tce_ls starts the estimation pass only for a pilot symbol of status OK.
- An early layout-build run under back-pressure saw the channel estimate
  stream change its payload while stalled around a ring-full flush. The
  present suite does not reach that case, and its cause is not found.
- DFT smoothing misses its full-load budget at unit level: `fsmooth_full`
  delivers its first and last estimates 7,473 and 22,194 cycles after the
  pass's first input beat, against about 6,000 and 10,500. The last is bound
  by one estimate a cycle on the estimate stream. The DFT engine's latency
  is about (K + 1) N / 4 + 100 cycles for a size with K radix stages. The
  four-port case cannot run at the top level (`dft_full`, `dft_two_ports`
  and `dft_overrun` fail) while validation allows one layer a PRB. At the
  top level, one user on 256 PRBs (`dft_single`) gets its first segment
  4,899 cycles and its last estimate 16,674 cycles after the pilot symbol's
  last beat.
- DFT smoothing mirrors a sequence that still carries the port's timing
  ramp, so a timing offset spoils the whole allocation (doc/design/fsmooth.rst,
  Limits), and DFT smoothing loses to linear interpolation once a port has
  a timing offset.
- Timing: tce_ring (+633.5 ps) and tce_ras (+820.0 ps) meet at the slow
  corner when synthesized alone (`make synth SYN_TOP=<unit>`). tce_ls,
  tce_stats, tce_eq, tce_dft, tce_fsmooth and tce_solve have not been timed.
  In tce_solve the Gram matrix load and the noise normalization of a
  candidate pass work on 128-bit values in one cycle and are the likely long
  paths. The whole
  block has not been synthesized to the end: runs of `make synth` with
  hierarchical synthesis stayed under 3 GB but were stopped in the SHARE
  pass, the last after 30 minutes in it, because the stock script runs that
  pass whatever `SYNTH_ARGS` says (doc/synthesis.rst). No cell count or
  slack of the whole block exists.
- `make pnr` of the layout build did not finish: it was stopped in
  synthesis.
- Mutants: the table has 30 rows. M018 and M025 survive and are the two
  waivers that sign-off allows, each with its reason in
  `dv/known_failures.txt`: both are equivalent by reading, but eqy could not
  prove them. M028 is proved equivalent by `make mutants-equiv`. M024 (a
  one-count change of a sine table entry) survives since the rotation moved
  to the carrier subcarrier, even the run `eq_sine_sweep` that uses every
  table entry. It is listed, not waived, and its cause is not found. M016
  and M026 left the table with the per-layer solver's file, and M034 and
  M035 were drawn in their place. M034 is killed by `job_valid0`. M035, a
  reset value of the pair check's load register, survives and is listed as
  equivalent by reading, not proved.
- `make coverage` was not rerun on this release. Its last figures (94.2% of
  lines and 95.8% of branches) were merged from three runs on an older tree,
  and the test plan's cover points are counted from logs, not measured as
  cover properties.
- The formal proofs of `make formal` are bounded at 15 to 20 cycles and cover
  tce_ingress, tce_job and tce_finterp only.
- The report runs (report_contents, report_doppler, report_slverr,
  report_decerr, report_burst) are listed as known failures, because the
  sounding report is not built. LMMSE bank reads are failed on one beat in
  the tce_finterp unit testbench and in the bank runs of the top level. No
  run drives saturating full-scale input.
- The specified SNR measurement reads far low on small allocations at high
  SNR (down to -17 dB against the channel at 28 dB, comb factor 8, 1 us
  spread), and reads +127.9 dB when its noise term is zero or negative
  (doc/verification.rst, Measurement accuracy). Adaptive classes follow
  these values.
- A pilot symbol gets a mirror slot only if its first stored beat is
  subcarrier 0 of antenna group 0, and an error in the mirror copy alone is
  not counted.
- A flush request is lost, and not counted, when the ingress record queue is
  full. A flushed-sample record of tce_eq carries the context's lowest
  unfinished symbol, not one per owner.
- tce_stats takes about three cycles a pilot RE for the residuals, so it can
  stall tce_ls. It can also stall if the estimates of two ports of one
  segment arrive more than eight segments apart, and a missing estimate beat
  holds its segment with no time-out.
- The DMA gives each read client at most 64 beats in flight, which limits its
  read rate when memory latency is long.
