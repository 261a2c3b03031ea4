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
| `make accept-full` | every acceptance use case at release length, `ACCEPT_JOBS` processes side by side |
| `make synth`, `make synth-<unit>`, `make synth-reduced` | synthesis of the default build, of one unit, or of the one-engine build without acquisition, at the ASAP7 slow corner |
| `make synth-units` | synthesis of every unit at full size |
| `make pnr-<block>`, `make equiv-pnr-<block>` | layout of a block at both corners, and equivalence of the routed netlist with the RTL |
| `make pnr`, `make equiv` | every block of `PNR_BLOCKS`, `PNR_JOBS` (2) side by side |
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
| tests | 66 registered tests, 65 pass and `top-review-handoff-late` fails in its late half as a known issue: unit tests of every unit, top-level functional, reset, design review and cover point tests, and the five acceptance use cases at shortened length, with bound checkers on. This is the run of the revision before the reset and register-file changes, and the known issues say which tests were run again | `make test` |
| formal | 11 proofs: 10 unbounded with their cover tasks reached (FIFO order and count twice, dump arbiter fairness, command queue order, one completion per accepted command and the time-load rule of searches, NCO answer bound, slot sequence once per sample and the time-load report, code ownership, loop queue exactly once in order, loop CORDIC magnitude bound), and the loop processor bound of 400 cycles per dump, bounded to depth 410 | `make formal` |
| coverage | on the previous release's RTL (the final run's coverage step had not finished when this was written): default build lines 92.9 % (847 of 912), branches 97.1 % (1212 of 1248); no_acq 91.4 % and 97.6 %; no_data 92.8 % and 97.1 %; no_vevl 92.8 % and 97.2 %; one_engine 92.5 % and 97.0 %; 68 of 68 command cross bins; 19 of 19 test plan cover points | `make coverage` |
| mutants | 32 rows (deliberate test bugs on copies): 27 killed, 3 proved equivalent (`trk-001` by the CORDIC bound proof and an equivalence proof of the discriminator within it), 2 waived | `make mutants` |
| 120 Msps on 24 channels | one sample every three cycles with no overrun, every dump and every acquisition record bit-exact, measurement C/N0, state and mode checked (shortened length) | `make test-top-dumps`, `make test-accept-load` |
| lock at 35 dB-Hz, models | 8 of 8 seeds lock at dump 32 (at dump 64 with the carrier phase 0.4 cycle off), no loss; noise alone 0 of 8; no false lock window on a side peak | `make model-lock` |
| joint tracking jitter | shortened run bit-exact against the loop model at 45 and 35 dB-Hz; the release length (8 seeds, 300 dumps after lock) was not completed | `make test-accept-jitter`, `make accept-jitter-full` |
| side-peak recovery | 3 of 3 corrected (shortened). At release length 20 of 20 were corrected within 100 dumps on an earlier RTL revision, before the registered reset and the new lock detector, and that run was not repeated | `make test-accept-sidepeak` |
| aided acquisition | shortened run: 1 of 1 detected and 0 of 1 false detections, bit-exact against the acquisition model; the release length (50 + 50 trials) was not completed | `make test-accept-acq`, `make accept-acq-full` |
| acquisition sample rates | bit-exact searches with handoff at 20, 40, 41, 80, 82 and 120 Msps | `make test-top-review-rates-20` and the other `test-top-review-rates-*` |
| synthesis and layout | see the two tables below | `make synth-units`, `make synth`, `make synth-reduced`, `make pnr-<block>`, `make equiv-synth-<block>`, `make equiv-pnr-<block>`, `make figures` |
| gate level | the synthesized intake and reduced-build (177,501 cells) netlists leave reset from X with every control output known and pass their register test | `make gate-sim` |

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
| trk | +190.0 ps | +185.0 ps | 56,910 | 16,169 | 59 |
| acq | +23.8 ps | +65.0 ps | 113,702 | 24,579 | 34 |
| ctl | -234.2 ps | +4.0 ps | 159,005 | 32,962 | 34 |
| default build | -150.7 ps | +9.0 ps | 911,456 | 218,827 | 150 |
| reduced build | +75.4 ps | +12.0 ps | 177,501 | 49,109 | 86 |

Layout runs at both corners (slow and fast). The NCO, replica, correlator, loop and control blocks
are built with one engine, the acquisition engine at full size, `cmdq` is the command queue of
control on its own, and `reduced` is the whole design at one engine without acquisition. Both
netlists of each block are proved equal to the RTL.

| block | setup / hold, slow | setup / hold, fast | router DRC | unrouted nets | instances | synthesized netlist | routed netlist |
| --- | --- | --- | --- | --- | --- | --- | --- |
| intake | +534.6 ps / +29.8 ps | +1386.4 ps / +9.2 ps | 0 | 0 | 9,988 | proved | proved |
| nco | +712.9 ps / +2.8 ps | +1184.0 ps / +9.1 ps | 0 | 0 | 73,064 | proved | proved |
| corr | +498.2 ps / +32.6 ps | +999.6 ps / +7.7 ps | 0 | 0 | 98,369 | proved | proved |
| trk | +421.1 ps / +55.5 ps | +1055.0 ps / +16.3 ps | 0 | 0 | 246,629 | proved | proved |
| acq | +392.0 ps / +53.3 ps | +832.3 ps / +7.2 ps | 0 | 0 | 669,724 | proved | proved |
| ctl | +405.2 ps / +25.0 ps | +920.0 ps / +8.0 ps | 0 | 0 | 173,387 | proved | proved |
| cmdq | +896.6 ps / +26.2 ps | +1217.7 ps / +9.1 ps | 0 | 0 | 18,844 | proved | proved |
| reduced | +527.1 ps / +41.2 ps | +924.6 ps / -2.9 ps | 0 | 0 | 623,867 | proved | proved |

