Acquisition arithmetic
======================

The acquisition engine searches one channel at a time for the pilot code of one sideband (E5a-Q or
E5b-Q) around an aided code phase, Doppler and code rate. It captures a snapshot of the sideband,
replays it once per Doppler bin and code block into 256 correlators, adds the squared magnitudes
into a noncoherent grid over one to eight captures, and hands the best cell over to tracking as a
start phase that holds at a future sample. This note gives every fixed-point step to the bit. All
arithmetic is two's complement, ``>>>`` is an arithmetic right shift (rounding towards minus
infinity), ``>>`` a logical one, and a carrier word wraps modulo 2^32.

Request
-------

Control builds one request per acquire command from the channel's staging registers.

.. list-table::
   :header-rows: 1

   * - field
     - source
     - symbol
     - meaning
   * - ``blocks_m1``
     - ``ST_ACQ_SEARCH`` [1:0]
     - J = ``blocks_m1`` + 1
     - code blocks of 256 delays
   * - ``bins_m1``
     - ``ST_ACQ_SEARCH`` [13:8]
     - B = ``bins_m1`` + 1
     - Doppler bins
   * - ``tcoh_m1``
     - ``ST_ACQ_SEARCH`` [17:16]
     - T = ``tcoh_m1`` + 1
     - code periods per coherent sum
   * - ``nnc_m1``
     - ``ST_ACQ_SEARCH`` [22:20]
     - K = ``nnc_m1`` + 1
     - noncoherent steps, one capture each
   * - ``stages``
     - ``ST_ACQ_SEARCH`` [25:24]
     - D
     - halfband stages, 0 to 2
   * - ``sideband``
     - ``ST_ACQ_SEARCH`` [26]
     - sigma = -1 for E5a, +1 for E5b
     - searched sideband and pilot code (code 1 or 3)
   * - ``mode``
     - ``ST_ACQ_SEARCH`` [29:28]
     -
     - track mode after handoff, used by control only
   * - ``start_chip``
     - ``ST_ACQ_START`` [13:0]
     - c0
     - code phase of delay 0 at the first capture
   * - ``carr_freq``
     - ``ST_CARR_FREQ``
     - F
     - aided carrier word of the centre frequency
   * - ``bin_step``
     - ``ST_ACQ_BIN``
     - Fs
     - bin spacing, signed carrier word
   * - ``code_rate``
     - ``ST_CODE_RATE``
     - R
     - aided code rate word
   * - ``ratio``
     - ``ST_ACQ_TEST`` [7:0]
     - Q
     - peak to second peak ratio, unsigned Q4.4
   * - ``sec_valid``, ``sec_phase``, ``sec_len``
     - ``ST_FLAGS`` [0], pilot fields of ``ST_SEC_PHASE`` and ``SEC_LEN``
     - s0, LS
     - pilot secondary index at the first capture sample and its length
   * - ``code_len``
     - ``CODE_LEN``
     - L
     - primary code length

Software chooses D from the sample rate fs: no stage below 40.96 Msps, one stage up to 81.92 Msps
and two stages above. The engine does not check this rule.

No register holds the sample rate. The sideband offset of 15.345 MHz is exactly 1.5 chip rates, so
the engine derives its mixer word from R, which also gives the sideband the Doppler of the code.

Derived quantities
------------------

These are computed once per request.

* ``M = R + (R >> 1)`` (33 bits), the sideband offset in carrier word units.
* ``W_mix = (F + sigma * M) mod 2^32``, the mixer word.
* ``rate_step = (Fs * 144010) >>> 24``, the code-rate change of one bin. 144010 is
  ``round(2^25 / 233)``, the ratio of the chip rate to the E5 centre frequency (1 / 116.5) times
  2^24. The product is 50 bits signed.
* ``h = floor(B / 2)`` and ``A = h * |rate_step|``, the largest code-rate offset of the search.
* ``G``, the decimator group delay in input samples: 0, 2 and 6 for D = 0, 1 and 2.

For bin b (0 to B - 1) the offset is ``o = b - h``, so the aided values sit in bin h and the bins run
from offset ``-h`` upwards.

