# Laon-GNSS E5 tracking block

This repository holds two IPs: the E5 tracking block described first, and the interference
mitigation front end `lao_ifm`, a companion block with its own top, tests, documents and figures
(last section).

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
| `rtl/` | RTL, one folder per unit, `.f` file lists (`rtl/lao.f`, `rtl/builds/*.f` for each shipped build), macro pin lists in `rtl/macros/`; the front end in `rtl/ifm/` with its builds in `rtl/ifm/builds/` |
| `sw/lao_regs.h`, `sw/lao_ifm_regs.h` | register maps for software, also used by the testbenches |
| `dv/` | bound checkers, unit testbenches, the C++ top-level harness, generator and reference models, macro simulation models, formal harnesses, coverage and mutant scripts; the front end's in `dv/ifm/`, and the register table rows that both top-level harnesses read in `dv/common/` |
| `doc/` | interface specification, arithmetic, loop, acquisition and memory notes, design review, test plan, verification; the front end's in `doc/ifm/` |
| `syn/` | constraints and layout settings |
| `tools/` | the commands of the simulator, synthesis, router and equivalence checker (see `tools/README.rst`) |

## Release

This is release 1.0 of the block. It ships the five builds below with every feature above. This
revision also mends the faults found at the ports after the release (`doc/design_review.rst`,
Review at the ports), and the acquisition, control and reduced blocks were laid out again on it.
The measured results give each figure with the make target that measured it, and the known issues
say which targets are missed or were not run, and why.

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
| `make synth-units` | synthesis of every unit at full size |
| `make pnr-<block>`, `make equiv-pnr-<block>` | layout of a block at both corners with its check, and equivalence of the routed netlist with the RTL |
| `make pnr` | the release check of layout: every block of `PNR_BLOCKS` (all blocks of both IPs) synthesized, laid out, checked and its routed netlist proved equal to the RTL, `PNR_JOBS` (2) blocks side by side, then the gate-level runs of the intake, reduced and front end netlists; any miss fails it |
| `make equiv` | both netlists of every block of `PNR_BLOCKS` proved equal to the RTL |
| `make figures` | the synthesis and layout tables below, from the reports of those runs; a missing report or figure fails |
| `make gate-sim` | the synthesized intake and reduced-build netlists started from X in the simulator |

## Measured results

Each figure names the make target that measured it. `doc/verification.rst` has the details and
says what was run at which length. Figures are from the RTL of this release unless the row says
otherwise.

