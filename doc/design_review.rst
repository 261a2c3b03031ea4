Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who worked concrete
cases through it. Each row below is a fault they could show, with its fix in the design and the test
or run that covers it. The covering column names make targets, all of which run in CI except
``accept-full``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A backward code slew at a dump boundary, just past the wrap, makes a second epoch a few samples
       later, so the secondary indices advance twice and a runt dump follows. A forward slew at L = 1
       loses an epoch.
     - high
     - Slews add to the extended phase (epoch count, secondary indices, chip, fraction) with carry and
       borrow, and the boundary is where the epoch count reaches the start count plus N.
     - ``test-nco`` (backward slew across the wrap, epoch withdrawn by a backward slew, slews at
       L = 1)
   * - An acquire superseded by a release keeps replaying the idle channel's code RAM and blocks the
       acquisition queue.
     - high
     - Cancel with channel and tag to the acquisition engine, acknowledged within a bound; the channel
       leaves ACQUIRING only after the acknowledgement; one live request per channel.
     - ``test-top-review-acq-cancel``, ``test-acq`` (cancels, then a detection)
   * - A new command meeting a commit pending in the NCO unit either reports a retune that took effect
       as superseded or completes it twice. A release a cycle after a handoff start leaves a running
       channel that control shows as IDLE.
     - high
     - Cancel handshake answered within 8 cycles with cancelled or committed; exactly one completion
       from that answer; release disarms any armed start or commit.
     - ``test-top-review-cancel``, ``test-top-review-handoff-release``, ``test-nco`` (cancel meets
       commit)
   * - A track start whose start sample has passed never commits with an equality compare, or starts
       with a stale phase. A running channel has two commit points.
     - high
     - S is checked at evaluation against a 64-sample lead and a 2^32-sample range; the NCO loads with a
       greater-or-equal compare; a time load fails an armed start; phase loads only on a stopped
       channel.
     - ``test-top-commands`` (start sample limits, time load against an armed start),
       ``test-nco`` (start in the past)
   * - Track-joint with N_INT = 4 and no secondary phase never syncs, and after sync at an arbitrary
       phase the data dumps straddle symbols.
     - high
     - One-epoch dumps until sync unless the phase is supplied, then N_INT at an aligned boundary; with
       data taps, N_INT is a power of two dividing both data secondary lengths.
     - ``test-top-review-sync``
   * - A side-peak step of one subcarrier period lands on the mirror lobe and the monitor oscillates.
     - high
     - Steps are multiples of half a subcarrier period, with a half-cycle carrier step on odd multiples.
     - ``test-accept-sidepeak``
   * - The handoff phase leaves out the decimator group delay (1.8 chips with three stages at 120 Msps).
     - high
     - The group delay for the chosen stage count is a constant correction.
     - ``test-top-review-drift`` (two stages), ``test-acq`` (handoff with one and two stages)
   * - Code drift between noncoherent steps loses the gain of a signal several bins from the aided
       Doppler.
     - high
     - Each pass's replay NCO starts at the phase latched at its capture plus the bin's code-rate
       offset times the elapsed samples.
     - ``test-top-review-drift``
   * - The snapshot holds 4 ms only up to 32.77 Msps.
     - medium
     - Ten RAMs (163,840 samples) and a 0, 1 or 2 stage rule.
     - ``test-top-review-rates``
   * - Acceptance runs do not fit the per-landing test, and independent noise makes the 1 dB
       comparison meaningless.
     - medium
     - The float model runs on the same generated samples; shortened scenarios in the per-landing test;
       full-length runs in a release target.
     - ``test-accept-jitter``, ``test-accept-sidepeak``, ``test-accept-range-<build>``,
       ``test-accept-load`` and ``test-accept-acq`` (shortened, the last two fail, see Known issues),
       ``accept-full``
   * - With the output FIFO full a rejected command's records are dropped and a rejection looks like a
       hang.
     - medium
     - Status records are never dropped; per-channel last tag, status and completion count.
     - ``test-top-commands`` (command storm with the stream held off)
   * - A code burst into an idle channel races a track start, giving SLVERR part way or tracking on a
       half-loaded code.
     - medium
     - Command evaluation waits while a write burst into the channel is in progress, after dropping the
       channel's code-idle flag.
     - ``test-top-commands`` (track command during a code burst), ``test-rep``
   * - After a reset the same first generation skips the loop reinitialisation and reuses stale state.
     - medium
     - The first dump of a generation carries a flag from reset flops; the loop processor reinitialises
       on it.
     - ``test-top-commands`` (reset in mid-tracking, then the same command)
   * - At L mod 64 = 1 or 2 chips from three words are live near the wrap.
     - medium
     - The chip window keeps every chip it needs, whatever word it comes from.
     - ``test-top-dumps`` (L = 1, 65, 66, 129 and 130), ``test-rep``
   * - The secondary sync search through the single adder does not fit 400 cycles per dump.
     - medium
     - One hypothesis per cycle through a wide XOR and population count.
     - ``test-trk`` (400-cycle service bound), ``test-top-review-sync``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - With a sideband spacing of 0.1 chip and the channel on a side peak, the averaged difference of
       the code estimates is 0.07 chip and rounds to zero, so the channel stays on the side peak.
     - high
     - The monitor compares the averaged difference with the sideband discriminator's response at the
       side peaks for the committed spacing, held as channel settings.
     - ``test-top-review-side-narrow``
   * - A retune of N_INT, or a start with a supplied secondary phase, begins integrations that straddle
       data symbols.
     - high
     - Every change of N takes effect only on a boundary aligned for the new N, and the first
       integration after a start begins on an aligned epoch.
     - ``test-top-review-align``
   * - A lock or loss report from a dump queued before a release and restart moves the new command's
       channel to TRACKING or fails it.
     - high
     - Every report carries its dump's generation and control ignores reports of another generation.
     - ``test-top-review-stale``
   * - One-epoch sync dumps of a short code bypass the minimum dump length and overload the loop
       processor.
     - high
     - With sync to run, one epoch must last at least 4,096 samples, or the command is out of range.
     - ``test-top-review-sync-range``
   * - The measurement loses whole carrier cycles between strobes.
     - high
     - Each carrier NCO has a 32-bit whole-cycle count, latched with the phase and sent in the
       measurement record.
     - ``test-top-review-cycles``
   * - A mode change restarts the loop filters from the Doppler of the original start.
     - medium
     - Every dump carries the carrier frequency and code rate in force, and the loop processor
       reinitialises from the first dump's values.
     - ``test-top-review-mode-doppler``

