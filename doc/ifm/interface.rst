Interference mitigation front end: interface specification
===========================================================

The interference mitigation front end (``lao_ifm_top``) sits between an 8-bit complex ADC and the
sample port of a receiver. Each sample passes through a cascade of adaptive notch stages, which
remove continuous-wave and narrowband interference, then through a pulse blanker with a look-ahead
delay line, which zeroes samples around strong pulses, and last through an output gain with rounding
and saturation back to 8 bits. One output sample leaves for every input sample that is taken, in
order and at a fixed latency. A measurement mark travels with its sample, so a receiver behind the
block latches the same antenna sample as without it. Software sets the block over AXI4-Lite.

This note specifies what is seen at the ports and in the registers, fully enough to verify the
block from it. Every computation on a sample is given in the note Interference mitigation
arithmetic, which a bit-exact model follows. The note Interference mitigation theory and targets
gives the reasons behind the defaults and the acceptance figures.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - default
     - effect
   * - ``NUM_NOTCH``
     - 1 to 4
     - 4
     - notch stages in the cascade
   * - ``LOOKAHEAD``
     - 16 to 128
     - 128
     - look-ahead of the blanker in samples, which is also the delay of the stream in samples

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - core clock, 360 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``in_valid``
     - in
     - 1
     - input sample strobe, no backpressure
   * - ``in_i``, ``in_q``
     - in
     - 8 each
     - two's complement input sample
   * - ``in_strobe``
     - in
     - 1
     - measurement strobe, its rising edge marks a sample
   * - ``out_valid``
     - out
     - 1
     - output sample strobe
   * - ``out_i``, ``out_q``
     - out
     - 8 each
     - two's complement output sample
   * - ``out_strobe``
     - out
     - 1
     - high in exactly the cycle in which the marked sample leaves
   * - ``s_axil_*``
     - slave
     - 12-bit address, 32-bit data
     - AXI4-Lite register access, the same signal set as the tracking block
   * - ``irq``
     - out
     - 1
     - level interrupt

Every port is synchronous to ``clk``. Every output is driven from a flop, and no combinational
path runs from an input port to an output port.

Edges and samples
-----------------

We count rising edges of ``clk``. A signal is sampled at an edge, and a sample is taken at edge t
when ``in_valid`` is high at t and the sample is accepted (see Overrun). Input samples are numbered
n = 0, 1, 2 and so on from the first sample taken after a reset.

Stream
------

Sample n leaves on ``out_valid`` when input sample n + ``LOOKAHEAD`` has been taken, after a fixed
number of cycles. If input sample n + ``LOOKAHEAD`` is taken at edge t, ``out_valid`` is high at
edge t + ``LATENCY`` with output sample n on ``out_i`` and ``out_q``, and low at every other edge
that no taken input sample maps to.

``LATENCY`` = 9 + 6 x ``NUM_NOTCH`` cycles (33 in the default build). It is the sum of 2 cycles of
input stage, 6 cycles in each notch stage, 4 cycles in the blanker and 3 cycles in the output stage,
and every unit keeps its own share whatever the spacing of the samples.

The first ``LOOKAHEAD`` output samples after a reset come out of a delay line that holds no sample
of the new stream. They are zero, carry no mark and are never blanked. From then on output sample n
is made from input sample n.

The stream is held while no sample comes in. The last ``LOOKAHEAD`` samples stay in the delay line
until further input samples push them out.

Overrun
-------

Samples must be at least three cycles apart. A sample presented fewer than three cycles after the
last sample taken (``in_valid`` high at edge t when a sample was taken at edge t - 1 or t - 2) is
dropped. A dropped sample increments ``OVERRUN_COUNT`` and sets the overrun sticky flag and
interrupt status bit. It does not move the three-cycle rule, which counts from the last sample
taken. A dropped sample never takes a mark or a tag, so these go to the next sample taken.

Measurement mark
----------------

