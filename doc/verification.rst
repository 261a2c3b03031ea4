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
       ignored. Every head read that the queue issues follows a request for that channel in the
       cycle before, is of a queue that holds an entry, and is dropped when the request came with
       a pop of its channel. The tracked entry is read back unchanged at its queue head once every
       entry ahead of it has been popped, whatever the other channels do.
     - No push to a full queue, channel numbers below the channel count, and a head asked for only
       in a queue that holds an entry (the evaluator proof and the control checker assert that).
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
   * - ``nco_seq``
     - ``lao_nco_seq``
     - Every taken sample is served on slots 0, 1 and 2 in turn, exactly once, with no gap, and with
       its own sample and time, so every channel is serviced once per sample. The time-load report
       to control is high exactly in slot 0 of a sample that carries the time-load mark.
     - none
   * - ``ctl_eval``
     - ``lao_ctl_eval``, 2 channels
     - No completion without a command, at most one command open per channel, an open command is
       always held by its channel or by the evaluator, and no pop from an empty queue. Together
       these give exactly one completion per accepted command. A search met by a time load is
       failed with reason 7 and never handed off. A taken result is recorded, counted and signalled
       exactly when it answers its channel's search. A head is asked for only in a queue that holds
       a command. The cover task reaches rejected, superseded and release completions, a visit
       that reads its head in the extra cycle, and a result taken after the cancel of its search.
     - Queues, head reads and the range-check verdict are free; a verdict comes once per check and
       holds until the next, as in the range checks.
   * - ``trk_queue``
     - ``lao_trk_queue``, depth 4
     - A tracked dump written by the correlator side leaves the loop queue exactly once and in
       arrival order, so no dump is lost or duplicated between the dump buffers and the loop
       processor.
     - The RAM is read as a plain array (``LAO_RAM_ARRAY``).
   * - ``trk_cordic``
     - ``lao_trk_cordic``
     - Every valid magnitude output stays below 2^(MAG_W-1) for any pair of 40-bit tap sums. The
       induction closes on a bound per micro-rotation stage, and the cover task reaches a magnitude
       above 2^40.
     - none
   * - ``trk_bound``
     - ``lao_trk_core``, 2 channels, bounded
     - No loop update comes more than 400 cycles after its dump reached the queue head. The
       results that steer the report count (side-peak fire, lock decision, sync found) are left
       free, so the bound holds for any data. This is a bounded proof to depth 410, and its reach
       task must find an update after a secondary search within 240 cycles.
     - none

A head read of ``lao_ctl_cmdq`` in the cycle that pushes into an empty queue returns the old RAM
word, so the evaluator must read a queue only once its count is non-zero.

The induction length k of each prove task is set in its ``.sby`` file (8 for ``corr_arb`` and
``fifo_ram``, 10 for ``ctl_cmdq`` and ``fifo_flops``, 12 for ``nco_rsp`` and ``ctl_eval``). The same length bounds
the base case, so a fault reachable within it fails with a counterexample trace instead of leaving
the induction undecided. The ``rep_axi`` proof finds its own invariant with PDR.

Some assertions in a harness read internal registers, or one memory word through ``lao_fv_peek``,
which the harness binds into the storage. They are there so that induction closes, and they are
proved like the rest. The ``nco_rsp`` helper states that the unit
answers two cycles after it takes a request, so a change of that latency needs a new helper even
where the 8-cycle bound still holds.

The same properties run in simulation as concurrent SVA in the bound checkers, except for these,
which have no checker counterpart yet:

* ``lao_fifo_chk``: ``out_data`` held while stalled, and ``out_valid`` within the latency after a
  word is held.
* ``lao_corr_chk``: the round-robin order and the bound on grants to other buffers.
* ``lao_ctl_chk``: the order of the entries within a channel queue and the count step.
* ``lao_nco_chk``: the channel of an answer matching its request.

The ``ctl_cmdq``, ``fifo_flops``, ``fifo_ram`` and ``trk_queue`` harnesses share one tracked-item
module, ``lao_fv_tracker``, which holds the reference counts, the tracked item and the checks of
order and exactly-once delivery. The command-queue proof gives it three channels and a head read
whose data returns a cycle later.

The ``rep_axi`` proof covers the loader side of the code ownership handshake only. The control side
is asserted in ``lao_ctl_chk`` but not proved: no burst may be open when an evaluation of the channel
begins, the channel's code-write gate stays closed from then until the channel is IDLE again with no
command under evaluation, and no code write is accepted into the channel in that time.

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