| check | figure | target |
| --- | --- | --- |
| lint | Verilator `-Wall` and slang clean on every unit and on the default, `no_acq`, `no_data`, `no_vevl` and `one_engine` builds | `make lint` |
| synthesis lint | no latch, combinational loop, multiply driven net or net left undriven after elaboration in the five builds | `make elab` |
| tests | 78 registered tests: unit tests of every unit, top-level functional, reset, register, random power-up, design review and cover point tests, and the five acceptance use cases at shortened length, with bound checkers on. In the last run of `.ci/run` on this revision 77 pass and `top-review-handoff-late` fails in its late half as a known issue | `make test` |
| formal | 11 proofs, all passing on this revision: 10 unbounded with their cover tasks reached (FIFO order and count twice, dump arbiter fairness, command queue order, one completion per accepted command, the time-load rule of searches and the record of each taken result, NCO answer bound, slot sequence once per sample and the time-load report, code ownership, loop queue exactly once in order, loop CORDIC magnitude bound), and the loop processor bound of 400 cycles per dump, bounded to depth 410 | `make formal` |
| coverage | default build lines 92.9 % (873 of 940), branches 97.2 % (1228 of 1264); no_acq 91.4 % and 97.6 %; no_data 92.8 % and 97.1 %; no_vevl 92.8 % and 97.2 %; one_engine 92.7 % and 97.0 %; 68 of 68 command cross bins; 19 of 19 test plan cover points | `make coverage` |
| mutants | 32 rows (deliberate test bugs on copies), run on this revision after `ctl-009` was pointed at its line, which the change of control had moved (same old text): 27 killed, 3 proved equivalent (`trk-001` by the CORDIC bound proof and an equivalence proof of the discriminator within it), 2 waived | `make mutants` |
| 120 Msps on 24 channels | one sample every three cycles with no overrun, every dump and every acquisition record bit-exact, measurement C/N0, state and mode checked (shortened length) | `make test-top-dumps`, `make test-accept-load` |
| full load at release length | five passes, each with 1336 to 1374 dumps, 48 measurement and 20 symbol records bit-exact, 80 of 80 cross cells, the racing search detected and released in PULL_IN; 4,485,894 cycles, on the RTL before the side-peak lock change | `make test-accept-load ACCEPT_LENGTH=full` |
| parameter range at release length | every edge at 120 and 20 Msps and the longest dump bit-exact in all five shipped builds, on the RTL before the side-peak lock change | `make test-accept-range-<build> ACCEPT_LENGTH=full` |
| release harness speed | 273,000 cycles per CPU second on the one-engine build without acquisition (5,776,366 cycles in 21.1 s of CPU, 92 s of wall clock on the shared machine), against about 9,700 for the checker harness of `make test` | `make accept-speed` |
| aided acquisition search length, model | 5 steps of 4 ms are the fewest that reach 95 % detection with at most 1 % false detections at 42 dB-Hz in the release window: 59 of 60 detected and 0 of 60 false, against 52 of 60 with 4 steps (`doc/acquisition.rst`) | `make model-acq-curve ACQ_CURVE_TRIALS=60` |
| lock at 35 dB-Hz, models | use case 1 conditions (120 Msps, 0.1-chip spacing, reset loops): 8 of 8 seeds lock at dump 1,024, at the end of the first confirmation run, with no loss and no false lock window in 1,100 dumps | `make model-lock LOCK_CASES=signal35` |
| lock at 45 dB-Hz and on noise, models | at 45 dB-Hz 8 of 8 seeds lock, 7 at dump 32 and one at dump 64; noise alone 0 of 8; from the nearest side peak 8 of 8 corrected by dump 96 at 45 and at 40 dB-Hz, then locked by dump 96 at 45 dB-Hz, while at 40 dB-Hz, where most window estimates read below 40 dB-Hz, none locked within its 100 dumps; no false lock window | `make model-lock LOCK_CASES=signal45,noise,side45,side40` |
| side peak at 35 dB-Hz, models | 20 runs of 1,100 dumps started on the nearest side peak (20 Msps): no lock report and no window closed with lock off the main peak; 11 of 20 corrected within 300 dumps, 18 of 20 within the run; the two left on the side peak never report lock | `make model-lock LOCK_CASES=side35 LOCK_RATE=20e6` |
| side peak at 35 dB-Hz, RTL | two channels on the nearest side peaks and one on the main peak, every dump, measurement and event bit-exact against the loop model over 40 dumps, no lock before the confirmation run ends although the main-peak channel shows phase and code lock | `make test-top-review-side-weak` |
| joint tracking jitter | shortened run bit-exact against the loop model at 45 and 35 dB-Hz; the release length (8 seeds, 300 dumps after lock) was started and had not ended (Known issues) | `make test-accept-jitter`, `make accept-jitter-full` |
| side-peak recovery | 3 of 3 corrected (shortened). At release length, on the RTL with the side-peak lock, 20 of 20 corrected within 100 dumps (reported at dump 32, 64 or 96) and settled within 0.029 chip, 32,695,239 cycles | `make test-accept-sidepeak`, `make test-accept-sidepeak ACCEPT_LENGTH=full` |
| aided acquisition | shortened run: 1 of 1 detected and 0 of 1 false detections, bit-exact against the acquisition model; at release length (5 steps of 4 ms) 1 of 50 batches ended, detected with the signal and not without it, bit-exact (Known issues) | `make test-accept-acq`, `make accept-acq-full` |
| acquisition sample rates | bit-exact searches with handoff at 20, 40, 41, 80, 82 and 120 Msps | `make test-top-review-rates-20` and the other `test-top-review-rates-*` |
| synthesis and layout | see the two tables below | `make synth-units`, `make synth`, `make synth-reduced`, `make pnr`, `make pnr-<block>`, `make equiv-synth-<block>`, `make equiv-pnr-<block>`, `make figures` |
| gate level | the synthesized intake and reduced-build (183,193 cells) netlists leave reset from X with every control output known and pass their register test; both ran on this revision in `make pnr` | `make gate-sim`, `make pnr` |

### Synthesis and layout

Synthesis runs at the ASAP7 slow corner against the 2,778 ps clock. The units are built at full
size, the default build with eight engines and the reduced build with one engine and no
acquisition. The first slack column uses ideal clocks and fan-out wire loads before buffering, the
second the synthesis tool's estimate of the layout.

