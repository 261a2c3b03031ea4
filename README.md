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
| `rtl/` | RTL, one folder per unit, `.f` file lists (`rtl/lao.f`, `rtl/builds/*.f` for each shipped build), macro pin lists in `rtl/macros/` |
| `sw/lao_regs.h` | register map for software, also used by the testbench |
| `dv/` | bound checkers, unit testbenches, the C++ top-level harness, generator and reference models, macro simulation models, formal harnesses, coverage and mutant scripts |
| `doc/` | interface specification, arithmetic, loop, acquisition and memory notes, design review, test plan, verification |
| `syn/` | constraints and layout settings |
| `tools/` | the commands of the simulator, synthesis, router and equivalence checker (see `tools/README.rst`) |

## Shipped builds

| build | file list | parameters |
| --- | --- | --- |
| default | `rtl/builds/default.f` | eight engines, 24 channels, every feature |
| no_acq | `rtl/builds/no_acq.f` | `ACQ_EN=0` |
| no_data | `rtl/builds/no_data.f` | `DATA_TAPS_EN=0` |
| no_vevl | `rtl/builds/no_vevl.f` | `VEVL_TAPS_EN=0` |
| one_engine | `rtl/builds/one_engine.f` | `NUM_ENGINES=1`, three channels |

## Running

`make lint test elab formal coverage mutants` is the check that CI runs (`.ci/run` installs what it
needs and calls it). The release-length runs, synthesis, layout, equivalence and gate-level runs are
outside it.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each unit and each shipped build |
| `make test` | unit and top-level tests on fixed seeds, with assertions, from random initial state |
| `make elab` | synthesis lint of each shipped build: no latch, loop, multiply driven net, and no net left undriven after elaboration |
| `make formal` | the SymbiYosys proofs of `dv/formal/` |
| `make coverage` | line and branch coverage of the RTL in every shipped build, the command cross and the test plan's cover points |
| `make mutants` | the mutant table (deliberate test bugs, applied to copies) run against its tests |
| `make accept-full` | every acceptance use case at release length, `ACCEPT_JOBS` processes side by side |
| `make synth`, `make synth-<unit>` | synthesis of the default build or of one unit at the ASAP7 slow corner |
| `make pnr-<block>`, `make equiv-pnr-<block>` | layout of a block at both corners, and equivalence of the routed netlist with the RTL |

## Measured results

Each figure names the make target that measured it. `doc/verification.rst` has the details and
says what was run at which length. Figures are from the RTL of this release unless the row says
otherwise.

@@RESULTS@@

## Known issues

The checks below fail, were not run, or hold only in part. Failing checks that still run in CI are
also listed in `dv/known_issues.txt`, which keeps them from failing the run while printing them.
Because of the open items marked as possible corruption or hang, this is not declared release 1.0.

@@ISSUES@@
