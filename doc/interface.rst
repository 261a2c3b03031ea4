Interface specification
=======================

Laon-GNSS is seen through five ports that share one clock. Samples come in on a plain valid strobe,
software controls the block over AXI4-Lite, codes are loaded over an AXI4 slave, and every result
leaves as a record on one AXI4-Stream master. This note specifies what is seen at those ports and in
the registers, fully enough to verify the block from it. The arithmetic behind dumps and measurements
is in the note Datapath arithmetic.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - default
     - effect
   * - ``NUM_ENGINES``
     - 1 to 8
     - 8
     - channels = 3 x ``NUM_ENGINES``
   * - ``ACQ_EN``
     - 0, 1
     - 1
     - acquisition engine present
   * - ``DATA_TAPS_EN``
     - 0, 1
     - 1
     - E5a-data and E5b-data prompt taps and symbol records
   * - ``VEVL_TAPS_EN``
     - 0, 1
     - 1
     - full-band very-early and very-late taps

A removed feature is absent from the RTL. Its taps are left out of dump records, its registers read
as unmapped, and ``BUILD`` reports the build.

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
   * - ``smp_valid``
     - in
     - 1
     - sample strobe, at most one sample every three cycles at the sustained limit
   * - ``smp_i``, ``smp_q``
     - in
     - 8 each
     - two's complement sample
   * - ``meas_strobe``
     - in
     - 1
     - measurement strobe, its rising edge selects the measurement sample
   * - ``s_axil_*``
     - slave
     - 14-bit address, 32-bit data
     - AXI4-Lite register access
   * - ``s_axi_*``
     - slave
     - 20-bit address, 64-bit data, 4-bit ID
     - AXI4 code load
   * - ``m_axis_tdata``, ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tlast``
     - master
     - 64
     - records, one packet per record
   * - ``irq``
     - out
     - 1
     - level interrupt

Every port is synchronous to ``clk``. Input delays and output delays are relative to ``clk`` and are
given in the constraints file.

Reset
-----

The block has one reset, ``rst_n``, which is synchronous and resets every control flop. Each unit
registers ``rst_n`` twice before its logic sees it, so the port drives one flop per unit and no
reset net crosses the block in one cycle. Datapath registers, pipeline data and memories are not
reset, and no output depends on them before they are written.

``rst_n`` must be held low for at least three cycles. A shorter pulse reaches the logic through
the two register stages while the ports are already open again, so a transfer taken in the first
cycle after it would be lost.

Edges are counted from E0, the first rising edge of ``clk`` at which ``rst_n`` is sampled low (on
entry) or high (on exit).

.. list-table::
   :header-rows: 1

   * - port or output
     - entry into reset (``rst_n`` sampled low at E0)
     - exit from reset (``rst_n`` sampled high at E0)
   * - every ready output, ``s_axil_bvalid``, ``s_axil_rvalid``, ``s_axi_bvalid``,
       ``s_axi_rvalid``, ``m_axis_tvalid``
     - unchanged at E0, low from the cycle after E0, so no transfer completes at E1 or later
     - low until E2; the first transfer on a slave port can complete at E3
   * - ``irq``
     - low from the cycle after E2
     - low until an interrupt source is set by an event after E2
   * - sample port and ``meas_strobe``
     - ignored from E2 on
     - the first sample and strobe are taken at E2

The ready and valid outputs are cleared by the first register stage of each unit's reset, so no
path runs from ``rst_n`` to an output port and ``rst_n`` is timed as an ordinary input.

A transfer can still complete at E0 of an entry. It is taken by logic that is not yet in reset, and
its outcome is the same as that of a transfer completing in the cycle before:

- A write response (``s_axil_bvalid``, ``s_axi_bvalid``) or read data beat completing at E0 has
  been delivered. A code write whose response completes at E0 is in the code memory after the
  reset.