The cover points of the test plan are the ``CP_`` names in the note Test plan. Each is a
``cover property`` with that label in ``dv/bind/lao_plan_cov.sv``, compiled into the top cover
build, and must be hit at least once. A miss listed in ``dv/known_issues.txt`` is printed with its
reason and does not fail the target.

The figures below are of the previous release's RTL. The coverage step of the final run had not
finished when this note was written. They were measured by ``make coverage`` on data from every
unit test, from the top
tests and review tests that have cover builds, and, for each other shipped build, from its own runs
of ``top-reset``, ``top-commands``, ``top-dumps`` and ``top-track`` (``top-reset`` alone on
``one_engine``, whose three channels the other tests overrun). A build's figures count only the RTL
points present in its own data.

.. list-table::
   :header-rows: 1

   * - build
     - lines
     - branches
   * - ``default``
     - 92.9 % (847 of 912)
     - 97.1 % (1212 of 1248)
   * - ``no_acq``
     - 91.4 % (667 of 730)
     - 97.6 % (919 of 942)
   * - ``no_data``
     - 92.8 % (841 of 906)
     - 97.1 % (1188 of 1224)
   * - ``no_vevl``
     - 92.8 % (841 of 906)
     - 97.2 % (1190 of 1224)
   * - ``one_engine``
     - 92.5 % (840 of 908)
     - 97.0 % (1191 of 1228)

The command cross has 68 of 68 bins hit, and all 19 cover points of the test plan are hit, CP_LOSS
by ``top-cover-loss`` and CP_CANCEL_COMMITTED by ``top-cover-cancel``.

Acceptance
----------

The acceptance tests run the five customer use cases on the whole block through its ports. They use
the harness of the top tests, and every dump, measurement record and symbol record that a scenario
produces is compared with the bit-exact datapath and loop models, which see the same samples and
commands. Every acquisition record and every handoff is compared with the bit-exact acquisition
model (``dv/model/lao_acq_model.*``), written from the note Acquisition arithmetic, and the
detections are also judged against the true phase and Doppler of the generated signal. The tests live in ``dv/accept/`` and are
registered as ``test-accept-<name>``.

Each test has two lengths. The registered test runs a shortened scenario with the same conditions
and checks. ``make accept-full`` runs every test at release length, with ``ACCEPT_JOBS`` processes
side by side (``ACCEPT_LENGTH=full`` does the same for a single test target). Joint tracking runs
as ``accept-jitter-full``, one process for each seed and C/N0, and aided acquisition as
``accept-acq-full``, one process for each batch of trials, and each combines its parts. Its output
goes to ``build/accept-full/<test>/``.

.. list-table::
   :header-rows: 1
   :widths: 18 14 34 34

   * - use case
     - build
     - shortened (``make test-accept-<name>``)
     - release (``make accept-full``)
   * - joint pilot tracking (``jitter``)
     - ``one_engine``, ``one_engine_no_acq`` at release length
     - 1 seed at each C/N0, 6 measurements after 2 dumps from a start on the true phase
     - 8 seeds at each C/N0, 300 measurements from the lock report
   * - side-peak recovery (``sidepeak``)
     - ``one_engine``, ``one_engine_no_acq`` at release length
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
     - 50 trials with the signal and 50 without, 120 Msps, 1,024 delays, 8 bins, 5 steps of 4 ms

The block does not know the sample rate, so the side-peak and acquisition scenarios drive a 20 Msps
and a 40 Msps signal at one sample every three cycles. This keeps a 1 ms dump at 60,000 and 120,000
cycles instead of 360,000.

Release harness
~~~~~~~~~~~~~~~

The release lengths run on harnesses of their own (``rel-<build>`` in ``build/accept/``), because
the harness of ``make test`` runs about 9,700 cycles per CPU second, which would take about 3.5
hours for one seed of joint tracking. The release harness is built from the same RTL, C++ harness
and models with these differences:

* no bound checkers (``dv/bind/lao_*_chk.sv``), cover collection (``lao_ctl_cov``,
  ``lao_plan_cov``) or assertions. Only the acquisition hook is bound, because the acquisition model
  takes the capture times from it;
* X handled as 0 instead of random values (``--x-assign fast --x-initial fast``). The random
  initial state of every register is still exercised by ``make test``;
* joint tracking and side-peak recovery run on the one-engine build without the acquisition engine
  (``one_engine_no_acq``, ``NUM_ENGINES=1`` with ``ACQ_EN=0``), which the requirements allow for
  these use cases.

The bound checkers and assertions cost almost all of the time, and the X handling alone changed
nothing (``tools/README.rst`` gives the figures of each simulator). The C++ harness itself takes
about 17 % of the time of a release run, mostly in the signal generator and the models.

