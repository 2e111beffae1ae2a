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
                +--> tce_finterp (linear) --+             | weights
                +--> tce_stats (timing, noise, means) ----+--> tce_solve
```

## Features

This release runs the whole top level end to end with no stand-ins:

- AXI4-Lite registers, a four-entry doorbell queue, descriptor fetch and
  validation, two job contexts and per-user abort (tce_job).
- Symbol reassembly against a slot timer with detection of missing,
  duplicate, short, long and late symbols, and pilot extraction
  (tce_ingress).
- A sample ring with SECDED on every sample and a mirror copy of each pilot
  symbol until its estimation pass ends (tce_ring).
- Least-squares pilot estimates with cover and cyclic-shift despreading over
  blocks of four pilots (tce_ls).
- Linear interpolation with edge extrapolation (tce_finterp).
- Per-port timing ramps, segment mean channels and residual noise variance
  (tce_stats).
- Single-layer MRC and MMSE weights in block floating point with pivot
  fallback (tce_solve).
- Time interpolation of weights, one RE a cycle through 32 complex MACs,
  timing ramp restoration, noise scale and per-user output packing (tce_eq).
- An AXI4 master with retries on SLVERR and DECERR (tce_dma), and a coalescing
  record queue, counters and a deadline watchdog (tce_ras).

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
make lint test elab formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default, reduced and layout builds, and a Verible format check |
| `make test` | every unit test and top-level run, directed and random on fixed seeds, with assertions on |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of ingress reassembly, job ordering and flush bounds (doc/formal.rst) |
| `make coverage` | line and branch coverage of rtl/ over every run (doc/coverage.rst, not in CI) |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy and run against its test |
| `make mutants-equiv` | eqy proofs that the surviving mutants with a `formal/mutant_<id>.eqy` file are equivalent to the design |
| `make synth`, `make pnr` | synthesis of the default build and layout of the layout build (not part of CI) |

## Measured results

Each figure comes from the make target named beside it, on the default build.
doc/verification.rst gives the test plan and the details.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Last output after a slot's last input beat, 273 PRB, 8 antennas, pilots {0, 1, 2, 13}, 16 single-layer users | 53,000 cycles | 28,908 cycles | `make test` (run `latency`) |
| Noise-only MSE at pilots, interpolated and extrapolated, D = 2, 4, 8, offset 0, relative to the reference study's terms | within 5% | within 1.5% over 20,480 realizations a comb factor; CI runs 2,048 | `make mse-full` (runs `mse_d2`, `mse_d4`, `mse_d8` of `make test` with fewer) |
| Noiseless flat-channel 256-QAM EVM through MRC | below -40 dB | -81.5 dB | `make test` (run `evm`) |
| Same with timing offsets up to 2 us | below -40 dB | -10.4 dB, a miss | `make test` (run `evm_timing`) |
| Fault record latency after detection | 2,000 cycles | 34 cycles at most | `make test` (fault runs) |
| Input back-pressure | none | none in every run | `make test` |

Every output lane and every channel estimate compared at the top level is
bit-identical to the reference model written from the specification. The
synthesis figures of single units are in doc/synthesis.rst.

## Known issues

Features of the requirements that are not built yet:

- Multi-pilot averaging, the LMMSE banks and adaptive estimator selection.
  DFT smoothing with port separation in the delay domain (tce_fsmooth, on
  four tce_dft engines) passes its unit tests but is not wired into tce_top:
  tce_ls does not produce its comb sequences yet, and validation rejects
  est_policy EST_DFT. Every user is estimated by linear interpolation.
- At unit level, DFT smoothing misses the budget of a full-load pass (first
  estimates about 6,000 and last about 10,500 cycles after the symbol): run
  fsmooth_full measures 7,473 and 22,194 cycles after the pass's first input
  beat, the last bound by one estimate a cycle on chan_est.
- The IRC covariance and the Cholesky MMSE-IRC solver. Validation accepts up
  to four layers on a PRB (doc/interface.rst, Validation), but no top-level
  run on main has more than one layer on a PRB yet.
- Sounding reports, the LMMSE bank loader, and the SNR, delay spread and
  Doppler reports.
- Targets 2 (estimate MSE within 0.25 dB of the double-precision model over
  the SNR grid and channel tables), 3 and 4 (bit-identical other users for
  every fault class) have no test yet beyond the runs listed above.

Failing or missing checks:

- `evm_timing` fails: with timing offsets up to 2 us the EVM is -10.4 dB.
  The design interpolates the LS estimates with the timing ramp still on them
  and removes the ramp only from the segment mean. The fix is to remove the
  ramp before interpolation.
- tce_ingress counts the data symbols of a flushed slot whose events had not
  left in REC_COUNT_FLUSHED, but tce_eq does not yet count the stored data
  symbols that it had not finished, so the sample accounting does not close
  for a flushed slot: `abort_slot`, `deadline`, `ring_full`, `soft_reset`
  and `reduced_soft_reset` fail on that check.
- `pilot_long` fails: a pilot symbol 7 beats too long loses a third of its
  estimates and stalls the rest of its slot until a ring-full flush.
  tce_ls starts the estimation pass of a pilot symbol only for status OK,
  not LONG.
- The latency of DMA error, ECC and ring-full records is measured from the
  design's own detection stamp, so a detection that came late would not be
  seen. The other fault runs also measure it from the stimulus event.
- Timing: tce_ring (+633.5 ps) and tce_ras (+820.0 ps) meet at the slow
  corner when synthesized alone (`make synth SYN_TOP=<unit>`). tce_solve,
  which failed by 2,368 ps, meets with +632 ps after pipelining, measured on
  an intermediate version of the change. tce_ls, tce_stats, tce_eq,
  tce_fsmooth and tce_dft have not been timed, and the whole block has not
  been synthesized to the end (`make synth` with hierarchical synthesis runs
  in under 1 GB but did not finish in the time available on the shared
  machine).
- `make pnr` of the layout build did not finish: it was stopped in synthesis.
- Mutants: `dv/mutants/table.tsv` has 26 rows, and 6 of them survived their
  runs when last run (M001, M007, M018, M020, M025, M028). M001 and M007 have
  since gained tests in job_rules0 and ingress_default0, and each was killed
  when applied to a copy of the tree and run alone; `make mutants` has not
  been rerun. M028 is an equivalent mutant, proved by `make mutants-equiv`
  (formal/mutant_m028.eqy). M018, M020 and M025 are listed with their reasons
  in `dv/known_failures.txt`. None is waived. M006 is now killed by
  `eq_flush`, whose testbench checks that busy stays high while data symbols
  of a context wait. The line of M027 is gone since the equalizer packers
  were rebuilt, so its row left the table. On the packers before the
  rebuild, eqy (sat strategy, depth 5, packer_done left unmatched) proved
  M027 equivalent to the original.
- tce_eq still rotates each output lane by the ramp at its offset in the
  segment, whereas doc/design/eq.rst gives the ramp at the carrier
  subcarrier. The change waits for the ramp removal in tce_ls, because the
  two only give the specified output together.
- `make coverage` is not part of CI, because a full run takes over an hour
  on this machine. Its figures (94.2% of lines and 95.8% of branches in
  total) were merged from three runs on a tree that changed between them, so
  they are not the figure of one commit, and tce_stats misses the line target
  at 83.8%. The test plan's cover points are counted from logs, not measured
  as cover properties.
- The formal proofs of `make formal` are bounded at 15 to 20 cycles, which is
  short next to a slot, and cover tce_ingress, tce_job and tce_finterp only.
- Report writes and LMMSE bank reads have no SLVERR or DECERR run, because
  neither client is built.
- A segment shared by users on one comb (review findings 1 and 15, and the
  second review's uncorrectable pilot case) waits for the IRC path.
- tce_stats can stall if the channel estimates of two ports of one segment
  arrive more than eight segments apart, and a missing estimate beat holds its
  segment with no time-out. No estimator in this release does either.
- The DMA gives each read client at most 64 beats in flight, which limits its
  read rate when memory latency is long.
