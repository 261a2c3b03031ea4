Verification
============

Formal proofs
-------------

We prove with SymbiYosys the properties that random simulation is least likely to break: ordering,
nothing lost or duplicated, exclusive grants and progress within a bound. Each proof wraps one RTL
module in a harness in ``dv/formal/``, at the smallest size at which requests still collide. The
solver drives every input of the harness freely in every cycle, reset included, which may be asserted
at any time after the first cycle. Assumptions stand only for rules that the neighbouring unit
keeps, and they are listed below. Each harness holds a small reference, usually a count and one
tracked item that the solver picks, and states each property as a clocked assertion of one
expression, because the formal front end takes no implications or sequences.

``make formal`` runs two tasks of every ``.sby`` file:

* The prove task must close by k-induction or, for ``rep_axi``, by PDR, so every result below holds
  for all time and not only to a depth.
* The cover task must reach every cover statement of the harness. This shows that the assumptions
  leave the states that matter reachable, such as a full FIFO whose last word is later read out, or a
  dump buffer that waits for every other buffer.

A failed, undecided or timed-out task fails the target. Each task keeps its log and traces in
``build/formal/<proof>_<task>/``.

.. list-table::
   :header-rows: 1
   :widths: 12 22 44 22

   * - proof
     - module and size
     - properties
     - assumptions
   * - ``fifo_flops``
     - ``lao_fifo``, flop storage, depth 3, width 4
     - ``count`` equals a reference count and never exceeds the depth. ``in_ready`` is high exactly
       when the FIFO is not full, ``out_valid`` is low while it is empty, and it is empty after
       reset. The tracked word leaves unchanged once every word ahead of it has left. ``out_data``
       is held while stalled, and ``out_valid`` is high whenever a word is held.
     - none
   * - ``fifo_ram``
     - ``lao_fifo``, RAM storage, depth 4, width 1025
     - As ``fifo_flops``, except that ``out_valid`` may follow a held word by up to two cycles.
     - none
   * - ``corr_arb``
     - ``lao_corr_arb``, 3 buffers
     - Only full buffers are taken, one at a time, in the order of a reference round robin. The
       output equals a reference output register and is held while stalled. Every fill of a buffer
       is sent exactly once and in fill order, and a full buffer waits for at most 2 grants to
       other buffers.
     - A buffer is written only while empty or in the cycle it is taken.
   * - ``ctl_cmdq``
     - ``lao_ctl_cmdq``, 3 channels of 4 entries
     - Every count equals a reference count and never exceeds 4, and a pop of an empty queue is
       ignored. The tracked entry is read back unchanged at its queue head once every entry ahead
       of it has been popped, whatever the other channels do.
     - No push to a full queue, and channel numbers below the channel count.
   * - ``nco_rsp``
     - ``lao_nco``, 1 engine
     - Every answer follows a request. Answers come in request order, each with its request's
       channel, within ``NCO_RSP_BOUND`` (8) cycles of acceptance.
     - none (requests, samples and loop updates are free)
   * - ``rep_axi``
     - ``lao_rep_axi``, 2 channels
     - Every primary and secondary code write into a channel falls in a window that opened in a
       cycle where ``code_idle`` was high and ``code_busy`` was raised, and that lasts while
       ``code_busy`` stays high.
     - none (AXI4 inputs, grants, RAM data and ``code_idle`` are free)

A head read of ``lao_ctl_cmdq`` in the cycle that pushes into an empty queue returns the old RAM
word, so the evaluator must read a queue only once its count is non-zero.

The induction length k of each prove task is set in its ``.sby`` file (8 for ``corr_arb`` and
``fifo_ram``, 10 for ``ctl_cmdq`` and ``fifo_flops``, 12 for ``nco_rsp``). The same length bounds
the base case, so a fault reachable within it fails with a counterexample trace instead of leaving
the induction undecided. The ``rep_axi`` proof finds its own invariant with PDR.

Some assertions in a harness read internal registers, or one memory word through ``lao_fv_peek``,
which the harness binds into the storage. They are there so that induction closes, and they are
proved like the rest. The ``nco_rsp`` helper states that the unit
answers in the cycle after it takes a request, so a change of that latency needs a new helper even
where the 8-cycle bound still holds.

The same properties run in simulation as concurrent SVA in the bound checkers, except for these,
which have no checker counterpart yet:

* ``lao_fifo_chk``: ``out_data`` held while stalled, and ``out_valid`` within the latency after a
  word is held.
* ``lao_corr_chk``: the round-robin order and the bound on grants to other buffers.
* ``lao_ctl_chk``: the order of the entries within a channel queue and the count step.
* ``lao_nco_chk``: the channel of an answer matching its request.