| unit | worst slack, ideal clocks | by the layout estimate | cells | registers | macros |
| --- | --- | --- | --- | --- | --- |
| intake | +321.1 ps | +353.0 ps | 3,332 | 684 | 0 |
| nco | +168.3 ps | +14.0 ps | 155,651 | 46,304 | 0 |
| rep | +116.9 ps | +59.0 ps | 197,578 | 39,848 | 24 |
| corr | +51.2 ps | +24.0 ps | 230,614 | 60,455 | 0 |
| trk | +243.8 ps | +237.0 ps | 57,472 | 16,359 | 60 |
| acq | +31.9 ps | +47.0 ps | 113,686 | 24,579 | 34 |
| ctl | +56.4 ps | +8.0 ps | 160,022 | 33,272 | 34 |
| default build | -89.7 ps | +10.0 ps | 923,303 | 219,252 | 151 |
| reduced build | +85.5 ps | +37.0 ps | 183,193 | 49,300 | 87 |

Layout runs at both corners (slow and fast), from one config (`syn/config.mk`) and the SDC of
each IP. The default build is past 40,000 cells, so the tracking block is laid out unit by unit,
and every unit is laid out: intake at full size, the NCO, replica, correlator, loop and control
units with one engine (each is past 40,000 cells at eight engines; the loop unit does not shrink
with the engines but keeps the one-engine build of the others), and the acquisition engine whole at
full size. `cmdq` is the command queue of control on its own, and `reduced` is the whole design at
one engine without acquisition. The front end is laid out whole in both builds (`ifm`, four
stages and a look-ahead of 128, and `ifm_min`). Both netlists of each block are proved equal to
the RTL.

| block | setup / hold, slow | setup / hold, fast | router DRC | unrouted nets | instances | synthesized netlist | routed netlist |
| --- | --- | --- | --- | --- | --- | --- | --- |
| intake | +534.6 ps / +29.8 ps | +1386.4 ps / +9.2 ps | 0 | 0 | 9,988 | proved | proved |
| nco | +712.9 ps / +2.8 ps | +1184.0 ps / +9.1 ps | 0 | 0 | 73,064 | proved | proved |
| rep | +848.0 ps / +23.7 ps | +1173.7 ps / +9.1 ps | 0 | 0 | 118,106 | proved | proved |
| corr | +498.2 ps / +32.6 ps | +999.6 ps / +7.7 ps | 0 | 0 | 98,369 | proved | proved |
| trk | +372.0 ps / +66.0 ps | +1054.3 ps / +18.1 ps | 0 | 0 | 248,100 | proved | proved |
| acq | +502.7 ps / +45.8 ps | +894.9 ps / +4.7 ps | 0 | 0 | 682,114 | proved | proved |
| ctl | +138.7 ps / +22.8 ps | +799.3 ps / +6.1 ps | 0 | 0 | 175,631 | proved | proved |
| cmdq | +967.6 ps / +21.9 ps | +1219.6 ps / +9.7 ps | 0 | 0 | 20,193 | proved | proved |
| reduced | +429.9 ps / +65.2 ps | +921.4 ps / +10.6 ps | 0 | 0 | 652,016 | proved | proved |
| ifm | +435.8 ps / +44.2 ps | +1280.2 ps / +7.5 ps | 0 | 0 | 264,208 | proved | proved |
| ifm_min | +395.3 ps / +18.5 ps | +1246.5 ps / +7.3 ps | 0 | 0 | 79,701 | proved | proved |

Every figure of these two tables is of the RTL of this revision, from `make figures`, after plain
`make synth` (8 min) and `make pnr` (22 min 27 s on 8 cores with `PNR_JOBS`=2, about 23 GB written
under `build/`) on a clean clone, then `make synth-units` and `make equiv-synth-<block>` for every
block. The replica block is laid out for the first time. Only control's RTL changed in this
revision (a taken result that no longer answers its search is discarded), and its figures moved
down: synthesis at full size from +120.2 ps to +56.4 ps (one engine, `make synth-ctl`, from
+104.3 ps to +76.6 ps), and its layout's setup at the slow corner from +279.6 ps to +138.7 ps and
hold at the fast corner from +7.0 ps to +6.1 ps. Every other block gave the same figures as before.