A rising edge of ``in_strobe`` is seen at edge t when ``in_strobe`` is high at t and was low at
t - 1. The history flop of ``in_strobe`` is sampled through reset, so an edge is judged on the port
alone. The edge marks the first sample taken at edge t or later. Further edges seen before that
sample is taken are merged into the same mark. A mark is carried with its sample through every unit
and leaves on ``out_strobe``, which is high at exactly the edge at which the marked sample is on
``out_valid`` and low at every other edge. Blanking zeroes the data of a sample but keeps its mark.

A mark whose sample is in the block when a reset begins is lost, and so is an edge seen that has not
found its sample yet. Marks of the first ``LOOKAHEAD`` output samples after a reset are zero.

Reset
-----

``rst_n`` is synchronous and must be held low for at least three cycles. Every unit registers it
twice before its logic sees it. Edges are counted from E0, the first edge at which ``rst_n`` is
sampled low (entry) or high (exit), as in the tracking block.

.. list-table::
   :header-rows: 1

   * - port
     - entry
     - exit
   * - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``,
       ``s_axil_rvalid``
     - low from the cycle after E0, so no transfer completes after E0
     - low until E2, the first transfer can complete at E3
   * - ``out_valid``, ``out_strobe``
     - low from the cycle after E2
     - low until the first output sample, a fill sample, ``LATENCY`` cycles after input sample 0
   * - ``irq``
     - low from the cycle after E2
     - low until an interrupt source is set by an event after E2
   * - ``in_valid``, ``in_strobe``
     - ignored from E2 on
     - the first sample and edge are taken at E2

A transfer that completes at E0 of an entry is taken by logic that is not yet in reset and is then
abandoned by the reset, so a master must restart every transaction that had not completed before
E0. A reset clears every register to its reset value, every notch stage to its reset state, the
blanker's floor, counters and windows, the statistics and their sequence count, and every pending
apply and stage command. The data of the delay line is not reset, which is why the first
``LOOKAHEAD`` output samples are forced to zero.

Configuration and apply
-----------------------

Every setting below the status registers is a shadow register. A write changes only the shadow
copy, which a read returns. A write of ``CTRL.APPLY`` copies every shadow register into a staged
set at once and tags the next input sample. Each unit takes the staged settings when the tagged
sample reaches it and processes that sample and all later ones with them, so every sample is
processed under one configuration from the input to the output. The staged set is held until the
tagged sample leaves the output, and shadow writes in the meantime change only the shadow copy.

If the ``CTRL`` write with ``APPLY`` set is accepted at edge W, the tag goes to the first sample
taken at edge W + 3 or later. ``STATUS.APPLY_PENDING`` is set from edge W + 1 and stays set up to and
including the edge at which the tagged sample leaves on ``out_valid``. A second apply accepted while
``APPLY_PENDING`` is set is refused: the write answers SLVERR and has no effect, whatever its other
bits. Software can poll ``APPLY_PENDING`` and repeat the apply.

Units switch at these points:

- the input stage takes the new statistics window length at the next window start (see Statistics);
- each notch stage takes its settings with the tagged sample;
- the blanker takes its detection settings (enable, threshold mode, ratio, fixed threshold, floor
  time constant, pre and post) when the tagged sample enters it, and its duty-limit settings when
  the tagged sample leaves its delay line, where the duty window also restarts;
- the output stage takes the gain with the tagged sample.

A blanking window keeps the pre and post of the sample whose hit opened it, even if an apply arrives
before the window has been served.

Stage commands
--------------

A write of ``STAGE_CMD`` sends one command to one notch stage, tagged to a sample exactly like an
apply: the tag goes to the first sample taken at edge W + 3 or later, ``STATUS.CMD_PENDING`` is set
from W + 1 until the tagged sample leaves the output, and a second ``STAGE_CMD`` write accepted while
it is set answers SLVERR with no effect. The seed value is copied from ``SEED_RE`` and ``SEED_IM``
when the command is accepted. The addressed stage acts on the command when the tagged sample reaches
it, before it processes that sample and after any apply tagged to the same sample.