- A record word taken on ``m_axis`` at E0 has been delivered. The rest of its record is discarded.
- An address or write data transfer completing at E0 starts a transaction whose response never
  comes, because the reset abandons it. A register it writes returns to its reset value, and the
  code words of an abandoned code write each hold either their old or their new value.

Between E0 and E2 of an entry the logic still runs, but no transfer completes on a port after E0
because its ready and valid outputs are low. Reset in the middle of a transfer abandons it: a master
must restart every transaction that had not completed, including one whose request was taken at E0.
Code memory contents are not reset, so codes must be loaded after power-up. Every register returns
to its reset value, every channel becomes IDLE with generation 0 and every queue and FIFO empties,
which discards every record not yet sent on the stream.

Sample port
-----------

A sample is taken in every cycle in which ``smp_valid`` is high. The sustained limit is one sample
every three cycles (120 Msps at 360 MHz). The intake holds up to four samples, so short bursts closer
than that are absorbed. A sample that arrives with the FIFO full is dropped and counted as an overrun.

Registers
---------

The register space is 16 KiB. Registers are 32 bits wide and word aligned. Reads of reserved bits
return 0 and writes to them are ignored, except in ``ST_FLAGS``, which keeps all 32 bits so that a
command can be checked for reserved bits. An access to an address that no register occupies, or to a
channel page beyond the build's channel count, or to the acquisition page in a build without the
engine, answers SLVERR; the write has no effect and the read returns 0. A read and a write accepted in
the same cycle on the same address are ordered read first. Write strobes are honoured per byte.
The write address and write data are taken independently, and a write counts as accepted in the
cycle in which the later of the two is taken.

Access types: RW read-write, RO read-only, W1C write one to clear, WO write-only (reads return 0),
W1P write one for a one-cycle pulse (reads return 0).

Global page
~~~~~~~~~~~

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
     - 0x4C414F45
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [3:0] engines, [4] acquisition, [5] data taps, [6] very-early/very-late taps, [15:8]
       channels, [31:16] version 0x0100
   * - 0x008
     - ``CTRL``
     - W1P
     - 0
     - [0] ``MEAS`` software measurement strobe, [1] ``TIME_LOAD`` load the receiver time
   * - 0x010
     - ``TIME_LO``
     - RO
     - 0
     - receiver time [31:0]; a read also captures [63:32] for ``TIME_HI``
   * - 0x014
     - ``TIME_HI``
     - RO
     - 0
     - receiver time [63:32] as captured by the last ``TIME_LO`` read
   * - 0x018
     - ``TIME_LOAD_LO``
     - RW
     - 0
     - value for a time load [31:0]
   * - 0x01C
     - ``TIME_LOAD_HI``
     - RW
     - 0
     - value for a time load [63:32]
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] completion, [1] overrun, [2] command queue full, [3] record dropped, [4] late update,
       [5] lock event, [6] measurement done, [7] histogram window, [8] acquisition result
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits; ``irq`` is high while any enabled status bit is set
   * - 0x028
     - ``STICKY``
     - W1C
     - 0
     - [0] overrun, [1] command queue full, [2] late update, [3] record dropped
   * - 0x030
     - ``DROP_DUMP``
     - RO
     - 0
     - dump records dropped, saturating; a write of any value clears it
   * - 0x034
     - ``DROP_MEAS``
     - RO
     - 0
     - measurement records dropped, as above
   * - 0x038
     - ``DROP_SYMBOL``
     - RO
     - 0
     - symbol records dropped, as above
   * - 0x03C
     - ``DROP_EVENT``
     - RO
     - 0
     - event records dropped, as above
   * - 0x040
     - ``DROP_ACQ``
     - RO
     - 0
     - acquisition records dropped, as above
   * - 0x044
     - ``MEAS_COUNT``
     - RO
     - 0
     - measurement samples latched
   * - 0x048
     - ``LATE_CHANNELS``
     - W1C
     - 0
     - bit c set when channel c missed a boundary with its update

