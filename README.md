# Shangrao-RSP

Shangrao-RSP is the signal-processing block of a 4D imaging radar, written in SystemVerilog. It takes sixteen receive channels on four AXI4-Stream ports, runs the range FFT, writes a range-major cube to DRAM through one 256-bit AXI4 master, transforms it in Doppler in place, runs CFAR on the channel-summed power, turns each detection into point-cloud records through a 64 x 16 angle FFT, and writes them into a ring in DRAM. Software controls it over APB4. Frames overlap: the range work of frame n+1 runs while the back end finishes frame n.

```
 4x AXI4-S -> ingress -> repair+window -> range FFT -> cube writer --+
    (chirp buffer)                         (2 lanes)   (tile buffer) |
                                                                     v
 APB4 <-> control (registers, tables, sequencer)        memory port <-> AXI4 256b
                                                          ^   ^   ^
 point cloud <- angle engine <- detection list <- CFAR <- Doppler engine
   (ring)       (64x16 FFT)      (FIFO RAM)      (rows)   (plane buffers)
```

## Features

- 4, 8 or 16 receive channels, 12 transmit slots, range FFT of 128 to 1024 points and Doppler FFT of 32 to 256 points chosen per frame.
- Radix-2^2 single-path delay-feedback FFTs with a scaling bit per stage, convergent rounding and sticky overflow flags.
- Two cube slots in DRAM with ownership handed over on B responses, up to 32 reads outstanding, 4 KiB splitting and per-client bandwidth counters.
- CA-CFAR in Doppler with wrap-around, a detection list of up to 4,096 entries per frame with an overflow count.
- Point-cloud ring with frame headers and wrap-bit pointers, frame-done, frame-dropped and error interrupts.
- Staged profiles with a commit bit, double-banked coefficient tables, and region registers checked at every frame start.

What is not built yet is listed in Known issues, under Features not built.

## Layout

| folder | contents |
|---|---|
| rtl/ | RTL, one module per file, and the build file lists (`sgr_default.f` and one per tested build) |
| dv/ | testbenches, bus and device models, the Python reference model, the Murphi ordering models, test inputs in `dv/tests/cases/` |
| doc/ | interface specification, architecture, design review, known issues |
| sw/ | register header `sgr_regs.h` |
| syn/ | ASAP7 synthesis and layout configuration |
| scripts/ | test runner, lint, elaboration and mutant scripts |

## Use

The test command is `make ci`, which runs lint, test, elab, formal and the mutants of the units whose own tests pass. `.ci/run` installs what it needs and calls it.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Yosys (read_slang) on the whole design: no latch, loop, undriven or multiply driven net |
| `make test` | every self-checking test, ending in a `N passed, N failed` line |
| `make formal` | SymbiYosys proofs of the detection list, the frame sequencer and the memory port's read tags |
| `make mutants` | planted one-line faults (deliberate test bugs) against their catching tests |
| `make model` | the Murphi ordering models (outside CI, needs the Debian package rumur) |
| `make synth`, `make pnr` | ASAP7 synthesis and layout (outside CI) |

## Results

Only figures that a make target measured are listed.

| figure | required | measured | target |
|---|---|---|---|
| 16 x 512 range FFT chirp, back to back | about 4,100 cycles | 4,096 cycles | `make test` (dv/unit/range_fft/range_fft_full_rate.f) |
| 128 x 192 Doppler plane with fill and write-back | about 6,144 cycles | 6,148.5 cycles | `make test` (dv/unit/doppler/doppler_rate.f) |
| angle engine, detections back to back | 512 cycles each | 512.0 cycles | `make test` (dv/unit/angle/angle_rate.f) |
| range-Doppler rms error against float64, reference model at the full profile | at least 70 dB below the strongest cell | 97.8 dB below | `make test` (dv/unit/model/model_figures.f) |
| two targets 60 dB apart, reference model | both detected | both detected | `make test` (dv/unit/model/model_figures.f) |
| RTL against the reference model, N = 128, L = 32, three frames | bit-true | bit-true on every stage | `make test` (dv/top/e2e_small.f) |
| last record after the last chirp | within 15 ms | not measured | |
| useful beats during plane reads and cube writes | 80% and 70% | not measured | |
| core clock on ASAP7, per unit, pre-placement estimate | 360 MHz | CFAR -1,196 ps worst slack, nine other units positive, Doppler not run, block not run | `make floorplan` (outside CI) |

The accuracy figures come from the reference model. The RTL is bit-true to the model at the top level on small profiles only, so they carry over to the RTL where that holds. Everything not measured is listed in Known issues.