These checks stay on at release length:

* every dump, measurement record and symbol record is compared bit-exactly with the datapath and
  loop models, and the measurement C/N0, state and mode and the lock events with the loop model;
* every acquisition record and handoff is compared bit-exactly with the acquisition model;
* the stream, AXI4-Lite and AXI4 agents check the handshakes at the ports, and the outputs are
  checked during and around every reset;
* no overrun, dropped record or late update at the end of each scenario, and the watchdog on stalled
  transfers.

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

All results are for seed 1. The figures of the first table, the shortened length (``make
test-accept-<name>``), were measured on the RTL before the registered reset, the pipelining, the RAM
macros and the new lock detector. Since then the shortened tests have been rerun in ``make test``
(the README gives their state).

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
     - 1194 dumps, 48 measurement records and 16 symbol records bit-exact, with no overrun, late
       update or dropped record, and 80 of 80 cross cells hit. The racing search detected and handed
       off, and the release posted against the handoff found the channel in PULL_IN.
     - pass
   * - ``test-accept-range-<build>``
     - Every edge bit-exact in all five builds, 3 to 20 dumps per edge, and one dump of 524,287
       samples in ``one_engine``.
     - pass
   * - ``test-accept-acq``
     - With the signal: detected at delay 78, bin 0, peak 1771, second peak 547, handoff phase
       -0.079 chip from the true phase. Without the signal: not detected (peak 477, second 458).
     - pass

The second table is the release length, run on the release harnesses with ``make <target>
ACCEPT_LENGTH=full``, the parts that ``make accept-full`` runs. Side-peak recovery ran on the RTL
with the side-peak lock, and the others on the RTL just before that change. The machine was
shared with other jobs at a load of 40 to 55 on 8 cores while they ran, so the wall clock of each
run is several times what a free core gives. Runs that had not ended at the time of writing are
listed under Known issues in the README with how far they got.

.. list-table::
   :header-rows: 1
   :widths: 22 44 14

   * - target
     - figure
     - result
   * - ``test-accept-load``
     - five passes with fresh plans, each with 1336 to 1374 dumps, 48 measurement records and 20
       symbol records bit-exact, 80 of 80 cross cells hit, the racing search detected and its
       release posted in PULL_IN. 4,485,894 cycles in 1,441 s.
     - pass
   * - ``test-accept-sidepeak``
     - on the RTL with the side-peak lock: 20 of 20 runs corrected, reported at dump 32, 64 or 96
       and settled within 0.029 chip. 32,695,239 cycles in 1,903 s.
     - pass
   * - ``test-accept-range-default``
     - every edge at 120 and 20 Msps with 13 to 56 dumps each, and one dump of 524,287 samples,
       bit-exact. 6,468,661 cycles in 992 s.
     - pass
   * - ``test-accept-range-no_acq``
     - the same edges, rates and longest dump, bit-exact. 1,832 s.
     - pass
   * - ``test-accept-range-no_data``
     - the same edges, rates and longest dump, bit-exact. 1,381 s.
     - pass
   * - ``test-accept-range-no_vevl``
     - the same edges, rates and longest dump, bit-exact. 1,627 s.
     - pass
   * - ``test-accept-range-one_engine``
     - the same edges, rates and longest dump, bit-exact. 11,295,971 cycles in 515 s.
     - pass

Acquisition at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first runs of ``test-accept-acq`` and ``test-accept-load`` detected nothing. Both causes were in
the tests, and the RTL was not changed.

* ``test-accept-acq`` formed its Doppler error in unsigned arithmetic, so half of its trials aided
  the search with a carrier word about 15 MHz off the signal. With the signed error the reported
  scenario detects at the top level, with a peak of about 3,700 against a second peak of about 370.
* The racing search of ``test-accept-load`` used a 1023-chip code. The generator restarts the
  subcarrier with every code period, as the tracking replica does, so with an odd length the sideband
  steps half a cycle at every epoch and the coherent sum cancels. Acquisition arithmetic now states
  that software searches only codes of even length, and the test uses 1022 chips.
* With one code period in the coherent sum, the racing search of ``test-accept-load`` stood only
  two to four times above its second peak at 62 dB-Hz, so whether it passed the ratio of 3 depended
  on where the capture fell in the code, and a change of engine latency made it fail. The
  bit-exact model agreed with the engine on every result. The search now sums four periods, which
  gives a ratio of 9 or more at every capture position tried.

Top-level rule and cover tests
------------------------------

