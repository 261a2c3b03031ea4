Test plan
=========

We verify the block at two levels. Every unit has a self-checking testbench with its own reference
of the unit's part of the specification, run from random initial state on fixed seeds. The top level
is driven by one C++ harness through the flat ports, with expected dumps, measurements and updates
from the bit-exact models in ``dv/model/`` and expected register and command behaviour from the
interface specification. Bound checkers carry the handshake rules and the invariants in every run.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - invariant
     - checker
   * - The subcarrier phase equals the code phase times the programmed ratio.
     - ``lao_nco_chk``
   * - Every sample is accumulated exactly once per channel per dump.
     - ``lao_corr_chk``
   * - Every channel is serviced once per sample.
     - ``lao_nco_chk``
   * - The epoch count and secondary indices follow the extended phase across slews.
     - ``lao_nco_chk``
   * - Every dump reaches the loop processor, which sends exactly one update for it.
     - ``lao_trk_chk``
   * - Every command ends in exactly one completion, and status records are never dropped.
     - ``lao_ctl_chk``

Cover points
------------

The cover points below are ``cover property`` statements in ``dv/bind/lao_plan_cov.sv``, bound into
``lao_top``. ``make coverage`` reads their counts from the top-level tests' coverage data and fails
while any of them is not hit. The command x state x parameter-class cross is the covergroup in
``dv/bind/lao_ctl_cov.sv``.

.. list-table::
   :header-rows: 1

   * - cover point
     - event
   * - CP_SLEW_BACKWARD
     - a running channel's chip index steps one below the normal advance (a backward slew of one
       chip, which lands on a dump boundary where the advance is one, so the index holds)
   * - CP_SLEW_FORWARD
     - a running channel's chip index steps forward by two (a forward slew on an advance)
   * - CP_EPOCH_BOUNDARY
     - a dump boundary on a code epoch
   * - CP_EPOCH_ON_MEAS
     - a code epoch on the measurement sample
   * - CP_FIRST_DUMP
     - the first dump of a generation
   * - CP_WIPED_DUMP
     - a dump with the secondary wipe on
   * - CP_SYNC_UPDATE
     - an update that reports the secondary phase
   * - CP_LOCK, CP_LOSS
     - lock and loss-of-lock reports
   * - CP_SIDE_PEAK
     - a side-peak correction
   * - CP_SYMBOL
     - a data symbol
   * - CP_CANCEL_COMMITTED, CP_CANCEL_WITHDRAWN
     - a cancel answered as committed, and as withdrawn
   * - CP_TIME_LOAD_START
     - an armed start dropped by a time load
   * - CP_RETUNE
     - a retune armed in the NCO unit
   * - CP_BURST_AGAINST_EVAL
     - a code write burst in progress while its channel is held for evaluation
   * - CP_ACQ_CANCEL
     - an acquisition cancelled
   * - CP_HANDOFF_RELEASE
     - a release written to the channel while its handoff start is armed, which ends the start with a
       cancel request to the NCO before it commits
   * - CP_STREAM_HELD
     - the record stream held off for 256 cycles with a record waiting

A late loop update cannot happen at the top level within the specified limits, because the loop
processor clears a burst of 24 dumps in less than the shortest dump. The late-update rule is
therefore shown in the NCO unit test (``test-nco``), which delivers updates after their boundary.