* ``d_b = (o * Fs) mod 2^32``, the carrier offset.
* ``dR_b = o * rate_step``, the code-rate offset, exact in 32 bits signed.
* ``R_b = (R + dR_b) mod 2^32`` and ``Rd_b = R_b * 2^D``, the code rate per decimated sample.
* ``W_b = ((d_b + sigma * (dR_b + (dR_b >>> 1))) * 2^D) mod 2^32``, the bin wipeoff word per
  decimated sample. The second term is the change of the sideband offset with the bin's code rate.

Range checks
------------

A request fails the range check when any of the conditions below holds. It is then answered with
``range_err`` set at most 48 cycles after its search is started from the queue, and nothing is
captured or read.

.. list-table::
   :header-rows: 1

   * - condition
     - reason
   * - ``chan`` of 3 x ``NUM_ENGINES`` or more
     - channel outside the build
   * - L = 0 or L > 16384
     - code length
   * - c0 >= L
     - start phase outside the code
   * - ``sec_valid`` and (LS = 0 or LS > 128 or s0 >= LS)
     - secondary index outside the secondary code
   * - D = 3 or ``mode`` = 3
     - reserved encodings
   * - A >= R
     - a bin would run the code backwards
   * - ``(R + A) * 2^D >= 2^32``
     - a bin would step the code by a chip or more per decimated sample
   * - ``T * L * 2^32 > 163839 * R * 2^D``
     - the coherent sum does not fit the snapshot
   * - ``J * 256 * (R + A) * 2^D > L * 2^32``
     - the delay window is longer than the code
   * - ``A >= 32 * L``
     - the bin correction of the handoff could reach L

In the block only the last five conditions (from A >= R on) can hold. The channel always lies in
the build, because a channel beyond it has no registers, and control rejects an acquire that fails
the code length, start phase, secondary index or reserved encoding check before it sends a request
(interface specification, Registers and Parameter classes).

The two rate checks bound the code rate of every bin to ``0 < R - A <= R_b <= R + A`` and
``Rd_b < 2^32``. The decimated rate therefore fits the 32-bit rate word of the replay code NCO, whose
fraction carries at most once per replay step, so the replica moves by at most one chip per
decimated sample. Because ``A < R`` and ``R + A < 2^32``, A is below 2^31, which keeps ``dR_b``
within 32 bits signed, and ``R_b`` never wraps. Above R = 2^33 / 3 the sideband offset M exceeds
2^32, which is harmless because it enters only the mixer word, modulo 2^32.

Nothing in the engine needs two decimated samples per chip. At 20 Msps without a stage a decimated
sample spans 0.51 chip, so the delays of the grid lie just over half a chip apart.

The last three checks keep every phase correction below L, so that one conditional wrap per
correction is enough (see Handoff). Every check is a multiply or a shift and a compare.

Real-time code NCO
------------------

The engine keeps a code NCO at the aided rate R, loaded on the first sample of the first capture
(time ``t0``) with chip c0, fraction 0 and secondary index s0 (0 without ``sec_valid``). It follows
the code NCO rules of Datapath arithmetic: sample n uses (c, f), then ``f = f + R`` and a carry
increments c, c = L becomes 0 and the secondary index increments, wrapping at LS. ``Phi(t)`` is the
phase (c, f, s) used by sample t.

Capture
-------

Every noncoherent step k (0 to K - 1) starts with a capture. The engine takes the sample of every
slot-0 cycle of the slot bus (``valid`` high, ``slot`` 0) with its receiver time. Capture k starts on
the first such sample after the previous step has finished, at time ``t_k`` (``t_0`` = ``t0``). Input
samples are numbered n = 0, 1, ... from ``t_k``. The capture ends before the first sample n_end on
which the real-time NCO has counted ``T * L`` chip increments since ``t_k``, so it holds ``n_end``
input samples and ``N_k = floor(n_end / 2^D)`` decimated samples.

The mixer, the filters and the snapshot writer start every capture from zero state.

Mixer
~~~~~

The mixer phase ``theta`` is 32 bits, 0 at n = 0 and advanced by ``W_mix`` after every sample.
Sample n, with 4-bit components ``(xi, xq)``, is wiped with the index ``theta[31:28]`` and the table
and products of the carrier wipeoff in Datapath arithmetic:

* ``ui = xi * C + xq * S``
* ``uq = xq * C - xi * S``

Both lie within -32 to 32.

The mixer phase runs on across code epochs. The subcarrier of the signal restarts with every code
period, because its phase is the code phase within the period times the ratio (Subcarrier phase in
Datapath arithmetic). A code period holds 1.5 L subcarrier cycles, so with an odd L the sideband
steps by half a cycle at every epoch, and a coherent sum that spans an epoch partly cancels.
Software must therefore search only codes of even length. The engine does not check this rule.

Halfband stages
~~~~~~~~~~~~~~~

A stage filters each component with the coefficients ``(-1, 0, 9, 16, 9, 0, -1)`` and keeps every
second output. With stage input ``u[n]``, where ``u[n] = 0`` for n < 0, stage output m is

* ``y = -u[2m+1] + 9 u[2m-1] + 16 u[2m-2] + 9 u[2m-3] - u[2m-5]``
* ``v[m] = (y + 16) >>> 5``

A first stage gives values within -36 to 36 and a second within -41 to 41. The second stage takes
the first stage outputs as its input sequence. Decimated sample m stands for input sample
``2^D * m - G``, which is why the group delay G enters the handoff.

Requantization
~~~~~~~~~~~~~~

Each component v of a decimated sample becomes a sign bit ``v < 0`` and a magnitude bit
``|v| >= 8``. The 2-bit code stands for the value ``(1 - 2 sign) * (1 + 2 magnitude)``, so one of
-3, -1, 1 and 3.

Snapshot
~~~~~~~~

The snapshot holds 163,840 decimated samples of 4 bits in 2560 words of 256 bits, kept in ten
256 x 256 RAMs. Decimated sample m goes into word ``m >> 6``, RAM ``(m >> 6) >> 8``, row
``(m >> 6) mod 256``, bits ``4 p + 3`` to ``4 p`` with ``p = m mod 64``.

.. list-table::
   :header-rows: 1

   * - bit
     - content
   * - 0
     - I sign
   * - 1
     - I magnitude
   * - 2
     - Q sign
   * - 3
     - Q magnitude

The correlator reads the values ``xi`` and ``xq`` (each -3, -1, 1 or 3) from this layout.

Search passes
-------------

After capture k the engine makes one pass for every bin and code block, bins in the outer loop:
for b = 0 to B - 1, for j = 0 to J - 1. Each pass replays the N_k samples of the snapshot at one
sample per cycle.

Replay code NCO
~~~~~~~~~~~~~~~

The pass starts its code NCO at

* ``P0 = Phi(t_k) (+) dR_b * (t_k - t0) (+) j * 256 * Rd_b``

where ``(+)`` adds a signed value in chips times 2^32 to a phase (c, f, s): the low 32 bits go into
f, the carry and the upper bits into c, and then one conditional wrap follows. A c of L or more loses
L and increments s, a negative c gains L and decrements s (s wrapping at LS both ways). The corrections
are applied left to right, each with its own wrap. ``t_k - t0`` is below 2^27 (see Handoff).

Replay step i (0 to N_k + 254) takes the phase ``P(i) = P0 + i * Rd_b`` under the code NCO rules
(carry, wrap at L, secondary increment) and forms the replica chip

* ``r(i) = (1 - 2 p[c]) * (sec_valid ? (1 - 2 q[s]) : 1)``

where p is the pilot primary code and q its secondary code, bit values as loaded by software.

Wipeoff and correlators
~~~~~~~~~~~~~~~~~~~~~~~

The bin phase ``phi`` is 0 at m = 0 and advances by ``W_b`` after every decimated sample. Sample m
is wiped with the index ``phi[31:28]``:

* ``wi = xi * C + xq * S``
* ``wq = xq * C - xi * S``

Both lie within -12 to 12. Correlator n (0 to 255) forms the coherent sums

* ``I_n = sum over m = 0 to N_k - 1 of wi(m) * r(m + n)``
* ``Q_n = sum over m = 0 to N_k - 1 of wq(m) * r(m + n)``