These tests drive the ports only and take their expected values from the models and the rules of
the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - ``top-review-handoff-late``
     - An on-time handoff completes done and the started channel's dumps match the model. The late
       half holds the output stream and fills idle channels' queues, then expects the acquire to
       fail with reason 8. It fails, because a held stream does not delay the evaluator and a
       backlog of one command on each of the 23 other channels, with no acquisition result or
       pull-in failure among them, delays a result by at most 17 + 14 x 23 + 11 = 350 cycles, short
       of the 576 that a late handoff needs at 120 Msps (see the known issues). Only the on-time
       half is a result.
   * - ``top-review-handoff-retunes``
     - The design review case of a handoff behind 23 retunes. An on-time handoff on channel 14 gives
       the time from the acquire to the offer of its result. Then the 23 other channels start on
       one sample and get retunes written as fast as the bus takes them, ending just before the
       search result is offered or beginning 330 cycles ahead of it, and once more with the stream
       held and the FIFO filled by measurement records, so that every ended track command waits for
       space for its status record. The offer and the take are bracketed by reading
       ``ACQ_STATUS`` and ``ACQ_COUNT`` in turn. The take must come within
       17 + 14 x 23 + 11 = 350 cycles of the offer and at least the start lead ahead of the handoff
       sample, and the acquire must complete done on that sample. Every retune must commit where the
       model does, every dump, measurement and acquisition record sent must match the models, and
       every record missing from the held stream must be counted as dropped. In each trial the
       result was taken at most 18 cycles after its offer, 232 or more samples ahead of
       the handoff sample, and in the held trial 22 of the 23 channels still had their retune
       queued after the take.
   * - ``top-review-tload-acq``
     - A time load well inside a search that detects and one inside a search on noise both fail
       the acquire with reason 7, with the acquisition record sent, the channel IDLE and no dump
       after it. A load well before an acquire leaves it done and bit-exact, a load after the take
       drops the armed handoff start with reason 7, and a fresh acquire on the same channel is
       bit-exact again. The scoreboard follows a search across a load and compares its record on
       the search fields only.
   * - ``top-review-tload-start``
     - 96 trials of a track-joint with a start sample and a time load at cycle offsets from -40 to
       +40 around its ``CMD`` write, with short stream holds that place the loaded sample next to
       it. Each start must be rejected as out of range under the new time or fail with reason 7,
       and the channel must send no dump. One trial fails (known issues).
   * - ``top-review-code-eval``
     - Code bursts at cycle offsets from -8 to +40 around the ``CMD`` write of a track-joint or an
       acquire on one IDLE channel, with short and long bursts and with releases of other channels
       ahead. Each burst is answered OKAY and read back whole, or SLVERR with the old code whole,
       and the channel's dumps or acquisition record match the model run on the code read back.
   * - ``top-review-cmd-strobe``
     - ``CMD`` writes with strobes 0x0 to 0xE answer SLVERR and leave ``CPL_COUNT``, ``LAST_STATUS``
       and the stream unchanged, and a full-strobe write then acts normally.
   * - ``top-cover-loss``
     - Two channels lock at 75 dB-Hz, then the signal is replaced by noise. Dumps, measurement
       records and every lock and loss event match the loop model, and each channel loses lock and
       returns to PULL_IN (cover point CP_LOSS).
   * - ``top-cover-cancel``
     - 96 pairs of retunes with the first write stepped one cycle at a time across the commit
       boundary. A first retune completes done exactly when its frequency took effect and
       superseded otherwise, ahead of the second (cover point CP_CANCEL_COMMITTED).
   * - ``top-review-rates-20``
     - A search at 20 Msps without a halfband stage detects and hands off bit-exact with the model,
       now that the rate check allows one decimated sample per chip.
   * - ``top-review-acq-abort``
     - Acquires queued on channels 0 to 3 with the stream paused, a release of channel 0, a new
       acquire on channel 1 and a release of channel 2, as in the abort case of the design. The
       release of channel 2 is swept from 0 to 160 cycles after the acquire, with 50 and with 30
       cycles before it, each trial from reset. The queued search must read ACQUIRING with no
       range error and no rejected completion, and both records must match the acquisition model.
   * - ``top-review-acq-cancel-handoff``
     - One-engine build. A two-bin search on a 20 Msps signal with a 256-chip code, once on the
       signal's code (detected in the bin off the aided one, so the handoff has a bin correction) and
       once on a code not in the signal. A release of the channel is swept one cycle at a time from
       33 cycles before the last read that finds the undetected search busy, which is about where
       the detecting search decides, to 8 cycles after the record leaves. Each trial runs from reset. A release evaluated
       before the result is written must send no record, one after the record must find it sent,
       and the acquire must complete superseded, or failed with reason 4 once a result without a
       detection was taken. The channel must end IDLE with nothing running, and a new search on the
       channel and one on channel 1 must match the acquisition model.
   * - ``top-review-wipe-meas``
     - One-engine build, track-E5a with ``SYNC_EN`` and no secondary phase. ``STATE`` [16] and the
       measurement record's w6 [20] must read 0 from the sync report until the first dump that
       carries the wipe has reached control, and 1 after it. Every dump, measurement and event is
       compared with the models.
   * - ``top-review-wipe-retune``
     - The same channel is retuned to its own rates between the sync report and the boundary of
       the sync update, so the commit drops the update. ``STATE`` [16] must stay 0, the new
       generation must sync again within 5 dumps and then turn the wipe on, bit-exact with the
       models.
   * - ``top-regs-reserved``
     - Every writable channel word of channels 0, 12 and 23 and every read-write global word gets
       all ones, all zeros, each bit alone and each bit cleared alone, then byte strobes one at a
       time. Each read must equal a field table typed from this specification, reserved bits read
       0, reset values hold, and no other word or channel changes. ``CMD``, ``CTRL`` and the
       receiver time are left to their own tests.
   * - ``top-one-random-start``
     - One-engine build from 30 random power-up states (``RANDOM_START_SEEDS``). Each seed starts
       a track-joint on every channel and an acquisition with handoff, with every bound checker on,
       among them the rule that no RAM word is read in the cycle it is written and that every
       enabled RAM address lies below the depth.