.. list-table::
   :header-rows: 1

   * - op
     - name
     - effect on the addressed stage
   * - 1
     - freeze
     - the zero stops adapting, the updates in flight are discarded
   * - 2
     - release
     - the zero adapts again where the cascade rule allows
   * - 3
     - seed
     - the zero takes the seed value if it lies inside the limit of the zero, and the updates in
       flight are discarded
   * - 4
     - reset
     - the stage returns to its reset state (zero, filter state, power estimate, counters, engaged
       flag and update in flight), which also resets every later stage

A ``STAGE_CMD`` write with op 0 or 5 to 7, with a stage number of ``NUM_NOTCH`` or more, or with a
byte strobe clear answers SLVERR and has no effect. A command to a stage that is disabled by
``NOTCH_CFG.STAGES`` is tagged and completes as usual but changes nothing, because a disabled stage
is held in its reset state. An apply and a stage command may be pending at the same time, and both
can tag the same sample.

Notch cascade
-------------

Stage 0 takes the input samples and stage k + 1 takes the output of stage k. A stage always runs its
filter. While engaged it passes the filtered sample, and otherwise it passes its input unchanged.
The rules below keep the engaged stages a prefix of the cascade:

- stage 0 may adapt on every sample; stage k + 1 adapts and counts towards engagement only on
  samples for which stage k is engaged;
- when stage k leaves the engaged state, or is reset by a command or by this rule, every later stage
  is reset with the same sample;
- a stage freezes its update, its power estimate and its engagement counters on a sample whose
  power exceeds its power estimate by the factor 2^``PULSE_SHIFT`` (a pulse), while its filter keeps
  running, for at most 1,023 samples in a row, after which the estimate follows the new level;
- stages k >= ``NOTCH_CFG.STAGES`` are disabled, held in their reset state and pass their input.

A stage engages after ``ENG_COUNT`` counted samples in a row with the squared magnitude of its zero
at or above ``ON_THR``, and disengages after ``DIS_COUNT`` counted samples in a row below
``OFF_THR``. The magnitude of the zero is held inside the unit circle. Each engagement and each
disengagement, including one caused by a reset, sets the matching interrupt status bit.

Pulse blanker
-------------

The blanker works on the output of the last notch stage. Each sample's magnitude is compared with a
threshold, either the fixed ``BLANK_THR`` or the noise floor times ``RATIO``. A sample above it is a
hit. Output sample n is blanked when a hit h lies in n - post <= h <= n + pre, with the pre and post
in force when h was detected. Hits are not declared during the first 2^``FLOOR_SHIFT`` samples
after a reset, while the floor settles. With ``BLANK_CFG.ENABLE`` clear, hits are still detected and
counted but nothing is blanked.

The duty limit counts blanked output samples in windows of 2^``DUTY_SHIFT`` output samples. A
sample that would be blanked once ``DUTY_MAX`` samples of its window have been blanked passes
unchanged instead, and the first such sample of a window increments the duty-limit count and sets
the sticky flag and interrupt status bit. Blanking resumes in the next window.

Output stage
------------

The output stage multiplies by the gain ``GAIN_MANT`` x 2^(6 - ``GAIN_SHIFT``) on the stream's
scale, rounds and saturates to 8 bits. A sample with either part saturated counts as a clip and sets
the clip sticky flag and interrupt status bit.

Statistics
----------

Statistics are kept in windows of 2^``STAT_SHIFT`` input samples. Window j holds input samples j x
2^``STAT_SHIFT`` to (j + 1) x 2^``STAT_SHIFT`` - 1 after the reset, and every count of the window
concerns those samples and the output samples made from them. The window length is taken from the
active configuration at the first sample of each window. When the last output sample of a window
leaves, every ``SNAP_*`` register is loaded at once, ``SNAP_SEQ`` increments and the snapshot
interrupt status bit is set. Software reads ``SNAP_SEQ``, then the counts, then ``SNAP_SEQ`` again,
and the set is consistent when the two sequence values agree. The first ``LOOKAHEAD`` output
samples after a reset belong to no window.