## Known issues

The checks below fail, were not run, or hold only in part. Failing checks that still run in CI are
also listed in `dv/known_issues.txt`, which keeps them from failing the run while printing them.
Release 1.0 is declared with these misses, each with its best figure and reason. No data corruption
or hang is known in the RTL since the faults of the review at the ports were mended.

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
- Synthesis of the default build misses the clock by 89.7 ps with ideal clocks (`make synth`), in
  control's record builder (`lao_ctl_rec`, from the round-robin pointer of the status records
  through the pick of a channel and its completion into the record words); the layout estimate
  gives +10 ps, and control's own layout meets setup by 138.7 ps. Control alone meets by 56.4 ps at
  full size (`make synth-units`). Synthesis is repeatable: the same RTL, tools and script give the
  same figure. A change anywhere in a build still moves a path that has little margin by 100 ps
  or more, because the whole build is mapped and sized together. Before the last change of
  control (the discard of a result met by a release) the default build missed by 81.2 ps in the
  first stage of the acquisition engine's search multiplier, and one commit earlier in that
  revision it met by 34.5 ps with the same acquisition RTL. Two mends were tried and not kept,
  each clearing its path and moving the miss to another: copies of the multiplier's operand
  registers kept apart in synthesis (then -79.8 ps in the replica unit, whose `s1_slot` registers
  synthesis joins across the eight engines, and the engine alone fell from +31.9 ps to +10.9 ps),
  and a status pick built from two lowest-set-bit encodes in place of one wrapped addition per
  channel (then -98.2 ps on the same replica path). The acquisition engine (+31.9 ps), the
  correlator (+51.2 ps), control (+56.4 ps) and the reduced build (+85.5 ps) meet the clock by less
  than 100 ps. The runs are listed in `tools/README.rst`.
- Layout closes with no router violation and positive setup and hold slack at both corners on
  every block (table above), with the hold repair of the acquisition, loop and reduced blocks
  aimed 25 ps past zero and the loop unit placed at 30 % (`syn/config.mk` gives the reasons). The
  thinnest hold margins are +2.8 ps at the slow corner on nco and +4.7 ps at the fast corner on
  acq.
- The layout check times the ports against a virtual clock whose latency follows the arrival of
  the clock tree, in the router's own timing, through the final report (`tools/README.rst`). The
  constraints file that the flow writes beside each layout (`6_final.sdc`) holds that latency as
  one early and one late value for both corners. A review re-timed every layout with the open
  timer from that file, the routed netlist and its parasitics: there the fast-corner hold of output
  ports reads negative on 10 of 11 blocks, down to -51.8 ps on acq, -40.4 ps on the reduced build
  and -34.2 ps on ctl, and the slow-corner setup of ctl reads +237.2 ps. The router's timing of
  the same files gives the figures of the table, so the written file is not a sign-off input; a
  mode for each corner, which would write each corner's latency, was not tried.
- Both corners extract with the platform's one set of RC rules and time the RAM macros with their
  one library, as the PDK has no other; only the standard cells have a slow and a fast library.