The acceptance tests also check the C/N0, state and mode of every measurement record against the
loop model's reports and the mode commanded for each generation.

Mutants
-------

We measure how well the unit tests see faults by planting one-line faults in copies of the RTL. The
table ``dv/mutants/mutants.tsv`` holds 30 of them, 15 in control logic, each with the make target
that settles it. ``make mutants`` runs every row and fails unless every row is settled.

.. list-table:: Columns of the table
   :header-rows: 1
   :widths: 20 80

   * - column
     - content
   * - ``id``
     - unit name and number, for example ``ctl-003``
   * - ``unit``, ``file``, ``line``
     - where the fault sits, with the file relative to ``rtl/``
   * - ``kind``
     - ``control`` or ``datapath``
   * - ``old``, ``new``
     - the line before and after the fault
   * - ``target``
     - the make target run against the mutated copy
   * - ``disposition``
     - ``kill`` (the target must fail), ``equivalent`` (the target is a proof that must pass) or
       ``waived`` (the row may survive)
   * - ``reason``
     - why an equivalent or waived row needs no test

Drawing
~~~~~~~

``dv/mutants/draw.py`` lists the statement lines of a unit's files in the order of its file list,
leaving out comments, declarations, block keywords, port lists and instances. It shuffles them with
``shuf`` and the committed random source ``dv/mutants/random_source.bin``, so the draw is the same
on every machine, and takes lines in that order. Each line gets the first operator of a fixed list
that changes it:

* ``==`` and ``!=`` swapped
* a comparison moved by one (``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``)
* ``+`` and ``-`` swapped
* ``&&`` and ``||``, or ``&`` and ``|``, swapped
* the condition of an ``if`` or a ``?:`` inverted
* a constant flipped (``1'b0`` and ``1'b1``, ``'0`` and ``'1``, or the low bit of a decimal
  literal)
* a register assignment of a constant dropped
* the arms of a ``?:`` swapped

A line counts as control when it names a condition or a handshake (``if``, ``case``, ``valid``,
``ready``, ``rst_n``, ``count``, ``clear`` and similar words). ``--control N`` takes exactly N
control rows from the shuffled order. Rows are only ever appended, and a row leaves the table only
when its mutant does not build or its line is gone.

Rows ``ctl-009`` and ``ctl-010`` were written by hand, outside the draw, for the time-load rule of
acquisition searches: one flag forgets the load and one handoff ignores it.

The intake unit's three rows were drawn first. The other 27 rows, 12 of them control, were shared
among the six remaining units in proportion to their lines of logic (lines that are neither blank
nor comments), by largest remainder.

.. list-table:: Shares
   :header-rows: 1

   * - unit
     - lines of logic
     - rows
     - control rows
   * - intake
     - 304
     - 3
     - 3
   * - nco
     - 843
     - 3
     - 1
   * - rep
     - 911
     - 3
     - 1
   * - corr
     - 392
     - 1
     - 0
   * - trk
     - 1577
     - 6
     - 3
   * - acq
     - 1748
     - 6
     - 3
   * - ctl
     - 2343
     - 8
     - 4

