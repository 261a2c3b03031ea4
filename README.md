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

Each figure names the make target that measured it. `doc/verification.rst` has the details and
says what was run at which length.

| check | figure | target |
| --- | --- | --- |
| lint | Verilator `-Wall` and slang clean on the default, `ACQ_EN=0`, `DATA_TAPS_EN=0`, `VEVL_TAPS_EN=0` and one-engine builds | `make lint` |
| synthesis lint | no latch, combinational loop, undriven or multiply driven net in the five builds | `make elab` |
| tests | 44 of 44 pass: unit tests of every unit, top-level functional and design review tests, and the five acceptance use cases at shortened length, with bound checkers on | `make test` |
| formal | 6 of 6 unbounded proofs (FIFO order and count, dump arbiter fairness, command queue order, NCO answer bound, code ownership) | `make formal` |
| coverage | lines 91.9 % (712 of 775), branches 96.8 % (1073 of 1108) of the RTL as Verilator counts them; 68 of 68 command cross bins; 17 of 19 test plan cover points (2 missed, see Known issues) | `make coverage` |
| mutants | 30 rows: 24 killed, 1 proved equivalent, 2 waived, 3 surviving (see Known issues) | `make mutants` |
| 120 Msps on 24 channels | one sample every three cycles with no overrun, every dump bit-exact | `make test-top-dumps`, `make test-accept-load` |
| side-peak recovery | 20 of 20 runs corrected within 100 dumps at 40 dB-Hz (release length) | `make test-accept-sidepeak ACCEPT_LENGTH=full` |
| aided acquisition | shortened run: 1 of 1 detected with the handoff 0.08 chip from the true phase, 0 of 1 false detections | `make test-accept-acq` |
| joint tracking jitter, fixed-point model against the floating-point model on the same samples | 45 dB-Hz: +0.32 dB (8 seeds, 300 measurements from lock). 35 dB-Hz: no lock report, so the measurement cannot start (see Known issues); measured from dump 100 instead, +0.12 dB | `make model-jitter` |
| synthesis, full default design, ASAP7 slow corner | 1,519,958 cells, 386,463 registers; worst slack -247 ps with ideal clocks and unbuffered wires, +6 ps by the synthesis tool's own layout estimate | `make synth` |
| layout, intake unit | setup +638.6 ps and hold +24.1 ps (slow), setup +1323.6 ps and hold +7.9 ps (fast), routed, no DRC, netlists proved equal to the RTL | `make pnr-intake`, `make equiv-pnr-intake` |
| layout, one engine without acquisition (412,559 cells) | routed with no DRC, hold met at both corners, setup -112.7 ps at the slow corner on port-to-port paths (see Known issues) | `make pnr-reduced` |

The RTL is 10,600 lines in 57 files. Synthesis, layout, equivalence and gate-level runs are outside
the per-landing CI. `tools/README.rst` lists the tools behind each step and their versions.

## Known issues

The checks below fail or were not run. Failing checks that still run in CI are also listed in
`dv/known_issues.txt`, which keeps them from failing the run while printing them.

- Layout timing: the one-engine build without acquisition misses setup by 112.7 ps at the slow corner
  (best of two layout runs, `make pnr-reduced`). Every failing path is port to port: the ready and
  valid outputs are gated with `rst_n`, and the AXI4-Lite `awready` and `wready` depend on
  `awvalid` and `wvalid`. Registering those outputs would need the reset rule of the interface
  specification to allow one cycle.
- Synthesis timing with ideal clocks misses in several units (`make synth-units`): ctl -461.9 ps,
  nco -290.0 ps, acq -212.5 ps, trk -159.9 ps. The register-to-register paths among them passed
  after layout in the one-engine build. The full default design and the acquisition engine were
  never laid out.
- Equivalence of the one-engine build, synthesized and routed, ended without a verdict after 2,350 s
  each (`make equiv`). Only the intake unit is proved equal to its RTL.
- The 1R1W RAM wrapper has no macro mapping, so the output FIFO, the command queues and the loop
  queue and state are synthesized as flops. `rst_n` reaches about 114,000 flops unbuffered from the
  port.
- Synthesis reports undriven nets in control without the acquisition engine (`res_q`, `acq_rec`,
  `acq_rec_gen` in the evaluator), which `make elab` does not flag, and reads past the end of the
  three-entry slot arrays in the NCO lane and the replica engine.
- Joint tracking at 35 dB-Hz: with the reset lock thresholds the loop never reports lock, so the
  acceptance measurement "300 dumps after lock" cannot start (`make model-jitter`). The full-length
  RTL jitter runs (about 11 hours, `make accept-full`) and the 50 + 50 acquisition trials were not
  run. The shortened runs are bit-exact only.
- Mutants trk-001, acq-001 and ctl-001 survive without a test or a proof. The first two are
  equivalent from reset but not proved, and both waivers are taken by intake-002 and intake-003.
- Two cover points of the test plan are not hit by the coverage runs: CP_HANDOFF_RELEASE and
  CP_SLEW_BACKWARD (`make coverage`). The scenarios exist and pass (`test-top-review-handoff-release`,
  `test-top-review-slew`), but the cover points do not see them, and the cause has not been traced.
- The control evaluator serves one channel at a time, so its evaluation bound grows with the number
  of channels waiting (339 cycles with all 24, as the interface specification states).
- Four RTL files hold more than 600 lines of logic (`lao_ctl_eval.sv` 800, `lao_trk_core.sv` 689,
  `lao_acq_search.sv` 666, `lao_nco_lane.sv` 603).
- The testbench compares neither the C/N0, state and mode fields of measurement records nor
  acquisition results bit-exactly at the top level (no acquisition model exists yet). The record
  checker keeps records across a reset.