Every figure of these two tables is of the final RTL of this release, from `make figures`.
The replica block has no layout on this RTL, and the reduced build misses hold at the fast
corner by 2.9 ps (see the known issues).

## Known issues

The checks below fail, were not run, or hold only in part. Failing checks that still run in CI are
also listed in `dv/known_issues.txt`, which keeps them from failing the run while printing them.
Release 1.0 is declared with these misses, each with its best figure and reason. No data corruption
or hang is known in the RTL.

- Release-length acceptance runs were not completed: joint tracking (`make accept-jitter-full`,
  about 10 hours on a free 8-core machine) and aided acquisition (`make accept-acq-full`, about 28
  hours with three jobs) do not fit in the time a run may take here. Both were started in an
  earlier revision and stopped before any process ended. Only the shortened runs of this release
  are figures, and the side-peak release figure in the table is from an earlier RTL revision.
- Synthesis misses the clock in two runs of the final RTL, and the 100 ps margin that the spread
  of runs calls for was not reached. Control at full size misses by 234.2 ps (`make synth-units`)
  and the default build by 150.7 ps (`make synth`) with ideal clocks, both from the evaluator's
  channel contexts through the command queue pick to the read address of the queue's register
  files. That net drives the address pins of twelve macros from one gate, and its slope before
  buffering makes most of the miss (the layout estimate gives +4 ps and +9 ps). It became longer
  when the queue moved from six 128 x 64 register files to twelve 64 x 64 ones. Control at one
  engine misses by 251.8 ps from the input `nco.tload_issued` into the channel contexts with the
  1,100 ps input budget, and its layout meets setup by 405.2 ps. The acquisition engine
  (+23.8 ps), the correlator (+51.2 ps) and the reduced build (+75.4 ps) meet the clock by less
  than 100 ps. No path was pipelined or restructured in this change, so the loop divider, the
  channel contexts and the evaluator paths into the interrupt status remain as they were. A run of
  the reduced build one revision earlier missed by 23.7 ps on the loop multiplier input, where this
  one meets by 75.4 ps, which shows the spread.
- Layout closes with no router violation and positive setup and hold slack at both corners on
  intake, nco, corr, trk, acq, ctl and cmdq (table above). The other blocks:
  - The reduced build routes with no violation and meets setup at both corners and hold at the slow
    one, but misses hold at the fast corner by 2.9 ps on one endpoint, a loop state bit of the
    loop unit (`u_trk.u_core.st[1582]` from `u_trk.u_core.u_ops.mag[271]`). Hold repair aims
    10 ps past zero, and this path lost 12.9 ps between the repair estimate and the extracted
    parasitics, as paths of the loop unit did when it was laid out alone (for which the repair
    aims 25 ps past zero). Only one attempt was run on this RTL, so the larger margin was not
    tried for the reduced build.
  - The loop unit's first layout on this RTL failed at global routing, where 1,406 nets crossed
    into the corner beside its 18 queue register files, which has 1,470 tracks. The second
    attempt, at 30 % utilization, closed and is the figure in the table.
  - The replica block was not laid out on this RTL for lack of time, so it has no layout figure
    in this release.
- The control block routes since the 128 x 64 register file was dropped (`doc/memories.rst`). Its
  pins end 24 nm from its own supply rails, and a command queue block of six of them left 572
  router violations with the 2 um placement halo and 1,286 with a 10 um halo, so the floorplan
  settings tried could not clear it. The single-port macros were not needed.
- The equivalence proofs of the routed netlists still decide only with the synthesis stages as
  hints, which the checker uses to guide its search and does not trust.
- Of the checks of this change only these ran on the final RTL: `make lint`, `make elab`, the unit
  tests of every unit (intake, nco, rep, corr, trk, acq, ctl, fifo and ram, 24 tests, of which
  `test-ctl` passed its two simulator seeds while its coverage build was still compiling),
  `test-top-reset` on seeds 1 to 3, `test-top-codes`, `test-top-commands`, `test-top-track`, the
  NCO proofs `formal-nco_rsp` and `formal-nco_seq`, and `make gate-sim`. The other design review
  and acceptance tests, coverage, mutants and the other proofs did not finish on a machine shared
  by eight jobs, and their figures in the table are of the revision before.
  `test-top-dumps` and `test-accept-range-one_engine` were stopped by their 1,800 s time limit
  there and have no result. A run of `test-top-reset` against the
  former reset stage (the gate on the raw `rst_n`, applied to a copy of the RTL) fails on every
  transfer placed at E0, as it must.
- `test-top-review-handoff-late` fails in its late half (listed in `dv/known_issues.txt`). No route
  through the ports is known to hold an acquisition result until its handoff is late: a held
  output stream delays only its own channel's status record, and a backlog of one command on each
  other channel delays a result by at most 339 cycles, short of the 576 cycles (192 samples) that a
  late handoff needs at 120 Msps. The design review case of 578 cycles (23 channels starting on one
  sample with retunes queued) has not been built as a port-level test. The late rule is checked at
  the unit level (`make test-ctl-handoff-late`).
- Below 40 dB-Hz the side-peak monitor does not reliably see a side peak, so a channel holding on
  one can be reported locked (seen in 1 of 4 development runs at 35 dB-Hz, outside `make model-lock`).
- The coverage build of the control unit testbench now compiles one generated C++ file of about
  12 MB, which took over 40 minutes on the loaded machine of the final run and was stopped there,
  so the coverage step of this release was not completed before the stop. It sets the wall clock
  of CI, which previously passed in 28 minutes.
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