Running
~~~~~~~

``dv/mutants/run.py`` copies ``rtl/`` to ``build/mutants/<id>/rtl`` for each row, applies the fault
to the copy and checks that the copy still builds (``make mutant-build``, a Verilator lint of the
unit). It then runs the row's target with ``RTL_DIR`` pointing at the copy. At most three rows run
at once, and the outcomes are written to ``build/mutants/results.tsv``.

* A row whose copy does not build is reported as not built, and one whose line no longer reads as
  ``old`` is stale. Neither is accepted, because such a row must leave the table.
* A simulation stopped by the wall-clock limit (``SIM_TIMEOUT``, 900 s for mutants) is a time-out
  and is not accepted. A testbench that stops on its own cycle watchdog has failed, which is a kill.
* A ``kill`` row is accepted when its target fails, an ``equivalent`` row when its proof passes, and
  a ``waived`` row whatever the outcome. At most two rows may be waived, and ``run.py`` refuses a
  table with more.

The targets of the table are of three kinds:

* ``test-<unit>-mut`` runs the unit test on one simulator seed from a random start state, without
  the Verilator coverage build.
* ``test-ctl-<scenario>-mut`` and ``test-acq-<scenario>-mut`` run one seed of a directed scenario
  of the unit testbench, chosen by ``+scenario``. Their full forms (``test-ctl-time-capture``,
  ``test-ctl-event-drops``, ``test-ctl-cancel-commit``, ``test-acq-wrap`` and
  ``test-acq-tracker``) are registered tests with two simulator seeds and a Verilator run.
* ``eqy-<id>`` proves one module of the copy equal to the same module of ``rtl/`` with eqy, which
  pairs registers by name. It refuses to run on a tree that holds no mutation. slang reports a
  constant index past the end of an array as an error, so the proof reads the sources with
  ``-Wno-index-oob``.

Directed scenarios
~~~~~~~~~~~~~~~~~~

The scenarios reuse the harness of their unit test (bus drivers, behavioural neighbours and the
reference model) and add their own sequence.

``tb_ctl.sv`` has ten. The receiver time starts 512 samples before a carry into its upper word.

* ``time-capture``: ``TIME_LO`` and ``TIME_HI`` must read as one 64-bit time taken at the
  ``TIME_LO`` read, also across the carry into the upper word, and ``TIME_HI`` must not move between
  ``TIME_LO`` reads.
* ``event-drops``: a channel is brought to TRACKING and sent a lock, six secondary syncs and a loss
  of lock. Every event must appear once, either as an event record on the stream or in
  ``DROP_EVENT``.
* ``cancel-commit``: the behavioural NCO answers a cancel of an armed item as committed in the cycle
  of the commit notice. A retune caught this way must complete as done and a start as superseded.
* ``handoff-late``: acquisition results are offered with handoff samples on both sides of each limit
  of the start window, across a wrap of the receiver time, and behind a stalled evaluator. A late
  one must fail with reason 8, leave the channel IDLE and arm nothing.
* ``code-gate``: code bursts are started at swept offsets from the ``CMD`` write of a start or an
  acquire on the same channel. Each must be written whole before the command takes effect or be
  refused with no beat written.
* ``cmd-strobes``: ``CMD`` writes with each partial strobe must answer SLVERR and queue nothing,
  even into a full queue.
* ``tload-acq``: time loads in mid-search with and without a detection, with the handoff also late,
  on both sides of each cycle limit, and with two searches in flight. Each acquire met by a load
  must fail with reason 7, arm nothing and still send its record. The loaded sample is also placed
  3 cycles before to 6 cycles after the take of a detected, on-time result, on a channel of each
  slot: up to the take the lead is judged against the new time and the handoff fails as late
  (reason 8), after it the handoff fails with reason 7, and nothing stays armed.
* ``tload-start``: the time-load report is swept across the span from a start's check to its NCO
  request on a channel of each slot. A start overtaken by the load must fail with reason 7 and
  send no request. The slot 0 case of a load in the request's own cycle fails (known issues).
* ``sec-wipe``: a sync report alone must leave ``STATE`` [16] and the measurement's w6 [20] at 0
  until a dump of the channel's generation carries the wipe. A retune or mode change that drops the
  sync update must keep the flag at 0 and stage its loop settings with no secondary phase supplied.
  Stale-generation dumps, releases, restarts and a start with the phase supplied are checked too.