The ``rep_axi`` proof covers the loader side of the code ownership handshake only. The control side,
which must take a channel out of IDLE only after dropping ``code_idle`` and while ``code_busy`` is
low, is neither proved nor asserted in ``lao_ctl_chk``.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL (every file under ``rtl/``) from the
Verilator builds of the unit tests and of the top tests (``cover-<test>``). A test is run first when
its coverage data is missing or older than an RTL source it covers, so data left by ``make test`` is
reused.
The data files are merged by ``verilator_coverage``, and the merged points are then reduced to the
RTL and merged by source position. A line or branch therefore counts as covered when any instance of
its module executed it in any test. The figures per unit and overall are those that
``verilator_coverage`` reports for the reduced data, and annotated sources are written to
``build/coverage/annotated/``.

The target fails unless all of the following hold:

* Line coverage and branch coverage of the whole RTL are each at least 90 %.
* Every bin of the command cross is hit.
* Every cover point of the test plan is hit.
* Every test that supplies data passed, and every exclusion is valid.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line, each with its file, point type,
the text of the excluded line and the reason. An exclusion must match exactly one source line, and
it fails the target when it matches nothing or when a point it excludes was hit. The report prints
every exclusion with its reason. They are currently of three kinds:

* The default arm of a state machine case whose register is reset and only ever assigned named
  states.
* The body of ``tap_class`` in ``lao_rep_engine``, which runs only at elaboration.
* The four release bins of the command cross in the out-of-range class. The covergroup declares
  them as ``ignore_bins``, but Verilator ignores ``binsof`` and records them.

Verilator 5.052 does not count a case arm or an if branch that ends in ``return`` inside a function,
even when it runs, whereas the same arm written as an assignment to the function name is counted.
Such points are left in the figures as misses rather than excluded. The register read functions of
``lao_ctl_regs`` and the wipeoff table of ``lao_corr_engine`` are the largest groups.

The command cross is ``cg_command`` in ``lao_ctl_cov`` (opcode, channel state and parameter class,
68 bins after the exclusion). Verilator returns 0 from ``get_coverage()``, so the bins are read
from the coverage data, which only builds with ``--coverage-user`` record (the control unit test and
the top cover builds).

The cover points of the test plan are the ``COVER_`` names in the design review. Each must be a
``cover property`` with that label in a bound checker, compiled in a build with ``--coverage-user``,
and be hit at least once.

The figures below were measured by ``make coverage`` on data from every unit test and top test
listed above.

.. list-table::
   :header-rows: 1

   * - unit
     - line
     - branch
   * - acq
     - 100.0 % (159/159)
     - 95.0 % (249/262)
   * - common
     - 100.0 % (10/10)
     - 100.0 % (36/36)
   * - corr
     - 84.2 % (32/38)
     - 97.5 % (39/40)
   * - ctl
     - 77.6 % (166/214)
     - 95.9 % (278/290)
   * - intake
     - 100.0 % (33/33)
     - 97.1 % (33/34)
   * - nco
     - 98.1 % (52/53)
     - 97.8 % (135/138)
   * - rep
     - 95.9 % (94/98)
     - 97.9 % (141/144)
   * - trk
     - 97.0 % (164/169)
     - 96.9 % (157/162)
   * - all
     - 91.7 % (710/774)
     - 96.6 % (1068/1106)

Both overall figures meet the target and all 68 bins of the command cross are hit. The target still
fails for two reasons. The ``top-reset`` test fails (its data is merged into the figures, but the run
does not pass), and none of the 21 cover points of the test plan exists yet as a ``cover property``.

Acceptance
----------

The acceptance tests run the five customer use cases on the whole block through its ports. They use
the harness of the top tests, and every dump, measurement record and symbol record that a scenario
produces is compared with the bit-exact datapath and loop models, which see the same samples and
commands. Acquisition results are judged against the true phase of the generated signal instead,
because there is no bit-exact acquisition model yet. The tests live in ``dv/accept/`` and are
registered as ``test-accept-<name>``.

Each test has two lengths. The registered test runs a shortened scenario with the same conditions
and checks. ``make accept-full`` runs every test at release length (``ACCEPT_LENGTH=full`` does the
same for a single test target). The release length takes hours, so it is not part of
``make test``, and its output goes to ``build/accept-full/<test>/``.