Intake page
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x100
     - ``INTAKE_CTRL``
     - RW
     - 0x000C_0300
     - [3:0] ``DC_SHIFT``, [10:8] ``RQ_SHIFT``, [20:16] ``HIST_LOG2``
   * - 0x104
     - ``OVERRUN_COUNT``
     - RO
     - 0
     - samples dropped; a write of any value clears it and the sticky flag
   * - 0x108
     - ``HIST_SEQ``
     - RO
     - 0
     - histogram windows completed
   * - 0x10C
     - ``DC_EST``
     - RO
     - 0
     - [15:0] ``DC_I``, [31:16] ``DC_Q`` (1/256 LSB)
   * - 0x110 to 0x12C
     - ``HIST_BIN0`` to ``HIST_BIN7``
     - RO
     - 0
     - counts of the last complete window, magnitude 0 to 6 and 7 or more

Acquisition page
~~~~~~~~~~~~~~~~

Present only when ``ACQ_EN`` is 1.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x200
     - ``ACQ_STATUS``
     - RO
     - 0
     - [0] busy, [20:16] acquire commands outstanding
   * - 0x204
     - ``ACQ_COUNT``
     - RO
     - 0
     - searches completed

Channel pages
~~~~~~~~~~~~~

Channel c has a page at 0x1000 + 0x100 x c. Configuration registers are shadow registers: a channel
takes them when a command is evaluated, and a running channel uses them from the commit. A write to a
shadow register never changes a running channel until the next command. Staging registers are copied
into the command queue when ``CMD`` is written, so software may rewrite them as soon as the ``CMD``
write has completed.

