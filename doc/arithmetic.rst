Datapath arithmetic
===================

This note gives every fixed-point step between the sample port and a dump, to the bit, so that the
bit-exact reference model can be written from it alone. The loop processor and the acquisition engine
have notes of their own (Loop processor arithmetic, Acquisition arithmetic). Widths and encodings are
the constants of ``lao_pkg``. All arithmetic is two's complement. ``>>>`` is an arithmetic right shift,
which rounds towards minus infinity.

Intake
------

The intake registers ``smp_valid``, ``smp_i`` and ``smp_q`` and processes every sample sampled with
``smp_valid`` high, in order, one per cycle at most.

DC removal runs on each component ``x`` (8-bit, -128 to 127) with a 24-bit signed estimate ``dc``,
reset to 0.

* With ``DC_SHIFT`` = 0 the output is ``y = x`` and ``dc`` is held at 0.
* With ``DC_SHIFT`` = k from 1 to 15 the output is ``y = x - (dc >>> 16)`` and then
  ``dc = dc + (((x << 16) - dc) >>> k)``. The difference is formed in 25 bits.

``y`` is a 9-bit signed value. The estimate is visible as ``DC_I`` and ``DC_Q``, which read
``dc >>> 8`` (1/256 of an input LSB).

Requantization to 4 bits uses the right shift s = ``RQ_SHIFT`` (0 to 7) with rounding half up:

* ``r = (y + (s > 0 ? 1 << (s - 1) : 0)) >>> s``
* ``q = min(max(r, -8), 7)``

The histogram counts the magnitudes of both 4-bit components of every processed sample into eight
bins, bin ``min(|q|, 7)``, so a window of N samples adds 2N counts. A window is 2^n samples with n =
``HIST_LOG2`` clamped to 8 to 24. A value written to ``HIST_LOG2`` is taken at the start of the next
window. At the end of a window the eight counts are copied to the readable bank, ``HIST_SEQ``
increments, the histogram interrupt bit is set and the counts restart from zero. The first window
starts with the first processed sample after reset.

The requantized sample is written into a four-entry FIFO. A sample that finds the FIFO full is
dropped, the sticky overrun flag is set and the 32-bit overrun counter increments, saturating at
2^32 - 1. A dropped sample is still counted in the histogram.

Measurement and time-load marks
-------------------------------

Two marks travel through the FIFO with the samples.

* A rising edge of ``meas_strobe`` (low in cycle t - 1, high in cycle t), or a write of 1 to
  ``CTRL.MEAS`` accepted in cycle t - 1, arms the measurement mark. The first sample sampled with
  ``smp_valid`` high in cycle t or later and written into the FIFO carries it. A second strobe before
  the mark is placed merges with the first.
* A write of 1 to ``CTRL.TIME_LOAD`` accepted in cycle t - 1 arms the time-load mark, which is placed
  by the same rule. The sample carrying it is issued with receiver time ``TIME_LOAD`` and the counter
  continues from there.

Slot sequencer and receiver time
--------------------------------

The sequencer takes one sample from the FIFO and issues it in three consecutive cycles, slots 0, 1
and 2. It takes the next sample in the cycle of slot 2, so back-to-back samples issue every three
cycles. In slot s engine e serves channel 3e + s. The receiver time counter is 64 bits and holds the
time of the next sample to be issued. Every issued sample carries that value and the counter then
increments. It resets to 0.

The sample that carries the time-load mark is issued with the loaded time, and in its slot 0 the
counter already holds the loaded time plus one. The NCO unit raises ``tload_issued`` towards
control for exactly that cycle. Control compares it with the cycles of its own checks to tell a
start judged under the old time from one judged under the new time. A start request that the lane
takes in the very cycle in which the loaded sample passes the request's slot is armed after that
slot's check, so the lane marks it and fails it on the slot's next visit, as it fails a start that
was armed before the load.

Carrier NCO
-----------

Each channel keeps a 64-bit carrier phase accumulator whose upper 32 bits count whole cycles
(``carr_cycles``, signed) and whose lower 32 bits are the phase fraction (``carr_phase``). The
frequency word F is a signed 32-bit number of cycles per sample times 2^32.

* Sample n is wiped with the phase index ``k = carr_phase[31:28]``.
* After sample n the accumulator adds F sign-extended to 64 bits.
* A half-cycle step adds 2^31 to the accumulator before the sample on which it is applied.

Wipeoff uses 3-bit cosine and sine values for the 16 phase indices, taken at the centre of each
sixteenth of a cycle and rounded so that abs(cos) + abs(sin) is at most 4.

.. list-table:: Wipeoff table
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - C
     - 3
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -3
     - -3
     - -2
     - -2
     - -1
     - 1
     - 2
     - 2
     - 3
   * - S
     - 1
     - 2
     - 2
     - 3
     - 3
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -3
     - -3
     - -2
     - -2
     - -1