- The layout check does not count slew, capacitance or fan-out limits, which the requirements do
  not name. The reduced build has one max-slew violation, on a hold buffer (413 ps against the
  320 ps limit, in the flow's final report).
- The control block routes since the 128 x 64 register file was dropped (`doc/memories.rst`). Its
  pins end 24 nm from its own supply rails, and a command queue block of six of them left 572
  router violations with the 2 um placement halo and 1,286 with a 10 um halo, so the floorplan
  settings tried could not clear it. The single-port macros were not needed.
- The equivalence proofs of the routed netlists still decide only with the synthesis stages as
  hints, which the checker uses to guide its search and does not trust.
- `.ci/run` ran once on a clean clone of this revision's final RTL and tests (`af65429`), with an
  empty HOME, on the 8-core machine while synthesis and equivalence runs shared it, and passed in
  33.6 minutes, over the half-hour aim: 12 of 12 proofs, lint and synthesis lint of every build,
  113 of 114 tests (`top-review-handoff-late` listed), every coverage target and both mutant
  tables. Later commits changed `README.md`, `tools/README.rst` and the setup code of two top
  test files (the search window of `top-review-acq-cancel-handoff` through the shared helper, one
  start for the three handoff runs of the rules tests), after which `top-review-acq-cancel-handoff`,
  `top-review-handoff-retunes` and `top-review-code-eval` were run again and pass, and
  `top-review-handoff-late` fails as before (5 errors in its late half, 304,351 cycles).
- `test-top-review-handoff-late` fails in its late half (listed in `dv/known_issues.txt`). That
  half holds the output stream and fills the command queues of idle channels, then expects the
  acquire to fail as handoff late (reason 8), but the result is taken on time and the acquire
  completes done. No port-level test reaches reason 8, and the specification forces it by no route
  through the ports. A late handoff needs control to take the result more than 192 samples after
  the handoff sample, 576 cycles at 120 Msps. A status record that waits for space holds only its
  own channel, so a held output stream does not delay the result, and a time load fails the
  acquire with reason 7 first. The late rule is checked at the unit level
  (`make test-ctl-handoff-late`), and the on-time half passes.
- The design review case (23 channels starting on one sample with retunes queued, and a detection
  on the same boundary) is built at the ports by `test-top-review-handoff-retunes`, with the
  stream running and held, and it passes with every handoff on time. Under the evaluation bound
  its result waits at most 17 + 14 x 23 + 11 = 350 cycles, and the trials measured at most
  18 cycles between the offer and the take. The review's 578 cycles equal
  17 + 14 x 22 + 11 x 23, as if each of the 23 starts were served like a result, while the bound
  adds 11 cycles only for acquisition results and pull-in failures. With 23 pull-in failures
  served while a result waits the bound would allow up to 603 cycles, so it does not rule out a
  late handoff there, but it does not force one either, and no test builds that case. The test
  was run on its own (2 minutes 26 seconds on one core), not in a run of `.ci/run`.
- Below 40 dB-Hz a joint pilot channel takes lock only at the end of a side-peak confirmation run
  of 32 windows, so at 35 dB-Hz it reports lock at dump 1,024 instead of 32. `PULL_IN` must be at
  least 1,024 for a channel that may start below 40 dB-Hz, and a release-length joint tracking run
  at 35 dB-Hz lasts about 1,324 dumps instead of about 330. At 35 dB-Hz the monitor corrects only
  11 of 20 side-peak starts within 300 dumps (`make model-lock LOCK_CASES=side35 LOCK_RATE=20e6`),
  and a channel left on the side peak stays unlocked. Complete confirmation runs are compared with
  the reference model only in the loop unit testbench (`make test-trk`). The top-level test at
  35 dB-Hz covers the first window, because a full run takes 1,024 dumps. The run mean on the side
  peak lies only 2.5 deviations beyond the run threshold (`doc/loop.rst`), so a side peak that goes
  32 windows without a correction could still be confirmed, about once in 160 such runs by a normal
  approximation. None was in the 20 runs.
- The coverage build of the control unit testbench compiled one generated C++ file of about 12 MB,
  in which Verilator had inlined every test of the testbench into the function of its initial block
  (183,000 lines). Each test is now called in a fork of its own, so the largest generated file is
  about 4 MB and no function exceeds 33,000 lines. The two builds were started together on the
  shared machine (load 40 to 55, `BUILD_JOBS=2`, niced): the new one finished in 44.8 minutes and
  passed its run, and the old one was still compiling the 12 MB file after 106 minutes. The CI
  wall clock of this revision is 26.1 minutes.
- The bounded loop processor proof reaches its depth of 410 in about 20 minutes on a loaded
  machine, so each proof task has 3,000 s of wall clock.
- Every tiled RAM keeps its last read word in flops, because the macro output is undefined after a
  cycle without a read. No user may read the word written in the same cycle, which the register
  file's timing library does not define, and an assertion bound to every wrapper checks it in every
  simulation. The formal proofs read the 1R1W wrapper as a plain array, so only `test-ram` checks
  the tiling.
- The control evaluator still serves one channel per turn, so its evaluation bound grows with the
  number of channels waiting (17 + 14 (N - 1) cycles, 339 with all 24). `make test-ctl-eval-bound`
  measures it at the ports with 2 cycles to spare at the tightest; a visit whose channel choice
  changed in the cycle before it reads its queue head in one extra cycle, within that bound.
- The acquisition model takes the capture start time from the design through a bound hook. The
  capture times are the engine's scheduling choice, which the specification bounds but does not
  fix, and no port shows them. After a time load in mid-search the scoreboard compares the
  acquisition record on its search fields only, because the specification leaves its time and
  handoff phase without meaning.
- The step from the loop CORDIC's magnitude outputs to the discriminator's inputs in the `trk-001`
  argument is checked in simulation by assertions, not proved.
- After a secondary sync, `STATE` [16] and the measurement record's w6 [20] read 1 only once the
  first dump that carries the wipe has reached control, one integration after the boundary on
  which the sync update applied, because the NCO unit sends control no notice of an applied sync
  update. A measurement sample inside that integration shows the adjusted secondary indices with
  w6 [20] at 0. The model lets a measurement within 1,024 samples of a change of the flag show
  either value, and that window is a choice of the testbench, not a bound of the specification.
- The register test (`test-top-regs-reserved`) found these points that the interface
  specification leaves open. The RTL and the test agree on each, and the specification was not
  changed. The `ST_FLAGS` row calls [31:1] reserved while the text stores all 32 bits. No sentence
  says that a field written outside its range is stored as written. `STATE` is read-only but names
  its bit 18 W1C. The response to a write of a read-only word is not given, and `DROP_*` and
  `OVERRUN_COUNT` are cleared by any write. `LOOP3` [23:20] is not listed. In the front end's
  smallest build `BLANK_WIN` resets its pre-blanking window to 112, outside 0 to `LOOKAHEAD` - 1.
- An abort during the handoff multiplies of a search is handled by the same clear of the
  multiplier and checked by the acquisition checker in every test. `test-top-review-acq-cancel-handoff`
  places a release at every cycle from before the search decides until its record has left, but
  the ports do not show which of those cycles the cancel meets inside the engine.
- The channel table of `test-top-reset` masks each read with the implemented bits, so it cannot
  see a reserved bit that reads back. `test-top-regs-reserved` covers that case.
- A time load before an acquire's request reaches the engine is taken to reach the sample stream
  ahead of the search's first capture (about 35 cycles of range checks and code reads against at
  most about 20 cycles from the intake to the engine). This comes from reading the RTL and was not
  measured.