Registers
---------

The register space is 4 KiB. Registers are 32 bits wide and word aligned. The conventions are those
of the tracking block: reads of reserved bits return 0 and writes to them are ignored; an access to
an address that no register occupies, or to ``SNAP_SAT`` k or a stage page with k of ``NUM_NOTCH``
or more, answers SLVERR, the
write has no effect and the read returns 0; a write to a read-only register is ignored and answered
OKAY; a read and a write accepted in the same cycle on the same address are ordered read first;
byte strobes are honoured per byte, except that ``CTRL`` and ``STAGE_CMD`` writes need all four and
answer SLVERR with no effect otherwise. The write address and data are taken independently, and a
write is accepted at the edge at which the later of the two is taken.

A field written outside its range is stored as written and read back as written, and the units use
it clamped to the range. Access types: RW read-write, RO read-only, W1C write one to clear, WO
write-only (reads return 0), W1P write one for a pulse (reads return 0).

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C49464D
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [2:0] ``NUM_NOTCH``, [15:8] ``LOOKAHEAD``, [31:16] version 0x0100
   * - 0x008
     - ``CTRL``
     - W1P
     - 0
     - [0] ``APPLY``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] ``APPLY_PENDING``, [1] ``CMD_PENDING``, [2] ``DUTY_LIMITED`` (current duty window has
       reached ``DUTY_MAX``), [11:8] engaged stages, [15:12] frozen stages
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] stage engaged, [1] stage disengaged, [2] duty limit, [3] output clip, [4] overrun, [5]
       notch saturation, [6] snapshot
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits; ``irq`` is high while any enabled status bit is set
   * - 0x018
     - ``STICKY``
     - W1C
     - 0
     - [0] overrun, [1] notch saturation, [2] output clip, [3] duty limit
   * - 0x01C
     - ``OVERRUN_COUNT``
     - RO
     - 0
     - samples dropped, saturating at 2^32 - 1; a write of any value clears it
   * - 0x040
     - ``NOTCH_CFG``
     - RW
     - 0x0004_0F06 + ``NUM_NOTCH`` x 2^24
     - [3:0] ``POLE_SHIFT`` r (2 to 10), [12:8] ``STEP_SHIFT`` s (8 to 20), [19:16]
       ``PULSE_SHIFT`` (0 to 15), [26:24] ``STAGES`` (0 to ``NUM_NOTCH``)
   * - 0x044
     - ``NOTCH_THR``
     - RW
     - 0x8000_C000
     - [15:0] ``ON_THR``, [31:16] ``OFF_THR``, squared magnitude of the zero in units of 2^-16
   * - 0x048
     - ``NOTCH_COUNT``
     - RW
     - 0x1000_0400
     - [15:0] ``ENG_COUNT`` (1 to 65535), [31:16] ``DIS_COUNT`` (1 to 65535)
   * - 0x04C
     - ``SEED_RE``
     - RW
     - 0
     - [19:0] real part of the seed zero, two's complement, 18 fraction bits
   * - 0x050
     - ``SEED_IM``
     - RW
     - 0
     - [19:0] imaginary part of the seed zero, as above
   * - 0x054
     - ``STAGE_CMD``
     - WO
     - 0
     - [1:0] stage, [6:4] op
   * - 0x060
     - ``BLANK_CFG``
     - RW
     - 0x0005_00C1
     - [0] ``ENABLE``, [1] ``FIXED`` (fixed threshold instead of floor-relative), [8:4]
       ``FLOOR_SHIFT`` (4 to 16), [19:12] ``RATIO`` (unsigned, 4 fraction bits)
   * - 0x064
     - ``BLANK_THR``
     - RW
     - 0x0000_1000
     - [15:0] fixed threshold, in magnitude units (input LSB x 64)
   * - 0x068
     - ``BLANK_WIN``
     - RW
     - 0x0070_0070
     - [6:0] ``PRE`` (0 to ``LOOKAHEAD`` - 1), [27:16] ``POST`` (0 to 4095)
   * - 0x06C
     - ``DUTY_CFG``
     - RW
     - 0x0040_0010
     - [4:0] ``DUTY_SHIFT`` (8 to 16), [24:8] ``DUTY_MAX`` (0 to 65536)
   * - 0x080
     - ``OUT_GAIN``
     - RW
     - 0x0000_0D80
     - [7:0] ``GAIN_MANT``, [12:8] ``GAIN_SHIFT`` (7 to 20)
   * - 0x084
     - ``STAT_CFG``
     - RW
     - 0x0000_0010
     - [4:0] ``STAT_SHIFT`` (8 to 16)
   * - 0x100
     - ``SNAP_SEQ``
     - RO
     - 0
     - windows completed since reset, wrapping
   * - 0x104
     - ``SNAP_IN_POWER``
     - RO
     - 0
     - sum of in_i^2 + in_q^2 over the window's input samples
   * - 0x108
     - ``SNAP_OUT_POWER``
     - RO
     - 0
     - sum of out_i^2 + out_q^2 over the window's output samples
   * - 0x10C
     - ``SNAP_CLIP``
     - RO
     - 0
     - output samples clipped
   * - 0x110
     - ``SNAP_HITS``
     - RO
     - 0
     - samples over the blanking threshold
   * - 0x114
     - ``SNAP_PULSES``
     - RO
     - 0
     - runs of hits, counted at their first hit
   * - 0x118
     - ``SNAP_BLANKED``
     - RO
     - 0
     - output samples blanked
   * - 0x11C
     - ``SNAP_DUTY``
     - RO
     - 0
     - duty windows in which the limit was reached, counted at the first refused sample
   * - 0x120 + 4 k
     - ``SNAP_SAT`` k
     - RO
     - 0
     - samples at which notch stage k saturated its filter state or its output
   * - 0x200 + 0x10 k
     - ``STAGE_Z_RE`` k
     - RO
     - 0
     - [19:0] real part of the zero of stage k, sign-extended to 32 bits; a read also captures
       the imaginary part for ``STAGE_Z_IM``
   * - 0x204 + 0x10 k
     - ``STAGE_Z_IM`` k
     - RO
     - 0
     - imaginary part captured by the last ``STAGE_Z_RE`` read of the same stage
   * - 0x208 + 0x10 k
     - ``STAGE_STATUS`` k
     - RO
     - 0
     - [0] engaged, [1] frozen, [31:16] squared magnitude of the zero (units of 2^-16)