The wiped sample of the 4-bit input ``(xi, xq)`` is the product with ``C - jS``:

* ``wi = xi * C + xq * S``
* ``wq = xq * C - xi * S``

Both components lie within -32 to 32.

Code NCO and the extended phase
-------------------------------

The code phase of a channel is a chip index c (0 to L - 1, L = ``CODE_LEN`` from 1 to 16384) and a
32-bit fraction f. The rate word R is unsigned, in chips per sample times 2^32.

* Sample n uses (c, f).
* After sample n, f = f + R. A carry out of f increments c, and c = L becomes 0, which makes the
  next sample a code epoch.

The extended phase adds the epoch count E (32 bits, 0 at the start sample) and four secondary
indices s[k], one per code k (0 E5a-I, 1 E5a-Q, 2 E5b-I, 3 E5b-Q), each wrapping at its own length
LS[k] from 1 to 128. Every epoch increments E and every s[k]. The epoch flag belongs to the first
sample of the new code period, and that sample already uses the incremented E and s[k].

A code slew is a signed number of 2^-24 chip units, at most 2^24 in magnitude. It is applied on a
boundary sample to the whole extended phase as one signed add: the fraction receives the slew shifted
left by 8, a carry or borrow moves c by one, a move of c past L - 1 or below 0 wraps it and carries
or borrows into E and into every s[k] (each wrapping at its own length). A slew never sets the epoch
flag. The sample carries the slewed phase.

Subcarrier phase
----------------

The subcarrier ratio ``SC_RATIO`` is unsigned Q4.12 (1.5 is 0x1800). The prompt subcarrier phase of
a sample is

* ``X = c * 2^16 + f[31:16]`` (30 bits, the code phase in units of 2^-16 chip)
* ``P = (X * SC_RATIO) mod 2^28`` (subcarrier cycles times 2^28)

and the prompt subcarrier index is ``P[27:25]``. No separate subcarrier accumulator exists, so the
subcarrier phase always equals the code phase times the ratio.

Taps
----

Each tap has a signed offset o in 1/256 chip. Positive offsets are early (the replica is ahead of the
prompt).

.. list-table:: Tap offsets
   :header-rows: 1

   * - tap
     - index
     - offset
   * - full-band very early (VE)
     - 0
     - + ``OFF_VEL``
   * - full-band early (E)
     - 1
     - + ``OFF_FB``
   * - full-band prompt (P)
     - 2
     - 0
   * - full-band late (L)
     - 3
     - - ``OFF_FB``
   * - full-band very late (VL)
     - 4
     - - ``OFF_VEL``
   * - E5a pilot early, prompt, late
     - 5, 6, 7
     - + ``OFF_SB``, 0, - ``OFF_SB``
   * - E5b pilot early, prompt, late
     - 8, 9, 10
     - + ``OFF_SB``, 0, - ``OFF_SB``
   * - E5a data prompt
     - 11
     - 0
   * - E5b data prompt
     - 12
     - 0

The half spacings ``OFF_FB``, ``OFF_SB`` and ``OFF_VEL`` each lie from 8 to 128 (spacings of 1/16 to
1 chip).

The chip of a tap is found from the top eight fraction bits.

* ``t = f[31:24] + o`` (signed, -128 to 383)
* ``d = t >>> 8`` (-1, 0 or 1)
* ``u = c + d``. If u < 0 the tap chip is L - 1 and the wrap w is -1. If u >= L the tap chip is 0
  and w is +1. Otherwise the tap chip is u and w is 0.

The same rule holds at L = 1 and L = 2. The tap's secondary index for code k is s[k] + w, wrapped into
0 to LS[k] - 1, so a tap that straddles the code wrap takes the secondary chip of its own period.

The tap's subcarrier phase is ``P_t = (P + o * SC_RATIO * 2^8) mod 2^28`` and its index is
``P_t[27:25]``.

Replica
-------

Chip bits are stored as loaded by software, and bit b stands for the value 1 - 2b. For each tap the
replica takes the primary chip of every code at the tap chip. When the channel's secondary wipe is on,
each chip value is multiplied by the secondary chip of the same code at the tap's secondary index.
Call the resulting values da (E5a-I), pa (E5a-Q), db (E5b-I) and pb (E5b-Q), each +1 or -1.

The eight-phase complex subcarrier with outer level O = ``SC_OUTER`` and inner level I = ``SC_INNER``
(each 0 to 4) is ``SC(k) = a(k) + j b(k)``:

.. list-table:: Subcarrier
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - a(k)
     - O
     - I
     - -I
     - -O
     - -O
     - -I
     - I
     - O
   * - b(k)
     - I
     - O
     - O
     - I
     - -I
     - -O
     - -O
     - -I

Here a(k) is the AltBOC single subcarrier and b(k) = a(k - 2). E5b components use SC and E5a
components use its conjugate. With k the tap's subcarrier index, the replicas are:

.. list-table:: Replica per tap
   :header-rows: 1

   * - taps
     - replica
     - real part
     - imaginary part
   * - full band
     - j pa conj(SC) + j pb SC
     - b (pa - pb)
     - a (pa + pb)
   * - E5a pilot
     - j pa conj(SC)
     - pa b
     - pa a
   * - E5b pilot
     - j pb SC
     - -pb b
     - pb a
   * - E5a data
     - da conj(SC)
     - da a
     - -da b
   * - E5b data
     - db SC
     - db a
     - db b

The full-band replica is purely real or purely imaginary with a magnitude of at most 8. The other
replicas have components of at most 4.

Products and accumulation
-------------------------

Each tap multiplies the wiped sample by the conjugate of its replica R:

* ``pi = wi * R.re + wq * R.im``
* ``pq = wq * R.re - wi * R.im``

Both lie within -256 to 256. Each tap holds a 28-bit signed accumulator per component. A sample adds
its product to the sum, which saturates at -2^27 and 2^27 - 1, and any saturation sets the dump's
saturation flag. A dump of at most 2^19 - 1 samples cannot saturate.

Integrations, boundaries and commits
------------------------------------

The epoch count at which the current integration started is ``E0``, and ``N`` is the number of epochs
per dump in force. A sample is a dump boundary when the integration is running and its E (after any
slew applied to the previous boundary) is at least ``E0 + N``. The boundary sample is the first
sample of the next integration. The accumulators are emitted as a dump that covers every sample from
the previous boundary up to the one before this boundary, and ``E0`` takes the boundary's E before
any slew applied on it.

A start arms the channel with a phase, rates and a start sample S. On S the channel loads its
carrier phase (cycles 0), code phase, rates and, when supplied, the secondary indices (otherwise all
0), with E = 0, and runs. Nothing is accumulated until the first integration begins. That happens on
the first epoch after S that is aligned (defined below). S is compared with greater-or-equal, so a
start whose S has passed when it is armed loads on the next sample. Arming the start increments
nothing. The start increments the generation on S.

The number of epochs per dump follows these rules.

* A channel that starts with ``SYNC_EN`` set and no secondary phase dumps every epoch (N = 1) with
  the secondary wipe off until the loop processor reports the secondary phase. The update that
  reports it adds its adjustment to every s[k] on the boundary where it applies, and turns the
  secondary wipe on from that sample.
* Otherwise N is the commanded ``N_INT``, and the secondary wipe is on when the secondary phase was
  supplied and off when it was not.
* A change of N (after sync, or from a retune or mode change) takes effect only on a boundary that
  is aligned for the new N. Until then the old N stays in force. The test takes the data indices of
  the boundary sample after any slew or sync adjustment applied on it.
* An epoch is aligned for N when ``DATA_EN`` is clear, or when both data secondary indices
  (s[0] and s[2]) are multiples of N. With ``DATA_EN`` set, N must be a power of two that divides both
  data secondary lengths, so the test is a mask of the low bits.

A retune or mode change is committed on the next boundary after it is armed. On that sample the
channel takes the new settings (not the code or secondary lengths, which only a start sets), a retune
also takes its carrier frequency, code rate and slew, the generation increments and the integration
that starts there is the first of the new generation. A release of a channel in PULL_IN or
TRACKING stops it at once, discards the partial integration and any armed start or pending commit,
and increments the generation.

Loop updates
------------

The loop processor sends exactly one update for every dump. The NCO unit holds one pending update per
channel and applies it on the next boundary after it arrives, when its generation equals the
channel's. An update of another generation is dropped. A commit on the same boundary wins and the
update is dropped. Applying an update sets the carrier frequency and code rate, applies its slew to
the extended phase, adds half a carrier cycle when asked, and on a sync update adjusts the secondary
indices as above. When a boundary passes while the update for the dump emitted on the previous
boundary has not arrived, the channel's late-update flag is set and the update is applied on the
following boundary.

Dumps
-----

A dump carries the channel, the generation and first-of-generation flag of its integration, the
number of samples, the receiver time, the secondary indices and the secondary-wipe state of its first
sample, the carrier frequency and code rate in force during it, the saturation flag and the 13 tap
sums (fewer in builds without the very-early and very-late or the data taps).

Measurement latch
-----------------

A measurement mark is honoured only on a sample issued at least 1,024 samples after the previous
measurement sample (the first mark after reset is always honoured). A mark closer than that is
ignored, so nothing is latched, ``MEAS_COUNT`` does not count it and no records are sent for it. The
holdoff gives control the time to read every latch into records before the next measurement.

On the sample that carries an honoured measurement mark every channel latches, in its own slot, the
values that the sample uses: carrier cycles and phase, carrier frequency, chip index and fraction, code rate,
epoch count and secondary indices, with its generation and whether it is running. If the sample is a
code epoch the latched values are the post-wrap values and E includes that epoch. If it is a boundary
the latched values include anything applied on it.