# Interference mitigation front end

`lao_ifm_top` is a companion IP in the same repository, usable alone between an 8-bit complex ADC
and a receiver's sample port, such as the tracking block's. A cascade of adaptive notch stages
removes continuous-wave and narrowband interference, and a pulse blanker with a look-ahead delay line
then zeroes the samples around strong pulses such as DME and TACAN beacons. An output stage brings
the stream back to 8 bits with a programmable gain. One sample leaves for every sample taken, at a
fixed latency, and the measurement mark travels with its sample. The block shares only the reset
wrapper and the AXI4-Lite interface definition with the tracking block. Its documents are in
`doc/ifm/` (interface specification, arithmetic, theory and targets, design review, verification).

```
   in_valid, in_i/q, in_strobe
              |
      +-------v------+    +--------------+         +--------------+    +--------------+
      |  lao_ifm_in  |--->| lao_ifm_notch|-- ... ->| lao_ifm_blank|--->|  lao_ifm_out |---> out_valid,
      | overrun, mark|    |   stage 0    |         | floor, hits, |    | gain, round, |     out_i/q,
      | tags, windows|    |  ... stage   |         | delay line,  |    | saturate,    |     out_strobe
      | input power  |    | NUM_NOTCH - 1|         | duty limit   |    | power, clips |
      +-------^------+    +-------^------+         +-------^------+    +-------+------+
              |                   |   staged settings      |                   | snapshots
              +-------------------+-----------+------------+-------------------+
                                              |
                                      +-------v-------+
                           s_axil --->|  lao_ifm_regs |---> irq
                                      +---------------+
```

## Features

- Sample port of 8-bit I and Q with a valid strobe and no backpressure, at most one sample every
  three cycles (120 Msps at 360 MHz); a closer sample is dropped and counted.
- `NUM_NOTCH` (1 to 4) complex single-pole, single-zero notch stages with a zero adapted by a
  normalized gradient, pole contraction 1 - 2^-r by shift and subtract, update frozen on pulses,
  engagement with hysteresis, and a cascade rule that keeps the engaged stages a prefix. Software
  can freeze, release, seed and reset each stage.
- Pulse blanker on the notched stream: magnitude, noise floor with a time constant of 2^k samples,
  fixed or floor-relative threshold, pre- and post-blanking windows under the settings of their
  hit, a look-ahead of `LOOKAHEAD` (16 to 128) samples, and a duty limit.