A ``CMD`` write must set all four byte strobes. A ``CMD`` write with any strobe clear answers SLVERR
and has no effect. It queues no command, so it gets no completion, no status record and no count in
``CPL_COUNT``, and it sets no queue-full flag even when the queue is full.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ``CODE_LEN``
     - RW
     - 10230
     - [14:0] code length L, 1 to 16384
   * - 0x04
     - ``SEC_LEN``
     - RW
     - 0x6404_6414
     - [7:0] E5a-I, [15:8] E5a-Q, [23:16] E5b-I, [31:24] E5b-Q, each 1 to 128 (reset 20, 100, 4, 100)
   * - 0x08
     - ``SC_RATIO``
     - RW
     - 0x1800
     - [15:0] subcarrier cycles per chip, Q4.12
   * - 0x0C
     - ``SC_LEVEL``
     - RW
     - 0x0000_0024
     - [2:0] ``SC_OUTER``, [6:4] ``SC_INNER``, each 0 to 4
   * - 0x10
     - ``SPACING``
     - RW
     - 0x0040_400D
     - [7:0] ``OFF_FB``, [15:8] ``OFF_SB``, [23:16] ``OFF_VEL``; half spacings in 1/256 chip, 8 to 128
   * - 0x14
     - ``INTEG``
     - RW
     - 0x0001_0101
     - [7:0] ``N_INT`` 1 to 255, [15:8] ``N_EXT`` 1 to 128, [16] ``SYNC_EN``, [17] ``DATA_EN``
   * - 0x18 to 0x34
     - ``LOOP0`` to ``LOOP7``
     - RW
     - see Loop processor arithmetic
     - loop filter, lock detector and side-peak settings
   * - 0x38
     - ``REC_EN``
     - RW
     - 0
     - [0] dump records, [1] measurement records, [2] symbol records, [3] event records
   * - 0x3C
     - ``PULL_IN``
     - RW
     - 0
     - [15:0] dumps allowed to reach lock, 0 for no limit
   * - 0x40
     - ``ST_START_LO``
     - RW
     - 0
     - start sample S [31:0]
   * - 0x44
     - ``ST_START_HI``
     - RW
     - 0
     - start sample S [63:32]
   * - 0x48
     - ``ST_CARR_FREQ``
     - RW
     - 0
     - carrier frequency word, signed
   * - 0x4C
     - ``ST_CARR_PHASE``
     - RW
     - 0
     - carrier phase fraction at S
   * - 0x50
     - ``ST_CODE_CHIP``
     - RW
     - 0
     - [13:0] chip index at S
   * - 0x54
     - ``ST_CODE_FRAC``
     - RW
     - 0
     - chip fraction at S
   * - 0x58
     - ``ST_CODE_RATE``
     - RW
     - 0
     - code rate word
   * - 0x5C
     - ``ST_SEC_PHASE``
     - RW
     - 0
     - [6:0] E5a-I, [14:8] E5a-Q, [22:16] E5b-I, [30:24] E5b-Q secondary index of the code period
       that contains S
   * - 0x60
     - ``ST_FLAGS``
     - RW
     - 0
     - [0] secondary phase supplied; [31:1] reserved, must be 0
   * - 0x64
     - ``ST_SLEW``
     - RW
     - 0
     - [25:0] retune code slew, signed, 2^-24 chip, magnitude at most 2^24
   * - 0x68
     - ``ST_ACQ_SEARCH``
     - RW
     - 0
     - [1:0] code blocks - 1, [13:8] Doppler bins - 1, [17:16] coherent code periods - 1,
       [22:20] noncoherent steps - 1, [25:24] halfband stages (3 reserved), [26] sideband (0 E5a,
       1 E5b), [29:28] mode after handoff (0 joint, 1 E5a, 2 E5b, 3 reserved); other bits reserved
   * - 0x6C
     - ``ST_ACQ_START``
     - RW
     - 0
     - [13:0] first code phase searched
   * - 0x70
     - ``ST_ACQ_BIN``
     - RW
     - 0
     - Doppler bin spacing, signed carrier frequency word
   * - 0x74
     - ``ST_ACQ_TEST``
     - RW
     - 0
     - [7:0] peak to second peak ratio, unsigned Q4.4
   * - 0x80
     - ``CMD``
     - WO
     - 0
     - [3:0] opcode, [15:8] tag; [7:4] and [31:16] reserved
   * - 0x90
     - ``STATE``
     - RO
     - 0
     - [1:0] state, [3:2] mode, [6:4] commands queued, [7] command in flight, [15:8] generation,
       [16] secondary wipe on (1 from the cycle after control takes the commit notice of a start
       with the secondary phase supplied, or a dump of the channel's generation with its secondary
       wipe set, until the channel stops), [17] locked, [18] queue-full sticky (W1C)
   * - 0x94
     - ``LAST_STATUS``
     - RO
     - 0
     - [7:0] tag, [11:8] opcode, [15:12] completion, [19:16] reason of the last completion
   * - 0x98
     - ``CPL_COUNT``
     - RO
     - 0
     - completions issued
   * - 0x9C
     - ``CN0``
     - RO
     - 0
     - [15:0] C/N0 estimate, dB-Hz, unsigned 8.8, the channel's last estimate, kept after a
       release

``STATE`` [3:2] gives the mode of the armed or running start or of the last committed mode change.
For a handoff it is the search's mode after handoff once the result is taken. The field has no
meaning while the channel is IDLE or ACQUIRING. ``STATE`` [17] is set exactly while the channel is
TRACKING.

Commands
--------

A command is the staging registers plus a write to ``CMD``. Each channel has a four-entry queue. A
``CMD`` write that finds the queue full answers SLVERR, is dropped, and sets the queue-full sticky
bits and the interrupt status bit.

.. list-table:: Opcodes
   :header-rows: 1

   * - code
     - command
   * - 1
     - acquire
   * - 2
     - track-joint
   * - 3
     - track-E5a
   * - 4
     - track-E5b
   * - 5
     - retune
   * - 6
     - release
   * - 0, 7 to 15
     - reserved

