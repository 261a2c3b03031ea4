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

## Release

This is release 1.0 of the block. It ships the five builds below with every feature above. The
measured results give each figure with the make target that measured it, and the known issues say
which targets are missed or were not run, and why.

## Shipped builds

| build | file list | parameters |
| --- | --- | --- |
| default | `rtl/builds/default.f` | eight engines, 24 channels, every feature |
| no_acq | `rtl/builds/no_acq.f` | `ACQ_EN=0` |
| no_data | `rtl/builds/no_data.f` | `DATA_TAPS_EN=0` |
| no_vevl | `rtl/builds/no_vevl.f` | `VEVL_TAPS_EN=0` |
| one_engine | `rtl/builds/one_engine.f` | `NUM_ENGINES=1`, three channels |

## Running

`.ci/run` installs what CI needs and calls `make -k formal lint test elab coverage mutants`. When
only check targets are named, make runs `JOBS` jobs side by side (the core count by default; give
`JOBS=2` on a smaller machine). Every proof, test, coverage run and shared simulator build is one
job, each harness is built once, and `-k` lets every check finish and report after a failure, which
still fails the run. Results go to `build/logs/`. The release-length runs, synthesis, layout,
equivalence and gate-level runs are outside CI.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each unit and each shipped build |
| `make test` | unit and top-level tests on fixed seeds, with assertions, from random initial state |
| `make elab` | synthesis lint of each shipped build: no latch, loop, multiply driven net, and no net left undriven after elaboration |
| `make formal` | the SymbiYosys proofs of `dv/formal/` |
| `make coverage` | line and branch coverage of the RTL in every shipped build, the command cross and the test plan's cover points |
| `make mutants` | the mutant table (deliberate test bugs, applied to copies) run against its tests |
| `make accept-full` | every acceptance use case at release length on the release harnesses (no bound checkers), `ACCEPT_JOBS` processes side by side |
| `make accept-speed` | cycles per second of the release harness on the shortened joint-tracking run |
| `make model-acq-curve` | detection and false detection of aided acquisition against the noncoherent step count, on the acquisition model |
| `make synth`, `make synth-<unit>`, `make synth-reduced` | synthesis of the default build, of one unit, or of the one-engine build without acquisition, at the ASAP7 slow corner |
| `make pnr-<block>`, `make equiv-pnr-<block>` | layout of a block at both corners, and equivalence of the routed netlist with the RTL |
| `make gate-sim` | the synthesized intake and reduced-build netlists started from X in the simulator |

## Measured results

Each figure names the make target that measured it. `doc/verification.rst` has the details and
says what was run at which length. Figures are from the RTL of this release unless the row says
otherwise.