Review of the timing closure
----------------------------

The changes made to meet the clock (registered reset in every unit, outputs from flops, RAM macros,
deeper pipelines in the loop processor, control evaluator, acquisition search, NCO answers and chip
windows, and the new lock detector) were reviewed the same way, from the requirements and the
documents only. Each row still open in this release is also a known issue in the README.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A reset pulse of one or two cycles reaches the logic through the two register stages after
       the ports have opened again, so a transfer taken in the first cycle after it is dropped and
       its response never comes.
     - high
     - ``rst_n`` must be held low for at least three cycles (interface specification, Reset).
     - ``test-top-reset`` (reset lengths of 3 to 8 cycles)
   * - Twenty-three channels start on one sample with retunes queued, and the acquisition of the
       twenty-fourth detects on the same boundary. Its result waits 578 cycles for the evaluator,
       and with the 64-sample start lead this passes the 256-sample handoff lead at 120 Msps. With
       the stream held off the wait has no bound. The outcome of a handoff whose start sample has
       passed is not specified.
     - high
     - Fixed. Control hands off only when ``time_at`` lies 64 to 2^32 samples ahead of the time at
       which it takes the result, counted modulo 2^64. Otherwise the acquire fails as handoff late
       (reason 8) with the channel IDLE and nothing armed (interface specification, Commands).
     - ``test-ctl-handoff-late`` (both sides of each limit, across the time wrap, a result held
       by the evaluator), ``test-top-review-handoff-retunes`` (the case at the ports, with the
       stream running and held). Under the evaluation bound the result of this case waits at most
       17 + 14 x 23 + 11 = 350 cycles, because the 23 channels hold no acquisition result or
       pull-in failure, so it is handed off on time. The 578 cycles above equal
       17 + 14 x 22 + 11 x 23, as if each of the 23 starts were served like a result. No
       port-level test reaches reason 8, and the late half of ``test-top-review-handoff-late``,
       which expects it, fails (known issues).
   * - The handshake outputs are gated by the raw ``rst_n`` so that no transfer completes at E0, which
       leaves a path from the ``rst_n`` port to eleven output ports. That path must fit the input and
       output budgets at both corners, and the acquisition engine's layout misses hold on it.
     - medium
     - Fixed. The outputs are cleared from the first register stage of each unit's reset and fall in
       the cycle after E0. A transfer completing at E0 is taken by logic not yet in reset, and a
       transaction it starts is abandoned (interface specification, Reset). ``rst_n`` is timed as a
       data input and the SDC has no exception.
     - ``test-top-reset`` (a transfer at E0 on every channel of every port, with its outcome),
       ``make pnr-acq``
   * - A code write whose address is accepted a few cycles after the evaluation of a start command
       on the same idle channel has begun is neither made to wait for nor refused, so the channel can
       start on a half-loaded code.
     - medium
     - Fixed. The gate closes in the cycle in which the evaluation begins and stays closed while
       the evaluator serves the channel. The window was an acquire waiting for the engine, which
       had left its queue and was not yet in flight (interface specification, Where requests meet).
     - ``test-ctl-code-gate``, the control checker's assertions on the gate,
       ``test-top-review-code-eval``
   * - A ``CMD`` write with only some byte strobes set has no specified outcome.
     - low
     - Fixed. Such a write answers SLVERR and queues no command (interface specification, Channel
       pages).
     - ``test-ctl-cmd-strobes``, ``test-top-review-cmd-strobe``
   * - The longest acquisition search was stated as under 3.5 x 10^8 cycles, while eight steps of 256
       passes plus the captures come to 3.52 x 10^8.
     - low
     - The bound is corrected to 3.6 x 10^8 cycles. The handoff range argument still holds.
     - document only
   * - A time load while an acquisition search runs moves the receiver time between the capture
       start t0 and the handoff sample, so the bin term of the handoff, which uses ``time_at - t0``,
       mixes two time bases and can hand off a wrong code phase.
     - high
     - Fixed. An acquire fails with reason 7 when a ``TIME_LOAD`` write is accepted from the cycle
       in which its request is handed to the engine up to the cycle before control takes the
       result, whether the search detects or not and ahead of the handoff-late check. The channel
       returns to IDLE, nothing is armed and the acquisition record is still sent (interface
       specification, Commands).
     - ``test-ctl-tload-acq`` (a load in mid-search with and without a detection and with the
       handoff also late, both sides of each cycle limit, two searches in flight and an acquire
       handed over after the load), the control checker's assertions
       ``a_no_handoff_after_time_load`` and ``a_time_load_fails_acquire``, ``formal-ctl_eval``
       (no handoff start and a reason 7 failure after such a load, proved unbounded)
   * - A start is checked against the receiver time some cycles before it is armed in the NCO unit.
       A loaded sample issued in between is swept before the start is armed, so the start is armed
       under the new time after being judged under the old one and is never failed.
     - high
     - Fixed. The NCO unit reports the cycle in which the loaded sample is issued, and the
       evaluator fails the start with reason 7 instead of requesting it when that cycle falls after
       its check and up to its decision. A request that the lane takes in the cycle in which the
       loaded sample passes its slot (a channel of slot 0 whose request leaves in the reported
       cycle) is marked by the lane and failed on the slot's next visit.
     - ``test-ctl-tload-start`` (the load swept across the check-to-arm span on channels of all
       three slots), ``test-top-review-tload-start`` (96 trials at the ports), the control
       checker's assertion
       ``a_no_start_after_checked_load``, ``formal-nco_seq`` (``a_tload_issued``)
   * - Below 40 dB-Hz the side-peak monitor's window mean on the nearest side peak mostly stays
       under ``SPTH``, so no correction is made and a channel held on the side peak is reported
       locked, which biases every measurement of that channel.
     - high
     - Fixed. A joint pilot channel takes lock only once the monitor has confirmed the main peak:
       at once in a window whose C/N0 estimate is 40 dB-Hz or more, otherwise at the end of a run
       of 32 full windows whose mean difference stays below 3/16 of ``SPTH`` (Loop processor
       arithmetic, Side-peak monitor). Lock at 35 dB-Hz therefore comes at update 1,024.
     - ``make model-lock`` (20 runs at 35 dB-Hz started on the nearest side peak),
       ``test-trk`` (runs that confirm and runs that find the side peak),
       ``test-top-review-side-weak``
   * - The one-read one-write wrapper was allowed to read the word written on the same edge, taken
       as the old word from the register file's behaviour, which its timing library does not
       define.
     - medium
     - No user may issue that read. A bound assertion on every wrapper instance checks it in every
       simulation.
     - the checker ``a_read_during_write`` in every test, ``test-ram``

