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
- A sample ring with SECDED on every sample (tce_ring).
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
make lint test elab
```

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default, reduced and layout builds, and a Verible format check |
| `make test` | every unit test and top-level run, directed and random on fixed seeds, with assertions on |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy and run against its test |
| `make synth`, `make pnr` | synthesis of the default build and layout of the layout build (not part of CI) |

## Measured results

## Known issues