| check | figure | target |
| --- | --- | --- |
| lint | Verilator `-Wall` and slang clean on every unit and on the default, `no_acq`, `no_data`, `no_vevl` and `one_engine` builds | `make lint` |
| synthesis lint | no latch, combinational loop, multiply driven net or net left undriven after elaboration in the five builds | `make elab` |
| tests | 66 registered tests, 65 pass and `top-review-handoff-late` fails in its late half as a known issue: unit tests of every unit, top-level functional, reset, design review and cover point tests, and the five acceptance use cases at shortened length, with bound checkers on | `make test` |
| formal | 11 proofs: 10 unbounded with their cover tasks reached (FIFO order and count twice, dump arbiter fairness, command queue order, one completion per accepted command and the time-load rule of searches, NCO answer bound, slot sequence once per sample and the time-load report, code ownership, loop queue exactly once in order, loop CORDIC magnitude bound), and the loop processor bound of 400 cycles per dump, bounded to depth 410 | `make formal` |
| coverage | on the previous release's RTL (the final run's coverage step had not finished when this was written): default build lines 92.9 % (847 of 912), branches 97.1 % (1212 of 1248); no_acq 91.4 % and 97.6 %; no_data 92.8 % and 97.1 %; no_vevl 92.8 % and 97.2 %; one_engine 92.5 % and 97.0 %; 68 of 68 command cross bins; 19 of 19 test plan cover points | `make coverage` |
| mutants | 32 rows (deliberate test bugs on copies): 27 killed, 3 proved equivalent (`trk-001` by the CORDIC bound proof and an equivalence proof of the discriminator within it), 2 waived | `make mutants` |
| 120 Msps on 24 channels | one sample every three cycles with no overrun, every dump and every acquisition record bit-exact, measurement C/N0, state and mode checked (shortened length) | `make test-top-dumps`, `make test-accept-load` |
| full load at release length | five passes, each with 1336 to 1374 dumps, 48 measurement and 20 symbol records bit-exact, 80 of 80 cross cells, the racing search detected and released in PULL_IN; 4,485,894 cycles, on the RTL before the side-peak lock change | `make test-accept-load ACCEPT_LENGTH=full` |
| parameter range at release length | every edge at 120 and 20 Msps and the longest dump bit-exact in all five shipped builds, on the RTL before the side-peak lock change | `make test-accept-range-<build> ACCEPT_LENGTH=full` |
| release harness speed | 273,000 cycles per CPU second on the one-engine build without acquisition (5,776,366 cycles in 21.1 s of CPU, 92 s of wall clock on the shared machine), against about 9,700 for the checker harness of `make test` | `make accept-speed` |
| aided acquisition search length, model | 5 steps of 4 ms are the fewest that reach 95 % detection with at most 1 % false detections at 42 dB-Hz in the release window: 59 of 60 detected and 0 of 60 false, against 52 of 60 with 4 steps (`doc/acquisition.rst`) | `make model-acq-curve ACQ_CURVE_TRIALS=60` |
| lock at 35 dB-Hz, models | 8 of 8 seeds lock at dump 32 (at dump 64 with the carrier phase 0.4 cycle off), no loss; noise alone 0 of 8; no false lock window on a side peak | `make model-lock` |
| joint tracking jitter | shortened run bit-exact against the loop model at 45 and 35 dB-Hz; the release length (8 seeds, 300 dumps after lock) was started and had not ended (Known issues) | `make test-accept-jitter`, `make accept-jitter-full` |
| side-peak recovery | 3 of 3 corrected (shortened). At release length, on the RTL with the side-peak lock, 20 of 20 corrected within 100 dumps (reported at dump 32, 64 or 96) and settled within 0.029 chip, 32,695,239 cycles | `make test-accept-sidepeak`, `make test-accept-sidepeak ACCEPT_LENGTH=full` |
| aided acquisition | shortened run: 1 of 1 detected and 0 of 1 false detections, bit-exact against the acquisition model; at release length (5 steps of 4 ms) 1 of 50 batches ended, detected with the signal and not without it, bit-exact (Known issues) | `make test-accept-acq`, `make accept-acq-full` |
| acquisition sample rates | bit-exact searches with handoff at 20, 40, 41, 80, 82 and 120 Msps | `make test-top-review-rates-20` and the other `test-top-review-rates-*` |
| synthesis, full default design, ASAP7 slow corner | 911,649 cells, 218,826 registers, 134 RAM macros; worst slack +10.5 ps with ideal clocks and unbuffered wires, on the loop processor divider, +6 ps by the synthesis tool's own layout estimate | `make synth` |
| synthesis per unit, ideal clocks | on revisions of this release a few commits before the final RTL: nco +140.6 ps (155,484 cells), ctl -53.4 ps (164,902 cells, 20 macros, on the channel contexts), trk +194.0 ps (56,831 cells, 59 macros), acq +1.4 ps (113,563 cells, 32 macros); earlier releases: intake +321.1 ps (3,332), rep +9.6 ps (181,997), corr +61.6 ps (230,877), each at full size | `make synth-<unit> BLOCK_PARAMS_<unit>=` |
| synthesis, one engine without acquisition | -41.7 ps with ideal clocks (control evaluator into the interrupt status), +3 ps by the synthesis tool's own layout estimate, on a revision before the last control changes | `make synth-reduced` |
| gate level | the synthesized intake and reduced-build (177,190 cells) netlists leave reset from X with every control output known and pass their register test | `make gate-sim` |
| layout, intake | setup +527.9 ps and hold +25.9 ps (slow), setup +1402.2 ps and hold +8.9 ps (fast), no router DRC, routed netlist proved equal to the RTL | `make pnr-intake`, `make equiv-pnr-intake` |
| layout, nco at one engine | setup +149.0 / hold +19.1 ps (slow), +305.1 / +9.2 ps (fast), no DRC, proved equal (earlier revision) | `make pnr-nco`, `make equiv-pnr-nco` |
| layout, rep at one engine | setup +98.2 / hold +23.6 ps (slow), +270.0 / +9.7 ps (fast), no DRC, proved equal (earlier revision) | `make pnr-rep`, `make equiv-pnr-rep` |
| layout, corr at one engine | setup +496.0 / hold +33.3 ps (slow), +994.8 / +9.4 ps (fast), no DRC, proved equal | `make pnr-corr`, `make equiv-pnr-corr` |
| layout, trk at one engine | setup +353.8 / hold +48.3 ps (slow), +1077.1 / +14.4 ps (fast), no DRC, synthesized and routed netlists proved equal, before the last trk timing change | `make pnr-trk`, `make equiv-pnr-trk` |
| layout, acq at full size | setup +39.0 / hold +46.7 ps (slow), setup +173.7 / hold -62.1 ps (fast), no router DRC (third attempt; the second reached hold -17.3 ps with 376 DRC violations); synthesized and routed netlists proved equal | `make pnr-acq`, `make equiv-pnr-acq` |
| layout, ctl at one engine | not closed: 590 router DRC violations around the output FIFO register-file macros and no signoff report (third attempt; best 358); synthesized and routed netlists proved equal before the last control changes | `make pnr-ctl`, `make equiv-pnr-ctl` |