Review at the ports
-------------------

After release 1.0 the block was checked again at its ports against the interface specification and
the arithmetic, loop and acquisition notes. These faults were found and fixed, and each fix was laid
out again with the blocks it touches.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A search cancelled in the cycle in which it issues a range-check multiply leaves the product
       in the six-stage multiplier. The next search takes it as its own first product, every later
       product comes one multiply late, and a legal queued acquire is rejected as out of range.
     - high
     - Fixed. The multiplier drops every product in flight while the search is in its abort state,
       which lasts at least one cycle and issues nothing. The other pipelines of the engine were
       checked for the same case. The request table is now read only for a live queue head,
       because a cancelled entry could be popped in the cycle in which a new request for its
       channel wrote the same word.
     - ``test-acq-abort`` (a cancel at every cycle of the range checks and code reads),
       ``test-acq-stale``, ``test-top-review-acq-abort``, the acquisition checker's
       ``a_product_of_own_search``
   * - ``STATE`` [16] and the measurement record's secondary-wipe bit turn on at the sync report,
       before the update applies, and stay on when a commit on the same boundary drops the update.
       The retune then stages its loop settings with the secondary phase marked as supplied, so the
       channel never syncs again.
     - high
     - Fixed. Control sets the flag from the first dump of the channel's generation that carries
       the wipe, or from the commit of a start with the phase supplied, and a retune or mode change
       marks the phase as supplied only while the flag is set (interface specification, ``STATE``;
       Loop processor arithmetic, Loop settings).
     - ``test-ctl-sec-wipe``, ``test-top-review-wipe-meas``, ``test-top-review-wipe-retune``, three
       assertions in the control checker
   * - In the one-engine build the loop-settings RAM is read in every cycle at the channel number of
       the loop queue head, valid or not. A power-up number above the build's channels truncates
       onto the word that the evaluator writes in the same cycle.
     - medium
     - Fixed. The RAM is read only for a channel of the build. Every other RAM user was checked for
       an unqualified or truncated address, and the request table of the acquisition engine was
       mended (row above).
     - ``test-top-one-random-start`` (30 power-up states), the RAM checker's
       ``a_read_during_write``, ``a_read_in_range`` and ``a_write_in_range``
   * - ``ST_ACQ_SEARCH`` stores its reserved bits 19:18.
     - low
     - Fixed in the writable mask of the word.
     - ``test-top-regs-reserved`` (every writable word against field tables from the
       specification)
   * - The front end's constraints left ``rst_n`` untimed, and its layout read the tracking block's
       constraints.
     - low
     - The false path is removed, so every port of the front end is timed with its minimum and
       maximum delays, and each block's synthesis and layout read the constraints of its own IP.
     - ``make pnr-ifm``, ``make pnr-ifm_min``