One evaluator serves the channels in turn. A command that reaches its queue head is evaluated within
17 + 14 (N - 1) cycles, where N is the number of channels with a command waiting (339 cycles with all
24 waiting), plus 11 cycles for each acquisition result or pull-in failure served in between and a
second turn when a command in flight must be ended first. This holds while the output stream accepts
records and no code write burst into the channel is in progress; during a burst the evaluation waits
for it to end. Taking a new command first ends the command in flight, if any, and then
evaluates the new one. A command is in flight from its evaluation until its completion.

Ending a command in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~

The old command is withdrawn from the NCO unit and the acquisition engine. If what it armed had
already taken effect and that was its goal (a retune that committed, an acquire whose handoff
committed), it completes as done; otherwise it completes as superseded. A running channel keeps
running with the settings in force. A withdrawn start that had not reached S leaves the channel
IDLE. An acquisition in progress is stopped, the engine releases the channel's code memory and
acknowledges, and only then does the channel leave ACQUIRING (as IDLE) and the old command
complete. After that the new command is evaluated against the resulting state. A result that the
engine wrote before the cancel reached it is taken and discarded: it sends no acquisition record,
is not counted in ``ACQ_COUNT`` and sets no interrupt bit.

Legality and effect
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - command
     - IDLE (also ACQUIRING after its acquisition ended)
     - PULL_IN or TRACKING
   * - acquire
     - searches, then ACQUIRING; rejected as no engine in a build without it
     - rejected, illegal
   * - track-joint, track-E5a, track-E5b
     - start: arms S, then PULL_IN at once
     - mode change: commits at the next boundary with phase and rates kept, then PULL_IN
   * - retune
     - rejected, illegal
     - commits at the next boundary with the staged rates and slew, then PULL_IN
   * - release
     - done at once, generation unchanged
     - stops at once, then IDLE

A retune or mode change leaves the state and mode in ``STATE`` unchanged until its commit.

.. list-table:: Completions
   :header-rows: 1

   * - command
     - done
     - failed
   * - acquire
     - the handoff start took effect on its start sample
     - no detection (reason 4), channel IDLE; handoff late (reason 8), channel IDLE and nothing
       armed; time load during the search (reason 7, a ``TIME_LOAD`` write in a cycle W with
       A <= W < T as the rules below define), channel IDLE and nothing armed
   * - track-joint, track-E5a, track-E5b
     - the loop processor reports lock for the command's generation, channel TRACKING
     - no lock within ``PULL_IN`` dumps (reason 5), channel released to IDLE; an armed start
       dropped by a time load (reason 7), channel IDLE
   * - retune
     - committed on its boundary
     -
   * - release
     - the channel has stopped
     -

A completion is one of done (0), rejected (1), superseded (2) and failed (3), with a reason: none
(0), illegal in this state (1), reserved field set (2), parameter out of range (3), no detection
(4), loss of lock (5), no acquisition engine (6), time load (7), handoff late (8). Every command
gets exactly one completion, which updates ``LAST_STATUS`` and ``CPL_COUNT``, sets the completion
interrupt bit and sends a status record. Status records are never dropped: the channel waits for
space in the output FIFO instead. A rejection therefore completes within the evaluation bound plus
the time the stream takes to accept the records ahead of it. A lone command on an otherwise quiet
block is rejected within 64 cycles.

A few further rules complete the command behaviour.

* ``ST_FLAGS`` stores and reads back all 32 bits, so that a reserved bit can be seen by the check.
* ``REC_EN`` acts at once and is not a shadow register.
* A track command fails on the pull-in limit when dump ``PULL_IN`` + 1 of its generation arrives
  without a lock report. With the reset loop settings a joint pilot channel reports lock within
  the bound that Loop processor arithmetic, section Lock detectors and C/N0, gives for its C/N0.
  Below 40 dB-Hz that bound includes the side-peak monitor's confirmation of the main peak (1,024
  dumps at 35 dB-Hz), so a smaller ``PULL_IN`` can release a channel that tracks correctly.
