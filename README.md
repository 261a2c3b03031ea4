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
- Every output port is driven from a flop. Each unit registers `rst_n` twice, which must be held low
  for at least three cycles. Every array over 4,096 bits is tiled from the ASAP7 RAM macros
  (`doc/memories.rst`).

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

| check | figure | target |
| --- | --- | --- |
| lint | Verilator `-Wall` and slang clean on every unit and on the default, `no_acq`, `no_data`, `no_vevl` and `one_engine` builds | `make lint` |
| synthesis lint | no latch, combinational loop, multiply driven net or net left undriven after elaboration in the five builds | `make elab` |
| tests | 54 registered tests, 53 pass and `top-review-rates-20` fails as a known issue: unit tests of every unit, top-level functional, reset and design review tests, and the five acceptance use cases at shortened length, with bound checkers on | `make test` |
| formal | 10 proofs: 9 unbounded with their cover tasks reached (FIFO order and count twice, dump arbiter fairness, command queue order, one completion per accepted command, NCO answer bound, slot sequence once per sample, code ownership, loop queue exactly once in order), and the loop processor bound of 400 cycles per dump, bounded to depth 410 | `make formal` |
| coverage | default build: lines 92.8 % (832 of 897), branches 97.1 % (1210 of 1246); no_acq 91.0 % and 97.6 %; no_data 92.6 % and 97.0 %; no_vevl 92.6 % and 97.1 %; one_engine 92.3 % and 96.9 %; 68 of 68 command cross bins; 17 of 19 test plan cover points (CP_LOSS and CP_CANCEL_COMMITTED missed, see Known issues) | `make coverage` |
| mutants | 30 rows (deliberate test bugs on copies): 25 killed, 2 proved equivalent, 2 waived, 1 surviving (`trk-001`, see Known issues) | `make mutants` |
| 120 Msps on 24 channels | one sample every three cycles with no overrun, every dump and every acquisition record bit-exact (shortened length) | `make test-top-dumps`, `make test-accept-load` |
| lock at 35 dB-Hz, models | 8 of 8 seeds lock at dump 32 (at dump 64 with the carrier phase 0.4 cycle off), no loss; noise alone 0 of 8; no false lock window on a side peak | `make model-lock` |
| joint tracking jitter | shortened run bit-exact against the loop model at 45 and 35 dB-Hz; the release length (8 seeds, 300 dumps after lock) was not completed | `make test-accept-jitter`, `make accept-jitter-full` |
| side-peak recovery | 3 of 3 corrected (shortened). At release length 20 of 20 were corrected within 100 dumps on an earlier RTL revision, before the registered reset and the new lock detector, and that run was not repeated | `make test-accept-sidepeak` |
| aided acquisition | shortened run: 1 of 1 detected and 0 of 1 false detections, bit-exact against the acquisition model; the release length (50 + 50 trials) was not completed | `make test-accept-acq`, `make accept-acq-full` |
| synthesis, full default design, ASAP7 slow corner | 904,763 cells, 217,413 registers, 134 RAM macros; worst slack -224.6 ps with ideal clocks and unbuffered wires (NCO lane state and loop sequencer paths), +5 ps by the synthesis tool's own layout estimate | `make synth` |
| synthesis per unit, ideal clocks | intake +321.1 ps (3,332 cells), nco +32.2 ps (149,957), rep +9.6 ps (181,997), corr +61.6 ps (230,877), trk +89.5 ps (58,232, 59 macros), ctl +2.3 ps (161,929, 20 macros), acq +5.2 ps (113,598, 32 macros), each at full size | `make synth-<unit> BLOCK_PARAMS_<unit>=` |
| layout, intake | setup +527.9 ps and hold +25.9 ps (slow), setup +1402.2 ps and hold +8.9 ps (fast), no router DRC, routed netlist proved equal to the RTL | `make pnr-intake`, `make equiv-pnr-intake` |
| layout, nco at one engine | setup +149.0 / hold +19.1 ps (slow), +305.1 / +9.2 ps (fast), no DRC, proved equal | `make pnr-nco`, `make equiv-pnr-nco` |
| layout, rep at one engine | setup +98.2 / hold +23.6 ps (slow), +270.0 / +9.7 ps (fast), no DRC, proved equal | `make pnr-rep`, `make equiv-pnr-rep` |
| layout, corr at one engine | setup +496.0 / hold +33.3 ps (slow), +994.8 / +9.4 ps (fast), no DRC, proved equal | `make pnr-corr`, `make equiv-pnr-corr` |
| layout, trk at one engine | setup +439.3 / hold +28.4 ps (slow), +956.1 / +7.5 ps (fast), no DRC; equivalence not run | `make pnr-trk` |
| layout, acq at full size | setup +45.3 ps (slow) and +179.3 ps (fast), no DRC, hold -60.6 ps (slow) and -61.6 ps (fast) on `rst_n` paths; equivalence not run | `make pnr-acq` |
| layout, ctl at one engine | not closed: 358 router DRC violations between the output FIFO register-file macros | `make pnr-ctl` |