Review of the control evaluator's timing
----------------------------------------

The command queue now reads its head from a registered address, asked for one cycle ahead, and the
evaluator registers the action of each state on entry into it. These cases were worked through the
new pipeline before the figures were taken. The last row was found later by a release swept across
the end of a search at the ports.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - The head of a channel is asked for in the cycle in which the evaluator pops that channel.
       The address holds the old head, and when the pop empties the queue, or the queue was full,
       that word is the one the next push writes, possibly in the cycle of the read.
     - high
     - The queue drops a head request that comes with a pop of its channel. A visit that finds no
       read of its own head spends one cycle in ``EV_READ``; the evaluation bound is unchanged.
     - ``ctl_cmdq`` proof (``a_no_read_after_pop``, ``a_read_from_filled_queue``), the control
       checker's ``a_head_of_filled_queue`` and ``a_entry_from_own_head``,
       ``test-ctl-eval-bound``
   * - The action of a decision is planned in the last cycle of the range checks from the verdict
       of that cycle. If the verdict could change before the decision, the completion and the
       request would disagree: the evaluator proof, with a stand-in that gave a new verdict in any
       cycle, found an acquire both rejected and sent to the engine.
     - high
     - The range checks give one verdict per check and hold it until the next, and the decision
       reads the same held verdict; the stand-in of the proof now does the same.
     - ``ctl_eval`` proof
   * - A loaded sample issued in the cycle of a start's decision or of a handoff. The action is
       planned a cycle earlier and cannot see the pulse.
     - high
     - The action is planned as the start or handoff, and the pulse selects a time-load failure in
       the channel's context in the same cycle. A handoff whose sample has left the lead window is
       failed the same way, from the registered lead, so the subtraction of the lead stays
       between the result port and a register.
     - ``test-ctl-tload-start``, ``test-ctl-tload-acq`` (the pulse from 3 cycles before to 6 after
       the take), ``test-ctl-handoff-late``, ``test-top-review-tload-acq``,
       ``test-top-review-tload-start``
   * - A release is evaluated while its channel's search writes its result, so the cancel reaches
       the engine too late to stop it and the result stays on the port until the evaluator is idle
       again. The take decides the completion from the channel's context, where the search is
       already cancelled, so the acquire completes superseded on the ack. The record, ``ACQ_COUNT``
       and the interrupt bit followed every take, so a search without a detection sent its record
       and still completed superseded, on three cycles of the release sweep at the ports.
     - medium
     - Control records, counts and signals a taken result only when it answers the search in
       flight on its channel, the term that already selects the result's action, and discards
       any other result by its tag. The compare already fed the action register, so no stage is
       added and the evaluation bound is unchanged.
     - ``test-top-review-acq-cancel-handoff``, ``test-ctl`` (a result written in the cycle of the
       release's visit), the control checker's ``a_record_of_answered_result``, ``ctl_eval`` proof
       (``a_record_of_answer_only``, cover ``c_result_of_ended_search``)