which fit 22 bits signed. The correlator of delay n therefore tests the hypothesis that the code
phase at decimated sample 0 is ``P0 + n * Rd_b``. The delay of a cell is ``delta = 256 j + n``
(0 to 1023).

In hardware the replica chips run through a 256-stage delay line, one decimated sample per stage,
so the line is filled with 255 chips before sample 0 is correlated.

Noncoherent grid
----------------

The squared magnitude of a correlator is scaled by the bit length of N_k:

* ``S_k = floor(log2(N_k)) + 1``
* ``e = (I_n^2 + Q_n^2) >> S_k`` (43-bit sum)

The grid holds 65,536 unsigned 16-bit cells, one per bin and delay, in sixteen 256 x 256 RAMs. Cell
(b, delta) with ``delta = 256 j + n`` sits in RAM ``n >> 4``, row ``4 b + j``, bits ``16 (n mod 16)
+ 15`` to ``16 (n mod 16)``. Step 0 writes ``min(e, 65535)``, and every later step writes
``min(cell + e, 65535)``. Cells outside the searched bins and blocks are never read.

The correlators are not double buffered, so each pass waits while its 256 sums drain into the grid.

Peak and detection
------------------

In the final step the updated cells go, in pass order and delay order within a pass, through a
tracker that keeps the 16 largest cells with their delay and bin, sorted by value. A new cell is
placed behind every kept cell of equal or greater value, so among equal cells the earliest wins.

* The peak P is the first kept cell, at delay ``delta_p`` and bin ``b_p``.
* The second peak P2 is the value of the first kept cell, in sorted order, that lies outside the
  exclusion zone of the peak, that is ``|delta - delta_p| > 2`` or ``|b - b_p| > 1``. The zone holds
  at most 15 cells and the grid at least 256, so the 16 kept cells always contain it.
* The search detects the signal when ``P * 16 >= Q * P2``.

Handoff
-------

With a detection the engine picks a handoff sample ``T_h``, the first slot-0 sample after the
detection decision, and reports the phase that holds on ``time_at = T_h + 256``. The lead of 256
samples (at least 768 cycles) covers the start lead of 64 samples and the evaluation in control. For
the peak bin b and delay delta the phase is

* ``(c, f) = Phi(T_h) (+) R * 256 (+) delta * Rd_b (+) G * R_b (+) dR_b * (time_at - t0)``

with the same conditional wrap at L after each correction, the secondary index being dropped. The
result carries ``carr_freq = (F + d_b) mod 2^32`` and ``code_rate = R_b``.

The corrections stay below L because of the range checks. The bin term needs ``time_at - t0`` below
2^27 samples, which holds at every sample rate. The passes of the longest search (eight steps of
256 passes of at most 164,400 cycles each) take 3.37 x 10^8 cycles, which is at most 1.13 x 10^8
samples because samples are at least three cycles apart. A capture holds at most 163,839 x 2^D input
samples, so the eight captures add at most 5.3 x 10^6 samples. With the waits for a sample and the
lead of 256 the total stays below 1.2 x 10^8 samples.

Without a detection every handoff field (``code_chip``, ``code_frac``, ``carr_freq``, ``code_rate``
and ``time_at``) is 0. The peak, second peak, delay and bin are reported in both cases.

A time load while a search runs moves the receiver time between ``t0`` and ``time_at``, and
between the capture times ``t_k``, so the elapsed times above mix two time bases and the handoff
phase can be wrong. The engine does not see the load and finishes the search as usual. Control
fails the acquire with reason 7 instead, arms nothing and still sends the acquisition record, whose
``time_at`` and handoff phase are then not meaningful. The load counts when its ``CTRL`` write is
accepted from the cycle in which control hands the request to the engine up to the cycle before
control takes the result (interface specification, Commands). A load written earlier has reached
the sample stream before the first capture, because the range checks and code reads that open a
search take longer than a sample takes from the intake to the engine.

Result
------