The live stage registers and ``STATUS`` show the
state of the units at the time of the read. They are not tied to a particular sample, so a model
compares them only at a quiet stream. The snapshot registers are exact.

Interrupts
----------

``IRQ_STATUS`` bits are set by their events and cleared by writing one. A write that clears a bit in
the same cycle as an event sets it leaves it set. ``irq`` is high while any bit set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``, one cycle after the change.

Requests that meet
------------------

- A shadow write and an apply: writes are accepted one at a time, and the staged set holds every
  shadow write accepted before the apply and none accepted after it.
- A write of ``SEED_RE`` or ``SEED_IM`` and a ``STAGE_CMD``: the command copies the seed as written
  by every write accepted before it.
- A read of a shadow register while an apply is pending returns the shadow copy, not the staged or
  active value.
- A W1C write of ``STICKY`` or ``IRQ_STATUS`` and an event at the same edge: the bit stays set.
- A write of ``OVERRUN_COUNT`` and an overrun at the same edge: the count ends at 1.
- An apply and a stage command tagging the same sample: the stage acts on the apply first.
- A stage command to stage k and a cascade reset of stage k by the same sample: the cascade reset
  comes first, then the command.
- A hit in the look-ahead of a sample that is already in its post window: the sample is blanked
  once, and counts once in ``SNAP_BLANKED``.