* A handoff start takes the shadow settings as they stand when the acquisition result arrives,
  except ``ST_CARR_PHASE``: a noncoherent search gives no carrier phase, so the started channel's
  carrier phase is 0 on the handoff sample ``time_at``.
* A result that detects is handed off only when ``time_at - now``, taken modulo 2^64, is from 64 to
  2^32 samples, now being the time of the next sample to issue in the cycle in which control takes
  the result. This is the window of a start sample, so a handoff sample that has passed never
  counts as ahead, also across a wrap of the receiver time. Otherwise the acquire fails as handoff
  late (reason 8), the channel returns to IDLE, nothing is armed in the NCO unit, and the
  acquisition record is sent as for any other result. A result that waits long for the evaluator,
  for example behind many commands, ends this way. A status record that waits for space holds
  only its own channel, so a held output stream alone does not delay a result.
* An acquire fails with reason 7 (time load) when a ``CTRL`` write with ``TIME_LOAD`` set is
  accepted in a cycle W with A <= W < T. A is the cycle in which control hands the request to the
  engine, so ``STATE`` shows the channel ACQUIRING and the command in flight from A + 1. T is the
  cycle in which control takes the result, so ``ACQ_COUNT`` counts it from T + 1. This holds
  whether the search detects or not and is checked before the handoff-late rule. The channel
  returns to IDLE, nothing is armed in the NCO unit, and the acquisition record is sent as for any
  other result. A result with a range error still completes as rejected (reason 3), because no
  search ran.
* A ``TIME_LOAD`` write accepted before A has no effect on the acquire. One accepted in T or later
  meets the handoff start as a time load meets any armed start.

Parameter classes
~~~~~~~~~~~~~~~~~

A command is rejected as reserved when the opcode is reserved or a reserved bit of ``CMD`` or
``ST_FLAGS`` is set. It is rejected as out of range when any check below that applies to it fails.
Reserved is tested before legality, and legality before range.

.. list-table::
   :header-rows: 1

   * - check
     - start
     - mode change
     - retune
     - acquire
   * - L from 1 to 16384, each LS from 1 to 128
     - yes
     -
     -
     - yes
   * - levels at most 4, half spacings 8 to 128, ``N_INT`` at least 1, ``N_EXT`` 1 to 128
     - yes
     - yes
     - yes
     -
   * - dump length: ``N_INT x L x 2^32`` from ``4096 x R`` to ``(2^19 - 1) x R``
     - yes
     - yes (live L, R)
     - yes (staged R)
     -
   * - sync length: with ``SYNC_EN`` set and no secondary phase, ``L x 2^32`` at least ``4096 x R``
     - yes
     -
     -
     -
   * - with ``DATA_EN``, ``N_INT`` a power of two dividing LS of E5a-I and E5b-I
     - yes
     - yes
     - yes
     -
   * - chip index (``ST_ACQ_START`` for an acquire) below L, supplied secondary indices below
       their lengths
     - yes
     -
     -
     - yes
   * - S from ``now + 64`` to ``now + 2^32`` samples, now being the time of the next sample to issue
     - yes
     -
     -
     -
   * - slew magnitude at most 2^24
     -
     -
     - yes
     -
   * - halfband stages and mode after handoff in ``ST_ACQ_SEARCH`` other than 3
     -
     -
     -
     - yes

Control makes these checks with multiplies and compares only, and a command that fails one gets
only its status record. The rate, snapshot, window and bin-correction limits of an acquire are
checked by the engine (Acquisition arithmetic, Range checks), which answers with the range-error
bit set, so control sends that acquisition record and then rejects the acquire as out of range.

Channel states
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - IDLE (0)
     - stopped; code may be loaded
   * - ACQUIRING (1)
     - waiting for or using the acquisition engine
   * - PULL_IN (2)
     - start armed or NCOs running, not locked
   * - TRACKING (3)
     - locked in the commanded mode