.. list-table::
   :header-rows: 1

   * - field
     - detected
     - not detected
     - range error
   * - ``detected``, ``range_err``
     - 1, 0
     - 0, 0
     - 0, 1
   * - ``code_chip``, ``code_frac``, ``time_at``
     - handoff phase and sample
     - 0
     - 0
   * - ``carr_freq``, ``code_rate``
     - peak bin
     - 0
     - 0
   * - ``peak``, ``second``, ``peak_delay``, ``peak_bin``
     - P, P2, delta_p, b_p
     - P, P2, delta_p, b_p
     - 0

Control sends every result that answers an acquire in flight as an acquisition record of six
words, channel in the header.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - w1
     - [63:0]
     - ``time_at``
   * - w2
     - [13:0], [63:32]
     - handoff chip, chip fraction
   * - w3
     - [31:0], [63:32]
     - carrier frequency, code rate
   * - w4
     - [15:0], [31:16], [41:32], [53:48], [56], [57]
     - peak, second peak, delay, bin, detected, range error
   * - w5
     - [7:0]
     - tag

Queue, code reads and cancel
----------------------------

Requests wait in arrival order, at most one live request per channel, so 24 entries cannot
overflow. A search starts when the engine is idle, its result register is empty and no cancel is
pending or offered. ``busy`` is high from the start of a search until its result is written.

A search first reads the pilot primary code, words 0 to ``(L - 1) >> 6``, and with ``sec_valid`` the
pilot secondary words 0 to ``(LS - 1) >> 6``, into local storage. At most four reads are
outstanding. The first capture starts after the last response, so the code port is idle for the rest
of the search.

A cancel (chan, tag) is accepted whenever ``cancel_ready`` is high, which it is except during the
handling of an earlier cancel and in the cycle in which a search is started.

* A queued request of that channel and tag is dropped and never answered.
* A running search of that channel and tag stops, issues no further code read and writes no result.
* Otherwise nothing changes.

In each case ``ack_valid`` is high for one cycle with ``ack_chan``, after every outstanding code read
has been answered. With a code port that answers within 8 cycles, as the replica unit does, the ack
comes at most 16 cycles after the cancel was accepted. A result already presented on ``res`` stays
until it is taken, and control discards it by its tag.

Search length for aided acquisition
-----------------------------------

The release scenario of aided acquisition searches at 42 dB-Hz with the window a user sets when the
position and clock are roughly known: 1,024 delays of one decimated sample (0.34 chip) at 120 Msps
through both halfband stages, 8 bins of 125 Hz and the ratio test at 1.5 (``ST_ACQ_TEST`` = 0x18).
A user takes the longest coherent length that the snapshot holds and the bins allow, 4 ms, and then
the fewest noncoherent steps that reach at least 95 % detection with at most 1 % false detection.

We measured these rates on the bit-exact acquisition model with ``make model-acq-curve``. Every
trial draws the signal's Doppler and code phase, the truth's place in the window (delay at least 64
from its edges, Doppler error across the 8 bins) and the first capture sample within the spread that
the engine shows. Each step count then searches the same captures. A detection with the signal
counts only when the handoff phase is within half a chip of the truth. Without the signal the
search is for a code that is not in it, and any detection is false.

.. list-table::
   :header-rows: 1

   * - steps of 4 ms
     - detected
     - false detections
     - trials of each kind
   * - 3
     - 44 (73.3 %)
     - 0
     - 60
   * - 4
     - 52 (86.7 %)
     - 0
     - 60
   * - 5
     - 59 (98.3 %)
     - 0
     - 60
   * - 6
     - 60 (100 %)
     - 0
     - 60

The table comes from ``make model-acq-curve ACQ_CURVE_TRIALS=60 MODEL_JOBS=3``. Four steps miss the
detection goal by far, and five are the setting of the release scenario. The run of 1,000 trials of
each kind at five steps (``make model-acq-curve ACQ_CURVE_STEPS=5``) had not finished when this was
written. After about 900 pairs it counted 876 detections (97.3 %) and 1 false detection (0.1 %).

Verification hooks
------------------

The capture times are a scheduling choice and are not part of the result. For the bit-exact model
the engine shows them on two ports of the bound checker: ``capture_start`` is high for one cycle on
the first sample of every capture, and ``capture_time`` then holds ``t_k``.
