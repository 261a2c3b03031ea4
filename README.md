# Laon-GNSS E5 tracking block

Laon-GNSS is a 24-channel Galileo E5 wideband tracking receiver in synthesizable SystemVerilog. Each
channel has 13 complex correlators and tracks the E5a and E5b pilots jointly through an eight-phase
AltBOC subcarrier replica. Eight correlator engines each serve three channels in a fixed slot
rotation, a shared loop processor closes the carrier and code loops, and an optional aided
acquisition engine hands code phase and Doppler to a channel. The reference flow is ASAP7 with one
360 MHz clock, which gives 120 Msps at one sample every three cycles.

```
             smp_i/q, smp_valid, meas_strobe
                          |
                    +-----v------+        +-------------+
                    | lao_intake |------->|   lao_acq   |<-----+
                    | DC, 4 bit, |  slot  | snapshot,   |      |
                    | histogram  |  bus   | 256 correl. |      |
                    +-----+------+        +------+------+      |
                          | FIFO                 | handoff      | pilot code
                    +-----v------+  ticks  +-----v------+ +-----+------+
   loop updates --->|  lao_nco   |-------->|  lao_ctl   | |  lao_rep   |<--- s_axi (code load)
   (lao_trk)        | slots, NCOs|--+      | registers, | | code RAM,  |
                    | commits    |  |      | commands,  | | windows,   |
                    +------------+  |      | records    | | replicas   |
                                    |      +--+-----+---+ +-----+------+
                                    |         |     |           | replicas
                                    |  s_axil-+     +--> m_axis |
                                    |                     +-----v------+
                                    +-------------------->|  lao_corr  |
                                                          | 8 engines, |
                                                          | dumps      |
                                                          +-----+------+
                                                                | dumps
                                                          +-----v------+
                                                          |  lao_trk   |
                                                          | PLL, FLL,  |
                                                          | DLL, sync  |
                                                          +------------+
```

## Features

- 24 channels (3 per engine, `NUM_ENGINES` from 1 to 8), 13 complex 28-bit taps per channel:
  full-band very-early, early, prompt, late and very-late, E5a and E5b pilot early, prompt and late,
  E5a and E5b data prompt.
- Sample port of 8-bit I and Q with DC removal, programmable requantization to 4 bits, a magnitude
  histogram for an external AGC and an overrun counter.
- Per-channel 32-bit carrier NCO with a whole-cycle count, code NCO with a 14-bit chip index and a
  32-bit fraction, and a subcarrier phase derived from the code phase through a programmable ratio.
- Code memory of 3 x 4 x 16,384 chips per engine with code lengths from 1 to 16,384, loaded by
  software over AXI4. Secondary codes of up to 128 chips.
- Loop processor with CORDIC discriminators, FLL-assisted pull-in, secondary-code sync, second- and
  third-order PLL, carrier-aided DLL, extended coherent integration in 40-bit sums, C/N0 and lock
  detectors, and a side-peak monitor.
- Aided acquisition engine with a 4 ms snapshot, 256 parallel correlators, up to 1,024 code phases x
  64 Doppler bins and 8 noncoherent steps (`ACQ_EN`).
- AXI4-Lite registers, per-channel command queues with acquire, track-joint, track-E5a, track-E5b,
  retune and release, and records on a 64-bit AXI4-Stream.
- Build parameters remove the acquisition engine (`ACQ_EN`), the data taps (`DATA_TAPS_EN`) and the
  very-early and very-late taps (`VEVL_TAPS_EN`).

## Layout of the repository

| folder | content |
| --- | --- |
| `rtl/` | RTL, one folder per unit, `.f` file lists (`rtl/lao.f`, `rtl/builds/*.f` for each shipped build) |
| `sw/lao_regs.h` | register map for software, also used by the testbench |
| `dv/` | bound checkers, unit testbenches, the C++ top-level harness, generator and reference models |
| `doc/` | interface specification, arithmetic notes, design review, verification |
| `syn/` | constraints and layout settings |
| `tools/` | the commands of the simulator, synthesis, router and equivalence checker (see `tools/README.rst`) |

## Running

`make lint test elab formal coverage mutants` is the check that CI runs (`.ci/run` installs what it needs and calls it).

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each unit and each shipped build |
| `make test` | unit and top-level tests on fixed seeds, with assertions, from random initial state |
| `make elab` | synthesis lint of each shipped build: no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutant table run against its tests |

## Measured results

RESULTS_PLACEHOLDER

## Known issues

KNOWN_ISSUES_PLACEHOLDER