Reports from the loop processor carry the generation of their dump. Control ignores a report whose
generation differs from the channel's current generation. A lock report in PULL_IN moves the channel
to TRACKING. A loss-of-lock report in TRACKING moves it to PULL_IN and sends an event record. In
joint mode the loop processor reports lock only once its side-peak monitor has confirmed the main
peak, so a channel held on a side peak stays in PULL_IN and never reads locked.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - shadow register write and command evaluation
     - the evaluation takes the value as it stands in its cycle; a write accepted in the same cycle is
       taken by the next command
   * - code write burst and command evaluation on one channel
     - Every burst is either written whole and answered OKAY, or answered SLVERR with no beat
       written. A burst whose address is accepted no later than two cycles after the cycle in which
       the ``CMD`` write was accepted is written, if the channel was IDLE with no other command
       queued, under evaluation or in flight. The command then takes effect only after that burst
       has completed, so the started channel or search uses the code as the burst left it. A burst
       whose address is accepted later answers SLVERR until the command has completed and the
       channel is IDLE again.
   * - acquisition result and a handoff sample that is near or has passed
     - the acquire fails as handoff late (reason 8) and the channel returns to IDLE
   * - AXI4 read and write on one code word
     - each beat is atomic; the order between a read and a write that overlap in time is free
   * - AXI4-Lite read and write on one register in one cycle
     - the read returns the old value
   * - measurement strobe on a code epoch
     - the latched state is the post-wrap state and the epoch count includes that epoch
   * - measurement strobe on a boundary
     - the latched state includes what the boundary applied
   * - two measurement strobes less than 1,024 samples apart
     - the later one is ignored (Datapath arithmetic, Measurement latch)
   * - acquisition handoff and release
     - whichever is evaluated first wins; a handoff after the release is dropped, and a release after
       the handoff stops the started channel
   * - commit and loop update on one boundary
     - the commit wins and the update is dropped
   * - retune while the channel's dump waits in the loop queue
     - the retune commits on its boundary; the update computed from the old dump carries the old
       generation and is dropped
   * - time load and an acquisition search
     - a ``TIME_LOAD`` write accepted from the cycle in which the request is handed to the engine up
       to the cycle before control takes the result fails the acquire with reason 7 and arms nothing
   * - time load and an armed start
     - the start fails with reason 7
   * - time load and a start being decided
     - a start (a track command on an idle channel, or a handoff) whose range or lead check read the
       receiver time before the loaded sample was issued, and that is not armed in the NCO unit
       when that sample is issued, fails with reason 7 as an armed start does. The channel stays
       IDLE, nothing is armed and exactly one completion is sent. A start checked after the loaded
       sample was issued is judged against the new time
   * - reset in mid-transfer
     - the transfer is abandoned and the port is idle after reset

Code memory
-----------

Each channel has 4 codes of up to 16384 chips and 4 secondary codes of up to 128 chips. Software
writes them as bit arrays over the AXI4 slave, where bit n of a code is chip n and stands for the value
1 - 2b.

.. list-table:: AXI4 address map
   :header-rows: 1

   * - address
     - content
   * - 0x00000 + 0x2000 c + 0x800 k + 8 w
     - primary code k of channel c, chips 64 w to 64 w + 63 (w from 0 to 255)
   * - 0x40000 + 0x40 c + 0x10 k + 8 h
     - secondary code k of channel c, chips 64 h to 64 h + 63 (h 0 or 1)

Codes are numbered 0 E5a-I, 1 E5a-Q, 2 E5b-I and 3 E5b-Q. Bursts must be INCR with a size of 8 bytes
and up to 256 beats and may not cross a 2 KiB boundary. A burst of another type or size, one that
crosses a boundary, or one that touches an address outside the map or a channel beyond the build
answers SLVERR on every beat (reads return 0) and has no effect. A write burst into a channel that
is not IDLE, or that has a command queued or under evaluation, answers SLVERR with no write. Write
strobes are honoured per byte. Reads are allowed at any time. Responses keep the order of the
requests and echo their IDs. Write and read bursts proceed independently.

