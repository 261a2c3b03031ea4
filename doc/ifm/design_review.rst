Interference mitigation front end: design review
================================================

The plan of the front end was reviewed before design work by a reviewer who read only the
requirements and the plan, looking for faults in ordinary operation, at limits, in errors and mode
changes, and against the budgets. Each row below is a fault the review showed, with its fix in the
design and the test or run that covers it. ``accept-ifm-full`` and the netlist runs
``gate-sim-ifm*`` run outside ``make test``, every other target named here is part of it.

.. list-table::
   :header-rows: 1
   :widths: 28 8 32 32

   * - failing case
     - severity
     - fix
     - covered by
   * - A tone hides pulses from the blanker. With a CW at J/N 30 dB and the DME pairs of the pulse
       case, a blanker ahead of the notches sees a floor that follows the CW, and a threshold that
       keeps the clean case under 10^-4 blanked is never reached by CW plus pulse. No pulse is
       caught and about 13 dB of C/N0 is lost.
     - high
     - The blanker follows the notch stages and works on the notched stream. A combined CW and
       pulse case is among the targets.
     - ``test-ifm-accept-cwdme`` (one seed, design against the floating-point model),
       ``accept-ifm-full`` (8-seed loss of the CW and DME case against 1.5 dB)
   * - Notch stages treat blanked zeros as signal. A stage locked on a CW gets a blank, the tone
       leaks again as the filter restarts (about 7 dB lost at r = 6) and the gradient pulls the
       zero inward at every blank.
     - high
     - The notches come before the blanker and never see blanked zeros. A stage freezes its update,
       power estimate and engagement counters on a sample far above its input power, for at most
       1,023 samples in a row.
     - ``test-ifm-accept-cwdme``: across every pulse after convergence the largest move of stage
       0's zero in the floating-point model must stay under the notch half-width 2^-r, and no stage
       may disengage. ``test-ifm-accept-dme``: no stage engages on the pulses. In both the design's
       loss must stay within 0.5 dB of the model's. ``test-ifm-notch`` checks the freeze sample by
       sample against the bit-exact model.
   * - An apply between two samples cannot hold across a pipeline of 130 samples: samples already
       in the line get the new window, notch settings and gain with old hit decisions, and a seed
       meets an update computed with the old zero.
     - medium
     - The apply tags the next input sample and each unit switches when the tag reaches it. An
       apply-pending bit refuses a second apply. A blanking window keeps the settings of its hit.
       Stage commands are tagged the same way and discard an update in flight.
     - ``test-ifm-top-apply`` and ``test-ifm-top-commands`` (applies and stage commands at every
       cycle offset around a sample and in back-to-back pairs, every output bit-exact against the
       model), the same in the one-stage build (``test-ifm-top-min-commands``)
   * - The mark lives in an unreset delay line, so after power-up the first 128 outputs carry
       arbitrary marks and ``out_strobe`` fires on any of them.
     - medium
     - The first ``LOOKAHEAD`` output samples after a reset are fill samples with no mark. A mark in
       flight at a reset is lost.
     - Every top test starts from a random initial state. ``test-ifm-top-reset`` and
       ``test-ifm-top-strobe`` check ``out_strobe`` over the first outputs after a reset and with a
       mark in flight. ``gate-sim-ifm`` and ``gate-sim-ifm_min`` run the synthesized netlist from
       unknown values and check that the first ``LOOKAHEAD`` outputs are zero with no mark.
   * - Every stage locks onto the first tone. One CW and four stages after reset: all stages see the
       same input and engage together, three fade out after 20,000 to 45,000 samples with six
       spurious interrupts and twice one notch's loss.
     - low
     - Stage k + 1 adapts only while stage k is engaged, and a stage that disengages resets every
       later one, so the engaged stages are a prefix of the cascade.
     - ``test-ifm-accept-cw`` and ``test-ifm-accept-twocw``: the engaged stages form a prefix with a
       stage for each tone, the engage interrupts match the engaged stages and no stage disengages,
       in the design and in the floating-point model. The same check runs in every case of
       ``accept-ifm-full``. It holds for one and two CWs at release length, but with CW and DME the
       stages behind the first engage and disengage on the tone's residual (7 engage and 4
       disengage interrupts in 105 ms on seed 1), so those runs fail it. This is still open.