- Output gain in steps well under 1 dB, rounding and saturation to 8 bits.
- Shadow settings applied by a tag on the next input sample, so that every sample is processed under
  one configuration, and stage commands tagged the same way.
- Statistics in windows of 2^n samples captured in snapshot registers with a sequence count: input
  and output power, clips, hits, pulses, blanked samples, duty-limit events, notch saturations.
- The measurement mark leaves on `out_strobe` with its own sample. The latency is `LOOKAHEAD`
  samples plus 9 + 6 x `NUM_NOTCH` cycles.
- Every output port is driven from a flop, and `rst_n` is registered twice in each unit.

## Shipped builds

| build | file list | parameters |
| --- | --- | --- |
| ifm_default | `rtl/ifm/builds/ifm_default.f` | `NUM_NOTCH=4`, `LOOKAHEAD=128` |
| ifm_min | `rtl/ifm/builds/ifm_min.f` | `NUM_NOTCH=1`, `LOOKAHEAD=16` |

`sw/lao_ifm_regs.h` holds the register map.

## Running

The block's checks run in the same make targets as the tracking block's (`make lint`, `make test`,
`make elab`, `make formal`, `make coverage`, `make mutants`). Its tests are named `test-ifm-*`.

| target | what it does |
| --- | --- |
| `make lint-ifm`, `make elab-ifm` | lint and synthesis lint of the units and both builds |
| `make coverage-ifm` | line and branch coverage of the block from its top tests, and its cover points |
| `make ifm-top-seeds` | every top test of both builds on seeds 1 to 8 |
| `make soak-ifm-blank` | the blanker unit test on eight seeds of a million samples in both builds |
| `make accept-ifm-full` | the acceptance cases at release length (8 seeds of 100 ms after convergence), `ACCEPT_JOBS` processes side by side |
| `make synth-ifm`, `make synth-ifm_min` | synthesis of a build at the ASAP7 slow corner with the tracking block's clock and the front end's own constraints (`syn/lao_ifm_top.sdc`), which its layout reads too |
| `make pnr-ifm`, `make equiv-synth-ifm`, `make equiv-pnr-ifm` | layout of a build at both corners, and equivalence of its netlists with the RTL |
| `make gate-sim-ifm`, `make gate-sim-ifm_min` | the synthesized netlist started from X in the simulator |

## Measured results