.. list-table::
   :header-rows: 1
   :widths: 18 14 34 34

   * - use case
     - build
     - shortened (``make test-accept-<name>``)
     - release (``make accept-full``)
   * - joint pilot tracking (``jitter``)
     - ``one_engine``
     - 1 seed at each C/N0, 6 measurements after 2 dumps from a start on the true phase
     - 8 seeds at each C/N0, 300 measurements from the lock report
   * - side-peak recovery (``sidepeak``)
     - ``one_engine``
     - 3 runs (one trial of three channels)
     - 20 runs (the first 20 of seven trials)
   * - full load (``load``)
     - ``default``
     - one pass of the scenario
     - five passes with fresh random plans
   * - parameter range (``range-<build>``)
     - each shipped build
     - 3 dumps per edge at 120 Msps, the short-dump edges at 20 Msps in ``default`` only, the
       longest dump in ``one_engine`` only
     - 12 dumps per edge, every edge at both rates and the longest dump in every build
   * - aided acquisition (``acq``)
     - ``one_engine``
     - 1 trial with the signal and 1 without
     - 50 trials with the signal and 50 without

The block does not know the sample rate, so the side-peak and acquisition scenarios drive a 20 Msps
and a 40 Msps signal at one sample every three cycles. This keeps a 1 ms dump at 60,000 and 120,000
cycles instead of 360,000.

Conditions
~~~~~~~~~~

Joint pilot tracking uses the 10230-chip code at 120 Msps, a half spacing ``OFF_FB`` of 13
(0.1-chip spacing) and the reset loop settings (10 Hz third-order PLL, 5 Hz carrier-aided DLL, lock
window of 32 updates). The floating-point tracker runs on the same 8-bit samples as the RTL. Both
are measured once per epoch, in its middle, against the true code phase of the generator. The jitter
of a run is the standard deviation of the code error about its mean, the jitter powers are averaged
over the seeds, and the RTL figure must not exceed the floating-point one by more than 1 dB at 45
and at 35 dB-Hz. The shortened run cannot resolve the jitter itself, because 6 points of a 5 Hz loop
are strongly correlated. It proves the bit-exact match and the measurement chain.

Side-peak recovery starts each channel with its replica 1/3 chip late or early (alternating between
channels and trials), on a 40 dB-Hz signal with ``OFF_SB`` = 64 and ``SPTH`` = 9216. A run passes
when a side-peak event is reported within 100 dumps and the last measured code error is below 0.1
chip. At least 95 % of the runs must pass (19 of 20 at release length, 3 of 3 shortened).

The full-load scenario starts all 24 channels within 200 samples of each other at 120 Msps. Two
channels track a 62 dB-Hz signal in closed loop with data symbols, and the others run open loop
with dumps of 4100 to 4600 samples, close to the shortest allowed (4096). While
they run, the scenario reads a register every 150 samples, writes ``IRQ_ENABLE``, loads codes,
retunes and changes modes, releases and restarts channels and runs acquisitions. It covers the
corner cases as follows:

* a measurement strobe on the third code epoch of a channel started at chip 0;
* a retune of a closed-loop channel posted on the sample that ends one of its dumps, so that it is
  evaluated while that dump is in the loop processor (the test cannot see the loop queue, so the
  overlap follows from the evaluation bound and is not observed);
* every even channel with ``OFF_FB``, ``OFF_SB`` and ``OFF_VEL`` at 128 (1-chip spacing), whose
  early and late taps cross the code wrap once per period;
* a release posted as soon as the record of a detecting search arrives, racing the handoff;
* data symbols of 4 and 2 epochs (E5a-I and E5b-I secondary lengths) on the closed-loop channels,
  so the data sign changes on secondary-chip boundaries.

The command cross has 80 cells: opcodes 1 to 6 and reserved opcode 7, the four states, and the legal,
reserved and out-of-range classes, less the out-of-range class of release, which has no range
check. A reserved command sets bit 4 of ``CMD``. An out-of-range command carries a slew above 2^24
(retune), a half spacing of 7 (mode change) or supplied secondary indices of 127 (start and
acquire). Rejections are checked against the reason the command tables give, and a command sent to
an ACQUIRING channel is expected to end the search first and then be judged as in IDLE. The test
fails unless every cell is hit.

The parameter-range test runs each edge on its own channel, open loop on random samples:

.. list-table::
   :header-rows: 1
   :widths: 10 8 14 10 10 8 40

   * - L
     - ``N_INT``
     - dump (samples)
     - half spacing
     - mode
     - LS
     - other
   * - 1
     - 1
     - 4096 (shortest)
     - 8
     - joint
     - 128
     - carrier word 2^31 - 1
   * - 16384
     - 1
     - 16384
     - 128
     - E5a
     - 1
     - code rate word 2^32 - 1, carrier word -2^31, start in the last chip
   * - 1023
     - 4
     - 4400
     - 128
     - E5b
     - 128
     - ``DATA_EN``, start in the last chip
   * - 1
     - 255
     - 4096 (shortest)
     - 8
     - E5a
     - 2
     -
   * - 4095
     - 1
     - 4096 (shortest)
     - 128
     - joint
     - 127
     - carrier word 2^31 - 2, start in the last chip
   * - 16384
     - 1
     - 16500
     - 8
     - E5b
     - 1
     - carrier word -2^31 + 1
   * - 2056
     - 255
     - 524287 (longest)
     - 64
     - joint
     - 100
     - rate rounded up so that the dump is the longest allowed

