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

What is not built yet is in the known-issues list (doc/known_issues.rst).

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

The test command is `make ci`, which runs lint, elab, test and the mutants of the units whose own tests pass. `.ci/run` installs what it needs and calls it.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Yosys (read_slang) on the whole design: no latch, loop, undriven or multiply driven net |
| `make test` | every self-checking test, ending in a `N passed, N failed` line |
| `make mutants` | planted one-line faults (deliberate test bugs) against their catching tests |
| `make model` | the Murphi ordering models (outside CI, needs the Debian package rumur) |
| `make synth`, `make pnr` | ASAP7 synthesis and layout (outside CI) |

## Results

Only figures that a make target measured are listed.

| figure | required | measured | target |
|---|---|---|---|