Records
-------

Every record is a sequence of 64-bit words sent as one AXI4-Stream packet, with ``tlast`` on its final
word. Record assembly writes whole records into the output FIFO. A record that does not fit is dropped
and counted, except status records, which wait for space. The stream never stalls the engines or the
loop processor.

.. list-table:: Header word
   :header-rows: 1

   * - bits
     - field
   * - [63:60]
     - type: 1 dump, 2 measurement, 3 status, 4 acquisition, 5 symbol, 6 event
   * - [55:48]
     - length in words including the header
   * - [47:40]
     - channel
   * - [39:32]
     - generation
   * - [31:0]
     - sequence number, 0 for the first record after reset and incremented for every record
       written into the FIFO

Secondary indices are packed as [6:0] E5a-I, [13:7] E5a-Q, [20:14] E5b-I and [27:21] E5b-Q into a
28-bit field, written below as ``SEC``.

.. list-table:: Record bodies
   :header-rows: 1

   * - type
     - words after the header
   * - dump
     - w1 receiver time of the first sample; w2 [19:0] samples, [20] first of generation,
       [21] saturated, [22] secondary wipe, [59:32] ``SEC`` of the first sample; w3 [31:0] carrier
       frequency, [63:32] code rate; then one word per tap present, in tap order, [31:0] I and
       [63:32] Q, each sign-extended
   * - measurement
     - w1 receiver time of the measurement sample; w2 [31:0] carrier phase, [63:32] carrier cycles;
       w3 [31:0] chip fraction, [45:32] chip index; w4 [31:0] carrier frequency, [63:32] code rate;
       w5 [31:0] epoch count, [59:32] ``SEC``; w6 [15:0] C/N0, [17:16] state, [19:18] mode, [20]
       secondary wipe (``STATE`` [16] in the cycle the record is written)
   * - status
     - w1 [7:0] tag, [11:8] opcode, [15:12] completion, [19:16] reason, [63:32] completion count;
       w2 receiver time of the completion, which is the next sample to issue in the cycle in which
       control completes the command. A completion caused by a commit gives the commit's sample
       instead, and an armed start dropped by a time load gives the sample on which the NCO unit
       dropped it (the loaded sample, or the next one for a start armed as the loaded sample
       passed its slot).
   * - acquisition
     - w1 receiver time at which the handoff phase holds; w2 [13:0] chip index, [63:32] chip fraction;
       w3 [31:0] carrier frequency, [63:32] code rate; w4 [15:0] peak, [31:16] second peak,
       [41:32] winning delay, [53:48] winning bin, [56] detected, [57] range error; w5 [7:0] tag.
       When the acquire failed by a time load during the search, w1 and w2 are not meaningful.
   * - symbol
     - w1 receiver time of the first sample of the symbol; w2 [0] code (0 E5a-I, 1 E5b-I);
       w3 I sum; w4 Q sum, each sign-extended from 40 bits
   * - event
     - w1 receiver time; w2 [7:0] event (1 lock, 2 loss of lock, 3 secondary sync, 4 side-peak
       correction, 5 late update), [63:32] value (for lock and loss the window flags [0] phase,
       [1] frequency, [2] code lock and [3] side-peak correction)

A measurement record is sent for every running channel with measurement records enabled, on every
measurement sample. The C/N0, state, mode and secondary wipe in w6 are control's values when the
record is assembled, so they can lag the measurement sample by the reports still in the loop queue.
Dump, symbol and event records are sent when enabled in ``REC_EN``.

Interrupt
---------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. Status bits are set by their events
and cleared by writing 1.