* ``eval-bound``: commands are written to empty queues one channel at a time, on all 24 channels as
  fast as the bus takes them, as a mix of starts and reserved opcodes, and in random order with
  random gaps. Each must be evaluated within 17 + 14 (N - 1) cycles of reaching its head, a start at
  its NCO start request and a rejection at its status record on the stream. The stream is held ready
  and the NCO answers 8 cycles after it takes a request (after 2 to 8 cycles in alternate rounds of
  the random case). The time is counted from the write response, because the specification gives no
  latency from the write to the queue head. N counts the channels waiting at some cycle from the
  write's acceptance to its response, and those whose commands reached their heads later but were
  evaluated first. The bus takes one write every four cycles and the evaluator serves channels while
  they are written, so the 24 channels never all wait at once and the 339-cycle limit is only
  checked on the last command of each round of 24.

``tb_acq.sv`` has four besides the search of ``test-acq``.

* ``wrap``: a bin correction wraps backwards across the start of the code, where the secondary index
  must step down. The request runs at exactly 4 samples per chip, a probe search measures the span
  from capture 0 to capture 1, and a second search puts capture 1 on chip 0, fraction 0, so that the
  two bins below the aided rate start their passes at chip L - 1. The result must match the model
  bit for bit.
* ``tracker``: the peak tracker alone is driven with short runs of cells, which reaches the case
  where no kept cell lies outside the peak zone. A full search never leaves the tracker in that state
  at decision time.
* ``abort`` (``test-acq-abort``): a running search is cancelled once at every cycle from its launch
  until its code reads are done, with a short legal search queued behind it. The queued search must
  pass its range checks, make exactly its own code reads and match the model bit for bit, and the
  cancelled one must give no result. At least three of the cancels fall in a cycle that issues a
  multiply.
* ``stale`` (``test-acq-stale``): a request cancelled while queued leaves its entry in the order
  FIFO, and a new request for the same channel is written in the cycle that entry is popped. The
  new search must run and match the model.

The search of ``test-acq`` also runs a detecting search at the code rate of a 20 Msps input without
a halfband stage, and bit-exact searches at the highest legal rates with no stage and with two
stages. Two range cases sit exactly on the rate limit.

Survivors
~~~~~~~~~

The two waivers are ``intake-002`` and ``intake-003``. Each sets a tload mark at reset that is only
read together with a valid bit that resets to 0, so the mark never reaches a port. eqy compares the
next-state functions of paired registers, and these differ under reset, so it can not prove a change
of a reset value. No eqy run was made for these rows.

``trk-001`` truncates a CORDIC magnitude by one bit. It is settled by two proofs run from one
target, ``eqy-trk-001``. The ``trk_cordic`` proof, run on the mutated copy, shows that every CORDIC
magnitude stays below 2^(MAG_W-1) for any 40-bit tap sum. eqy then proves ``lao_trk_disc`` with the
mutation equal to the original through a wrapper whose magnitude inputs are MAG_W - 1 bits wide, so
the dropped bit is 0. The discriminator reads its magnitudes from result registers that only the
CORDIC writes, which is asserted in simulation (``lao_trk_cordic_chk`` and ``lao_trk_disc_chk``)
but not proved. Both halves were seen to fail on copies where the bound does not hold.

``rep-002`` and ``ctl-001`` each add one pass to a loop that then writes past the end of an array,
which has no effect, and eqy proves ``lao_rep_engine`` and ``lao_ctl_pick`` equal to the original.

Results
~~~~~~~

The last run of the table, on the final RTL, gave 27 kills, 3 equivalence proofs and 2 waived
survivors.