| check | figure | target |
| --- | --- | --- |
| lint | Verilator `-Wall` and slang clean on every unit and both builds | `make lint` |
| synthesis lint | no latch, combinational loop, multiply driven net or net left undriven in both builds | `make elab` |
| tests | 36 registered tests, all passing on this revision: the model's hand-worked checks, the notch and blanker unit tests against the model, the blanker from X, two bring-up tests, the 12 top tests in each build (the register test among them), the five acceptance cases shortened and the chained test | `make test` |
| seeds | 176 of 176 top test runs pass on seeds 1 to 8 in both builds, on a revision before the last register file change; 44 of 44 on seeds 2 and 3 on the final RTL | `make ifm-top-seeds` |
| blanker soak | 16 of 16 runs of a million samples pass | `make soak-ifm-blank` |
| formal | the input stage proved unbounded: one sample handed on per sample taken, drops flagged, mark and tags on the right sample | `make formal-ifm_in` |
| coverage | lines 100 % (163 of 163), branches 95.5 % (315 of 330), 17 of 17 cover points | `make coverage-ifm` |
| mutants | 30 rows of the block's own table (deliberate test bugs on copies, `dv/ifm/mutants/mutants.tsv`): 28 killed, 2 waived with their reasons; the table ran in 5 min 45 s | `make mutants` |
| no interference, release length | 8 seeds: 0.00 dB loss, no stage engaged, nothing blanked (target at most 0.2 dB, no stage, at most 10^-4 blanked) | `make accept-ifm-full` |
| one CW at J/N 30 dB, release length | 8 seeds: engaged after 14,071 to 16,653 samples (target 20,000), 0.93 dB mean loss, 0.33 to 2.96 dB by seed (target 1 dB); float model 0.88 dB | `make accept-ifm-full` |
| two CWs at 25 dB, one drifting, release length | 4 of 8 seeds run: 0.66 dB mean (target 1.5 dB); float model 0.59 dB | `make accept-ifm-full` |
| DME pulse pairs, release length | 4 of 8 seeds run: 0.34 dB mean (target 1 dB), 5.7 % blanked; float model 0.34 dB | `make accept-ifm-full` |
| CW and DME, release length | 4 of 8 seeds run: 1.16 dB mean (target 1.5 dB), 5.4 % blanked; float model 1.14 dB; each run fails its interrupt check (Known issues) | `make accept-ifm-full` |
| design against float model | within 0.14 dB in all 28 release-length runs (target 0.5 dB), every run bit-exact against the fixed-point model | `make accept-ifm-full` |
| shortened acceptance cases | none 0.00 dB, CW 0.44 dB (engaged at 16,401 samples), two CWs 1.54 dB, DME 0.55 dB, CW and DME 0.84 dB, one seed each, each within 0.5 dB of the float model and bit-exact | `make test-ifm-accept-*` |
| chained with the tracking block | one-engine build behind the front end with a CW at J/N 30 dB: the channel locks once and holds within 0.019 chip and 12 Hz over the last half of the run (shortened) | `make test-ifm-chain` |
| synthesis, default build | 88,847 cells, 15,917 registers, no macro; worst slack -247.0 ps with ideal clocks, in the notch stage, +119 ps by the synthesis tool's layout estimate | `make synth-ifm` |
| layout, default build | setup +435.8 ps and hold +44.2 ps (slow), setup +1280.2 ps and hold +7.5 ps (fast), no router DRC or unrouted net; synthesized and routed netlists proved equal | `make pnr-ifm`, `make equiv-synth-ifm`, `make equiv-pnr-ifm` |
| synthesis and layout, ifm_min | 27,499 cells, 4,866 registers, -177.9 ps with ideal clocks (+1 ps by the layout estimate); layout setup +395.3 ps and hold +18.5 ps (slow), setup +1246.5 ps and hold +7.3 ps (fast), no router DRC or unrouted net; both netlists proved equal | `make synth-ifm_min`, `make pnr-ifm_min`, `make equiv-synth-ifm_min`, `make equiv-pnr-ifm_min` |
| gate level | both synthesized netlists leave reset from X with every control output known, the first `LOOKAHEAD` outputs zero and unmarked, one output per sample and every mark out | `make gate-sim-ifm`, `make gate-sim-ifm_min` |

## Known issues

- Synthesis of the default build misses the clock by 247.0 ps with ideal clocks and unbuffered
  wires, all of it in the notch stages (stage 4 of a notch stage, from its filter state or product
  into the output register and the next stage's input).
  The layout of the same build meets setup by 435.8 ps at the slow corner, and the synthesis
  tool's layout estimate gives +119 ps. The smallest build misses by 177.9 ps in the same way. Two restructurings of that stage did not improve
  the ideal-clock figure, and the path was not pipelined further.
- `make accept-ifm-full` fails. 28 of its 40 runs were made (all seeds of the clean and one-CW cases
  and seeds 1 to 4 of the other three), and 12 were not run for lack of time. In every CW and DME
  run the stages behind the first engage and disengage on the residual of the first notch, 3 to 6
  disengagements in 105 ms, which fails the run's interrupt check. The floating-point model does the
  same, so the cascade rule of the plan does not stop later stages from taking the residual of an
  earlier notch. One CW engages three stages in every design run, and two CWs engage all four.
- One CW seed 1.5 MHz from the carrier loses 2.96 dB, because the limit of the zero caps the notch
  depth near 42 dB. The mean of the 8 seeds meets the target.
- A notch stage's filter state cannot saturate from an 8-bit input (|x1| stays below 2^26 against
  its 28-bit clamp), so the saturation counts, `SNAP_SAT`, `STICKY[1]` and `IRQ_STATUS[5]` are only
  checked at zero at the ports, and the clamp logic is reached only by the notch unit test. The
  blanker's rule that a part of -32768 has a magnitude of 32767 is likewise reached only by its unit
  test.
- The bound checkers slow simulation about 35 times, so the acceptance and chained builds run
  without them. The top-level and unit tests run with them.
- The check that a blanked sample leaves as zero sees a zero entering the output stage leave as
  zero, and the blanker's own checker sees its decision; no single rule ties the decision to the
  output port.
- Verilator 5.052 counts no taken branch of an `if (...) return` inside a function, so a few
  branches of the register file's decode and clamp functions and of the output clamp stay missed in
  coverage although tests run them.