The layouts and their equivalence proofs, the per-unit synthesis figures, the one-engine synthesis
and the gate-level run are of earlier revisions, as each row says, and were not repeated on the final
RTL. The full-design synthesis and the CI checks (lint, tests, synthesis lint, formal, coverage and
mutants) are of the final RTL.

## Known issues

The checks below fail, were not run, or hold only in part. Failing checks that still run in CI are
also listed in `dv/known_issues.txt`, which keeps them from failing the run while printing them.
Release 1.0 is declared with these misses, each with its best figure and reason. No data corruption
or hang is known in the RTL.

- `make accept-full` has not been run as a whole, so the wall clock of `make accept-full
  ACCEPT_JOBS=8` (at most 3 hours on a free 8-core machine) is not measured. Its parts ran one by
  one on the release harnesses, on a machine shared at a load of 40 to 55, where each process got
  10 to 25 % of a core. Full load, the parameter range of all five builds and side-peak recovery
  passed (table above).
  From the CPU rates of `make accept-speed` and `tools/README.rst` we expect about 90 minutes on a
  free 8-core machine, mostly joint tracking at 35 dB-Hz (up to 1,400 dumps, about 500 M cycles a
  seed) and the 100 acquisition trials (about 26.5 M cycles each). This is an estimate, not a
  figure.
- Joint tracking at release length (`make accept-jitter-full`) was started at 03:00 UTC on the RTL
  with the side-peak lock, one process at a time. Its first process (45 dB-Hz, seed 1) had run 39
  minutes with 4.4 minutes of CPU, of the about 7.5 it needs, when this was written, and none of the
  16 processes had ended, so this release has no jitter figure at release length.
- Aided acquisition at release length (`make accept-acq-full`, 5 steps of 4 ms) ran one trial at a
  time on the shared machine and had not finished. The first of its 50 batches ended with both
  records bit-exact against the acquisition model: the trial with the signal was detected with the
  handoff 0.084 chip from the truth, and the trial without it was not detected. The 45 of 50 and 2
  of 50 figures are not measured.
- The model run of 1,000 trials of each kind at 5 steps (`make model-acq-curve ACQ_CURVE_STEPS=5
  MODEL_JOBS=3`) had not finished either. After about 900 of its 1,000 pairs it counted 876
  detections (97.3 %) and 1 false detection (0.1 %).
- Synthesis of the full default design meets the clock by only 10.5 ps with ideal clocks, on the
  loop processor's divider. Runs of nearly the same RTL have moved by 50 to 100 ps, and the worst
  endpoints move between units from run to run, so the margin is not robust. The unit runs of
  control (-53.4 ps on the channel contexts, `make synth-ctl BLOCK_PARAMS_ctl=`) and of the
  one-engine build without acquisition (-41.7 ps on control paths, `make synth-reduced`) missed on
  revisions a few commits before this one and were not repeated.