Aided acquisition searches the E5a pilot at 40 Msps with no halfband stage: 1 bin, 2 blocks (512
delays), 4 code periods coherent, 4 noncoherent steps, ratio 1.5, secondary phase supplied. A single
4 ms capture is not enough at 42 dB-Hz, because a floating-point correlation of the generated
samples puts the pilot peak only about 7 times above the mean noise cell. The aiding is the true
phase at the expected first capture sample with a Doppler error of at most 50 Hz, which costs at
most 0.6 dB over 4 ms, so one bin is enough. A trial with the signal counts as a detection when the
handoff phase is within 0.5 chip of the true phase at its sample. Trials without the signal search
for a code that is not in the signal. At least 90 % detection is required, with at most 4 % false
detections.

Results
~~~~~~~

All results are for seed 1. The first table is the shortened length (``make test-accept-<name>``).

.. list-table::
   :header-rows: 1
   :widths: 22 44 14

   * - target
     - figure
     - result
   * - ``test-accept-jitter``
     - 45 dB-Hz: RTL 0.00305 chip, floating point 0.00315 chip (-0.27 dB). 35 dB-Hz: 0.00196 and
       0.00467 chip (-7.6 dB). 7 dumps of each run bit-exact.
     - pass
   * - ``test-accept-sidepeak``
     - 3 of 3 runs reported at dump 64 (k = 1 or -1) and settled within 0.017 chip.
     - pass
   * - ``test-accept-load``
     - 1213 dumps, 48 measurement records and 18 symbol records bit-exact, with no overrun, late
       update or dropped record, and 80 of 80 cross cells hit. The racing search did not detect
       the 62 dB-Hz signal.
     - fail
   * - ``test-accept-range-<build>``
     - Every edge bit-exact in all five builds, 3 to 20 dumps per edge, and one dump of 524,287
       samples in ``one_engine``.
     - pass
   * - ``test-accept-acq``
     - 0 of 1 detected (peak 533, second peak 520, delay 217, aided delay 256), 0 of 1 false
       detections.
     - fail

The release length has been run for the four tests below. ``test-accept-jitter`` (about 11 hours
at the speed of the shortened run), ``test-accept-acq`` and the range tests of ``no_acq``,
``no_data`` and ``no_vevl`` have not been run at release length, and ``make accept-full`` as a whole
has not been run.

.. list-table::
   :header-rows: 1
   :widths: 22 44 14

   * - target
     - figure
     - result
   * - ``make test-accept-sidepeak ACCEPT_LENGTH=full``
     - 20 of 20 runs corrected, reported at dump 32, 64 or 96 and settled within 0.033 chip
     - pass
   * - ``make test-accept-load ACCEPT_LENGTH=full``
     - five passes with 5972 dumps, 240 measurement records and 84 symbol records bit-exact and 80 of
       80 cross cells hit in each pass. The racing search did not detect in any pass.
     - fail
   * - ``make test-accept-range-one_engine ACCEPT_LENGTH=full``
     - every edge at 120 and 20 Msps with 13 to 56 dumps each, and one dump of 524,287 samples,
       bit-exact
     - pass
   * - ``make test-accept-range-default ACCEPT_LENGTH=full``
     - the same edges, rates and longest dump in the default build, bit-exact
     - pass

Acquisition at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The acquisition engine detects nothing when driven through the ports, so ``test-accept-acq`` fails
and ``test-accept-load`` fails its racing handoff. We judge the RTL to be wrong. The evidence comes
from diagnostic variants of ``test-accept-acq`` that are not kept in the tree, run at 62 dB-Hz with
3 bins, 4 blocks (1024 delays), 1 code period, 1 step and no secondary phase:

* A floating-point correlation of the same samples finds the pilot at the expected delay, 300 times
  above the noise.
* A bit-level implementation of Acquisition arithmetic on the same 4-bit samples gives a peak of 3673
  at delay 515 and a second peak of 414, a detection. The RTL reports a peak of 309 and a second peak
  of 297 at delay 875.
* ``ACQ_STATUS`` shows the search starting within 5 samples of the ``CMD`` write. The code read
  that follows is short, so the capture starts well inside the 512-sample margin of the window.
* Loading the E5a pilot code into all four code slots of every channel, or asking for the E5b
  sideband with the E5a pilot in slot 3, changes nothing, so a wrong code slot or a swapped sideband
  sign is not the cause.

The engine passes its own unit test, so the fault is likely in what reaches it at the top: the
request fields from control, the samples or the code reads.