Unit figures were measured on each unit's own branch of the work before the units were merged, and
the nco layout is of a revision before its last one-hot fix. The RTL is 12,921 lines in 78 files, with 12 macro pin lists.

## Known issues

The checks below fail, were not run, or hold only in part. Failing checks that still run in CI are
also listed in `dv/known_issues.txt`, which keeps them from failing the run while printing them.
Because of the open items marked as possible corruption or hang, this is not declared release 1.0.

- Possible corruption, open: an acquisition handoff whose result waits longer than the 256-sample
  handoff lead (23 channels starting on one boundary with retunes queued, or the stream held off)
  has no specified outcome and may start the channel on a passed sample. A code write accepted a
  few cycles after the evaluation of a start on the same idle channel has begun is neither refused
  nor waited for. Both are open findings of the design review (`doc/design_review.rst`), with no
  test yet.
- A `CMD` write with only some byte strobes set has no specified outcome (design review).
- Release-length acceptance runs were not completed: joint tracking (`make accept-jitter-full`,
  about 10 hours on a free 8-core machine) and aided acquisition (`make accept-acq-full`, about 28
  hours with three jobs). Both were started and stopped before any process ended. The side-peak
  release figure in the table is from an earlier RTL revision.
- `test-top-review-rates-20` fails: the range check of the acquisition arithmetic refuses every
  search below 20.46 Msps, so acquisition at the lowest sample rate of the requirements is
  impossible as specified. The test stays in and is listed in `dv/known_issues.txt`.
- Below 40 dB-Hz the side-peak monitor does not reliably see a side peak, so a channel holding on
  one can be reported locked (seen in 1 of 4 development runs at 35 dB-Hz, outside `make model-lock`).
- Synthesis of the full default design misses the clock by 224.6 ps with ideal clocks (NCO lane state
  and loop sequencer paths) although each unit meets it alone (best of two attempts, `make synth`).
  Control meets by only 2.3 ps, and repeated runs of one unit moved by up to 190 ps.
- Layout: control at one engine does not route (358 DRC violations at the output FIFO register-file
  macros, best of two attempts, `make pnr-ctl`), and a command-queue test block does not either (782,
  `make pnr-cmdq`), because the register-file pins sit next to the supply straps. The acquisition
  engine misses hold by 61.6 ps on the paths from `rst_n` to its reset register and through the
  handshake gates (one attempt, `make pnr-acq`). The reduced whole design was not laid out again,
  the gate-level simulation (`make gate-sim`) was not run, and equivalence was proved only for the
  routed intake, nco, rep and corr blocks.
- The handshake outputs are gated by the raw `rst_n`, which leaves a timed path from the `rst_n` port
  to eleven output ports (design review). `rst_n` must be held low for three cycles.
- Mutant trk-001 survives without a test or a proof (equivalent from reset, listed in
  `dv/known_issues.txt`).
- Every tiled RAM keeps its last read word in flops, because the macro output is undefined after a
  cycle without a read. The register file's read of the word being written is taken as the old word
  from the PDK's behaviour, which its timing library does not state. The formal proofs read the 1R1W
  wrapper as a plain array, so only `test-ram` checks the tiling.
- The control evaluator still serves one channel per turn, so its evaluation bound grows with the
  number of channels waiting (17 + 14 (N - 1) cycles, 339 with all 24).
- The acquisition model takes the capture start time from the design through a bound hook, and the
  carrier phase of the handoff start is not compared. The measurement-record check of C/N0, state and
  mode runs in the review tests only, not in the acceptance tests.
- Two cover points of the test plan are no longer hit at the top level: CP_LOSS (no coverage scenario
  loses lock with the new lock detector) and CP_CANCEL_COMMITTED (the race of a cancel with a commit
  moved with the pipeline timing). Both are listed in `dv/known_issues.txt`. The per-build coverage
  figures were measured after a run of the whole test set in which the control and acquisition unit
  tests were repeated alone (a stale register table, and a clash of two runs in one build folder).