- Layout does not close in two blocks, after three attempts each:
  - Control at one engine does not route. The best run left 358 router DRC violations between the
    output FIFO register-file macros (590 in the last run, which also stopped at extraction with 81
    layout faults, so it has no signoff timing), because the register-file pins sit next to the
    supply straps. A command-queue test block fails the same way (782, `make pnr-cmdq`).
  - The acquisition engine routes with no DRC violation in its last run but misses hold by 62.1 ps
    at the fast corner on the two paths from `rst_n` through the handshake gates to
    `ctl.req_ready` and `ctl.cancel_ready` (its best hold figure was -17.3 ps, with 376 DRC
    violations, in the run before). The port clock latency range of the stock flow spans both
    corners, so no hold repair can fit that port-to-port path at both corners.
  - The reduced whole design was not laid out again on this RTL.
- Equivalence was proved on earlier revisions of several blocks: intake, nco, rep and corr on the
  layouts of an earlier release, and the synthesized and routed trk, acq and ctl netlists on this
  release's RTL before the last timing changes in ctl and trk and the time-load fixes in ctl and
  nco. The routed checks of acq and ctl only decide with the synthesis stages as hints (the checker
  uses them to guide its search and does not trust them).
- `test-top-review-handoff-late` fails in its late half (listed in `dv/known_issues.txt`). No route
  through the ports is known to hold an acquisition result until its handoff is late: a held
  output stream delays only its own channel's status record, and a backlog of one command on each
  other channel delays a result by at most 339 cycles, short of the 576 cycles (192 samples) that a
  late handoff needs at 120 Msps. The design review case of 578 cycles (23 channels starting on one
  sample with retunes queued) has not been built as a port-level test. The late rule is checked at
  the unit level (`make test-ctl-handoff-late`).
- Below 40 dB-Hz the side-peak monitor does not reliably see a side peak, so a channel holding on
  one can be reported locked (seen in 1 of 4 development runs at 35 dB-Hz, outside `make model-lock`).
- The handshake outputs are gated by the raw `rst_n` (one port-open signal from each unit's reset
  register), which leaves a timed path from the `rst_n` port to eleven output ports (design review,
  open). `rst_n` must be held low for three cycles.
- The coverage build of the control unit testbench compiled one generated C++ file of about 12 MB,
  in which Verilator had inlined every test of the testbench into the function of its initial block
  (183,000 lines). Each test is now called in a fork of its own, so the largest generated file is
  about 4 MB and no function exceeds 33,000 lines. The two builds were started together on the
  shared machine (load 40 to 55, `BUILD_JOBS=2`, niced): the new one finished in 44.8 minutes and
  passed its run, and the old one was still compiling the 12 MB file after 106 minutes. `.ci/run`
  was not run again, so the CI wall clock of this release (36.7 minutes before the change, against
  the requirements' half hour) is not measured.
- The bounded loop processor proof reaches its depth of 410 in about 20 minutes on a loaded
  machine, so each proof task has 3,000 s of wall clock.
- Every tiled RAM keeps its last read word in flops, because the macro output is undefined after a
  cycle without a read. The register file's read of the word being written is taken as the old word
  from the PDK's behaviour, which its timing library does not state. The formal proofs read the 1R1W
  wrapper as a plain array, so only `test-ram` checks the tiling.
- The control evaluator still serves one channel per turn, so its evaluation bound grows with the
  number of channels waiting (17 + 14 (N - 1) cycles, 339 with all 24).
- The acquisition model takes the capture start time from the design through a bound hook, and the
  carrier phase of the handoff start is not compared. After a time load in mid-search the
  scoreboard compares the acquisition record on its search fields only, because the specification
  leaves its time and handoff phase without meaning.
- The step from the loop CORDIC's magnitude outputs to the discriminator's inputs in the `trk-001`
  argument is checked in simulation by assertions, not proved.
- A time load before an acquire's request reaches the engine is taken to reach the sample stream
  ahead of the search's first capture (about 35 cycles of range checks and code reads against at
  most about 20 cycles from the intake to the engine). This comes from reading the RTL and was not
  measured.