.. list-table:: Outcome of every row
   :header-rows: 1

   * - row
     - kind
     - line
     - target
     - outcome
   * - ``intake-001``
     - control
     - ``intake/lao_intake.sv:73``
     - ``test-intake``
     - killed
   * - ``intake-002``
     - control
     - ``intake/lao_intake.sv:139``
     - ``test-intake``
     - survived (waived)
   * - ``intake-003``
     - control
     - ``intake/lao_intake.sv:76``
     - ``test-intake``
     - survived (waived)
   * - ``nco-001``
     - control
     - ``nco/lao_nco.sv:32``
     - ``test-nco-mut``
     - killed
   * - ``nco-002``
     - datapath
     - ``nco/lao_nco_lane.sv:216``
     - ``test-nco-mut``
     - killed
   * - ``nco-003``
     - datapath
     - ``nco/lao_nco_lane.sv:259``
     - ``test-nco-mut``
     - killed
   * - ``rep-001``
     - datapath
     - ``rep/lao_rep_engine.sv:337``
     - ``test-rep-mut``
     - killed
   * - ``rep-002``
     - datapath
     - ``rep/lao_rep_engine.sv:544``
     - ``eqy-rep-002``
     - proved equivalent
   * - ``rep-003``
     - control
     - ``rep/lao_rep_engine.sv:446``
     - ``test-rep-mut``
     - killed
   * - ``corr-001``
     - datapath
     - ``corr/lao_corr_engine.sv:74``
     - ``test-corr-mut``
     - killed
   * - ``trk-001``
     - datapath
     - ``trk/lao_trk_disc.sv:52``
     - ``eqy-trk-001``
     - proved equivalent
   * - ``trk-002``
     - datapath
     - ``trk/lao_trk_ops.sv:172``
     - ``test-trk-mut``
     - killed
   * - ``trk-003``
     - control
     - ``trk/lao_trk_core.sv:410``
     - ``test-trk-mut``
     - killed
   * - ``trk-004``
     - datapath
     - ``trk/lao_trk_filt.sv:105``
     - ``test-trk-mut``
     - killed
   * - ``trk-005``
     - control
     - ``trk/lao_trk_core.sv:694``
     - ``test-trk-mut``
     - killed
   * - ``trk-006``
     - control
     - ``trk/lao_trk_core.sv:589``
     - ``test-trk-mut``
     - killed
   * - ``acq-001``
     - datapath
     - ``acq/lao_acq_top16.sv:94``
     - ``test-acq-tracker-mut``
     - killed
   * - ``acq-002``
     - datapath
     - ``acq/lao_acq_search.sv:432``
     - ``test-acq-mut``
     - killed
   * - ``acq-003``
     - datapath
     - ``acq/lao_acq_search.sv:92``
     - ``test-acq-mut``
     - killed
   * - ``acq-004``
     - control
     - ``acq/lao_acq_search.sv:633``
     - ``test-acq-wrap-mut``
     - killed
   * - ``acq-005``
     - control
     - ``acq/lao_acq.sv:124``
     - ``test-acq-mut``
     - killed
   * - ``acq-006``
     - control
     - ``acq/lao_acq_search.sv:639``
     - ``test-acq-mut``
     - killed
   * - ``ctl-001``
     - control
     - ``ctl/lao_ctl_pick.sv:37``
     - ``eqy-ctl-001``
     - proved equivalent
   * - ``ctl-002``
     - datapath
     - ``ctl/lao_ctl_regs.sv:422``
     - ``test-ctl-time-capture-mut``
     - killed
   * - ``ctl-003``
     - control
     - ``ctl/lao_ctl_rec.sv:438``
     - ``test-ctl-event-drops-mut``
     - killed
   * - ``ctl-004``
     - control
     - ``ctl/lao_ctl_eval.sv:339``
     - ``test-ctl-mut``
     - killed
   * - ``ctl-005``
     - control
     - ``ctl/lao_ctl_chan.sv:194``
     - ``test-ctl-cancel-commit-mut``
     - killed
   * - ``ctl-006``
     - datapath
     - ``ctl/lao_ctl_regs.sv:336``
     - ``test-ctl-mut``
     - killed
   * - ``ctl-007``
     - datapath
     - ``ctl/lao_ctl_regs.sv:305``
     - ``test-ctl-mut``
     - killed
   * - ``ctl-008``
     - datapath
     - ``ctl/lao_ctl_regs.sv:499``
     - ``test-ctl-mut``
     - killed
   * - ``ctl-009``
     - control
     - ``ctl/lao_ctl_eval.sv:693``
     - ``test-ctl-tload-acq-mut``
     - killed
   * - ``ctl-010``
     - control
     - ``ctl/lao_ctl_eval.sv:235``
     - ``test-ctl-tload-acq-mut``
     - killed

Runs behind the figures
-----------------------

The figures of this release come from runs on its final RTL, on an 8-core machine. ``make -k formal
lint test elab coverage mutants`` ran with ``JOBS=8`` while a full-design synthesis ran beside it.
The mutant table was run on its own with ``dv/mutants/run.py --all`` in a clean checkout of the same
commit, because the combined run only reaches it last. ``make formal`` passed all 11 proofs, lint and synthesis lint passed, 65 of the 66 tests passed with
``top-review-handoff-late`` failing as listed, and the table settled all 32 rows.
``top-review-handoff-retunes`` was added later and passed when run alone
(``make test-top-review-handoff-retunes``). The coverage
builds were still running at about 40 minutes of wall clock, so the coverage figures above were
not remeasured. ``.ci/run`` itself was not
run end to end.
