Loop processor arithmetic
=========================

The loop processor (``lao_trk``) turns every dump into exactly one loop update for the NCO unit and
into the reports and symbols seen by control. It holds a loop queue of 32 dumps, so a burst of one
dump from each of the 24 channels is taken in arrival order with margin to spare. Dumps are
processed one at a time by a sequenced datapath with pipelined CORDICs, one pipelined multiplier
and adders, and the state of each channel is kept in a loop state RAM.

We give every step to the bit, so that a reference model with no cycle timing can reproduce every
update and report. All arithmetic is two's complement and every product is exact. ``>>>`` is an
arithmetic right shift (rounding towards minus infinity) and ``>>`` a logical one. ``clamp(x, lo,
hi)`` limits x to the range, and ``sat40(x)`` is ``clamp(x, -2^39, 2^39 - 1)``. Angles are signed
16-bit numbers of cycles times 2^16, and ``wrap16(a)`` takes a mod 2^16 into -2^15 to 2^15 - 1.

Loop settings
-------------

The loop settings of a channel are committed with its command and read by the loop processor with
every dump. Besides ``LOOP0`` to ``LOOP7`` they contain the mode, ``N_EXT``, ``SYNC_EN``,
``DATA_EN``, the secondary-phase-supplied flag, ``OFF_FB``, ``OFF_SB``, ``SC_RATIO`` and the four
secondary lengths LS[k]. A retune or mode change sets the flag only while the channel's secondary
wipe is on (``STATE`` [16]), so a channel still waiting for its secondary sync keeps searching in the
new generation.

.. list-table:: Loop registers
   :header-rows: 1

   * - register
     - bits
     - field
     - meaning
     - reset
   * - ``LOOP0``
     - [15:0]
     - ``K1``
     - PLL proportional gain, unsigned, 2^-16
     - 2005
   * - ``LOOP0``
     - [31:16]
     - ``K2``
     - PLL first integrator gain, unsigned, 2^-24
     - 2999
   * - ``LOOP1``
     - [15:0]
     - ``K3``
     - PLL second integrator gain, unsigned, 2^-32 (0 for a second-order PLL)
     - 8896
   * - ``LOOP1``
     - [31:16]
     - ``F1``
     - FLL gain, unsigned, 2^-16
     - 2048
   * - ``LOOP2``
     - [15:0]
     - ``C1``
     - DLL proportional gain, unsigned, 2^-16
     - 1298
   * - ``LOOP2``
     - [31:16]
     - ``C2``
     - DLL integrator gain, unsigned, 2^-24 (0 for a first-order DLL)
     - 0
   * - ``LOOP3``
     - [15:0]
     - ``AID``
     - carrier aiding, code chips per carrier cycle, unsigned, 2^-22
     - 36003
   * - ``LOOP3``
     - [19:16]
     - ``WL``
     - log2 of the lock window in updates, values above 8 act as 8
     - 5
   * - ``LOOP3``
     - [31:24]
     - ``SYNC_TH``
     - agreements needed for secondary sync
     - 80
   * - ``LOOP4``
     - [15:0]
     - ``PTH``
     - phase lock threshold, largest L2(a_sum) - L2(i_sum), unsigned 8.8
     - 440
   * - ``LOOP4``
     - [31:16]
     - ``FTH``
     - frequency lock threshold, mean abs(f), 2^-16 cycle per update
     - 2048
   * - ``LOOP5``
     - [15:0]
     - ``CTH``
     - code lock threshold, mean abs(d), 2^-16 chip
     - 22938
   * - ``LOOP5``
     - [31:16]
     - ``SPTH``
     - side-peak threshold, mean abs(m), 2^-16 chip
     - 9216
   * - ``LOOP6``, ``LOOP7``
     - [31:0]
     -
     - reserved, read as written and ignored
     - 0

As words, the reset values of ``LOOP0`` to ``LOOP5`` are 0x0BB7_07D5, 0x0800_22C0, 0x0000_0512,
0x5005_8CA3, 0x0800_01B8 and 0x2400_599A.

The reset values give a 10 Hz third-order PLL (a3 = 1.1, b3 = 2.4), an FLL that removes 1/32 of
the measured frequency error per update (about 8 Hz) and a 5 Hz first-order carrier-aided DLL, all
for 1 ms updates. Gains are per update, so for another update interval T they are recomputed by
software as K1 = b3 w0 T, K2 = a3 w0^2 T^2, K3 = w0^3 T^3 and C1 = 4 Bn T / (1 + 2 Bn T). AID is
2^22 / 116.5, the ratio of the E5 carrier to the chip rate. The lock thresholds ask for a mean
in-phase prompt of half the prompt length, a mean frequency error of 1/32 cycle per update and a
mean code error of 0.35 chip (see Lock detectors and C/N0). ``SPTH`` is half the sideband
discriminator output at a 1/3-chip error for the reset ``OFF_SB`` of 64 (see Side-peak monitor).

Channel state
-------------

Each channel keeps the following state in the loop state RAM. Nothing in it is used before a dump
with ``first`` set has reinitialised it.

.. list-table:: Loop state per channel
   :header-rows: 1

   * - name
     - width
     - content
     - reinitialised to
   * - ``w2``
     - 40
     - carrier frequency, 2^-40 cycle per sample
     - dump ``carr_freq`` x 2^8
   * - ``w3``
     - 40
     - carrier frequency rate, 2^-56 cycle per sample per update
     - 0
   * - ``v2``
     - 40
     - code rate integrator, 2^-40 chip per sample
     - 0
   * - ``carr_base``, ``rate_base``
     - 32 each
     - carrier frequency and code rate at reinitialisation
     - dump ``carr_freq``, ``code_rate``
   * - ``last_carr``, ``last_rate``
     - 32 each
     - frequency and rate of the last computed update
     - dump ``carr_freq``, ``code_rate``
   * - ``stage``
     - 1
     - ``sec_wipe`` of the last dump
     - dump ``sec_wipe``
   * - ``prev_valid``, ``phi_prev``, ``mag_prev``
     - 1, 16, 44
     - prompt angle and magnitude of the last computed update
     - 0
   * - ``ext_cnt``, ``ext_count``, ``ext_sum``
     - 8, 27, 9 x 2 x 40
     - extended sum of the nine pilot taps (1 to 3 and 5 to 10) and of their sample counts
     - 0
   * - ``win_cnt``, ``sp_cnt``
     - 9 each
     - updates in the window, joint pilot updates in the window
     - 0
   * - ``a_sum``, ``d_sum``
     - 52 each
     - C/N0 sums
     - 0
   * - ``i_sum``
     - 50
     - in-phase prompt sum, signed
     - 0
   * - ``fe_sum``, ``ce_sum``
     - 32 each
     - lock detector sums
     - 0
   * - ``sp_sum``
     - 32
     - side-peak sum, signed
     - 0
   * - ``sp_run``, ``sp_wins``
     - 36, 5
     - side-peak sum of the confirmation run (signed) and its full windows
     - 0
   * - ``sp_main``
     - 1
     - the side-peak monitor has confirmed the main peak
     - 0
   * - ``plock``, ``clock``, ``locked``
     - 1 each
     - lock flags of the last window
     - 0
   * - ``flock``
     - 1
     - frequency lock flag of the last window, FLL off while set
     - 1
   * - ``missed``
     - 1
     - the last window showed neither phase nor frequency lock
     - 0
   * - ``synced``, ``hist``, ``hist_valid``
     - 1, 128, 128
     - secondary sync search
     - 0
   * - ``sym_open``, ``sym_time``, ``sym_i``, ``sym_q``
     - 1, 64, 40, 40 for each data code
     - symbol sums
     - 0

Reinitialisation happens on every dump with ``first`` set, before the dump is processed, and on no
other condition. The generation is never compared.

Processing a dump
-----------------

A dump is processed in this order:

#. If ``first`` is set, the state is reinitialised.
#. If ``sec_wipe`` differs from ``stage``, ``stage`` takes it, and ``prev_valid``, ``ext_cnt``,
   ``ext_count`` and ``ext_sum`` are cleared.
#. Symbols are summed (see Symbols).
#. In the pilot stage (``sec_wipe`` set) the nine pilot taps and the sample count are added to the
   extended sums and ``ext_cnt`` increments. If ``ext_cnt`` is now below ``N_EXT``, the update is a
   held update and processing ends. Otherwise the sums are the input of the steps below and are
   cleared afterwards. In the Costas stage (``sec_wipe`` clear) the dump itself is the input and
   ``N_EXT`` is not used.
#. Discriminators, the secondary sync search, the filters, the window and the side-peak monitor run
   on the input and give a computed update.

The input count ``n`` is the dump ``count`` in the Costas stage and ``ext_count`` in the pilot
stage. Tap sums are 40-bit (a dump tap sign-extended from 28 bits). A held update carries
``last_carr``, ``last_rate``, no slew, no half cycle and no sync.

Taps and discriminator sources
------------------------------

.. list-table:: Taps used by the loops
   :header-rows: 1

   * - stage and mode
     - prompt P
     - early and late magnitudes E, L
     - half spacing h
   * - Costas, joint or E5a
     - 6 (E5a pilot)
     - joint: M(5) + M(8), M(7) + M(10); E5a: M(5), M(7)
     - ``OFF_SB``
   * - Costas, E5b
     - 9 (E5b pilot)
     - M(8), M(10)
     - ``OFF_SB``
   * - pilot, joint
     - 2 (full band)
     - M(1), M(3)
     - ``OFF_FB``
   * - pilot, E5a
     - 6
     - M(5), M(7)
     - ``OFF_SB``
   * - pilot, E5b
     - 9
     - M(8), M(10)
     - ``OFF_SB``

M(t) is the CORDIC magnitude of tap t. In the joint pilot stage the side-peak monitor also forms
the sideband magnitudes M(5) + M(8) and M(7) + M(10) with ``OFF_SB``.

CORDIC
------

The circular vectoring CORDIC takes a vector (x, y) of 40-bit tap sums (x the I sum, y the Q sum)
and works on 44-bit signed x and y, which cannot overflow, and a 16-bit angle z.

* If x < 0 the vector is turned by half a cycle: x = -x, y = -y, z = -2^15. Otherwise z = 0.
* For i = 0 to 13, with x, y taken before the step: if y >= 0 then x = x + (y >>> i),
  y = y - (x >>> i), z = z + A[i]; otherwise x = x - (y >>> i), y = y + (x >>> i), z = z - A[i].
  z wraps at 16 bits.
* The angle is ``phi = z`` and the magnitude is ``M = x`` (about 1.647 times the vector length;
  the gain cancels wherever M is used).

.. list-table:: CORDIC angles, 2^-16 cycle
   :header-rows: 1

   * - i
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
   * - A[i]
     - 8192
     - 4836
     - 2555
     - 1297
     - 651
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5
     - 3
     - 1

Division uses a second pipelined CORDIC in linear vectoring mode, with one restoring quotient bit
per stage. For a signed y with abs(y) < 2^41 and an unsigned x below 2^27 it gives

* ``DIV(y, x) = sign(y) x min(floor(abs(y) / x), 2^28 - 1)``, and 2^28 - 1 with the sign of y when
  x = 0.

Discriminators
--------------

``fold(a)`` brings an angle into the Costas range: a - 2^15 if a >= 2^14, a + 2^15 if a < -2^14,
otherwise a.

* Phase error: ``e = fold(phi)`` in the Costas stage and ``e = phi`` in the pilot stage, with phi
  the CORDIC angle of P.
* Frequency error: ``dd = wrap16(phi - phi_prev)`` and ``f = fold(dd)`` when ``prev_valid`` is set,
  otherwise f = 0.
* Code error, from magnitudes E and L and half spacing h: ``S = E + L``; if S = 0 then q = 0,
  otherwise ``sh = max(0, bitlen(S) - 24)``, ``E' = E >> sh``, ``L' = L >> sh`` and
  ``q = DIV((E' - L') x 2^16, E' + L')``. Then ``d = (q x (256 - h)) >>> 8`` in 2^-16 chip.
  ``bitlen(S)`` is the position of the highest set bit plus one.

A positive d means the replica is late and its code phase must advance. For a triangular
correlation d equals the code error in chips.

The errors are spread over the input count to give per-sample rates:

* ``e_n = DIV(e x 2^24, n)``, ``f_n = DIV(f x 2^24, n)`` in 2^-40 cycle per sample
* ``d_n = DIV(d x 2^24, n)`` in 2^-40 chip per sample

Filters
-------

The FLL is on while ``flock`` is clear. It is off after reinitialisation and comes on after a
window that shows neither phase nor frequency lock with a C/N0 estimate of at least 40 dB-Hz, or
after two such windows in a row at any estimate. It pulls in until a window shows either lock (see
Lock detectors and C/N0). The carrier filter is

* ``w3 = sat40(w3 + ((K3 x e_n) >>> 16))``
* ``w2 = sat40(w2 + (w3 >>> 16) + ((K2 x e_n) >>> 24) + fll)`` where ``fll = (F1 x f_n) >>> 16``
  while the FLL is on and 0 otherwise, and w3 is the new value
* ``carr = clamp((sat40(w2 + ((K1 x e_n) >>> 16)) + 128) >>> 8, -2^31, 2^31 - 1)``

The DLL is aided by the change of carrier frequency since reinitialisation:

* ``v2 = sat40(v2 + ((C2 x d_n) >>> 24))``
* ``dc = clamp(carr - carr_base, -2^31, 2^31 - 1)`` and ``aid = (dc x AID) >>> 14``
* ``rate = clamp((rate_base x 2^8 + aid + v2 + ((C1 x d_n) >>> 16) + 128) >>> 8, 0, 2^32 - 1)``

A computed update carries ``carr`` and ``rate``, which also become ``last_carr`` and ``last_rate``.
Afterwards ``phi_prev = phi``, ``mag_prev`` = M of P and ``prev_valid = 1``.

Lock detectors and C/N0
-----------------------

Every computed update adds to the window, with M_P the magnitude of P and I_P, Q_P its tap sums:

* ``a_sum += M_P``, and ``d_sum += abs(M_P - mag_prev)`` when ``prev_valid`` was set before this
  update
* ``i_sum += I_P`` in the pilot stage and ``i_sum += abs(I_P) - abs(Q_P)`` in the Costas stage
* ``fe_sum += abs(f)``, ``ce_sum += abs(d)``
* ``win_cnt += 1``

When ``win_cnt`` reaches W = 2^WL the window closes:

* The C/N0 estimate is computed and reported (below).
* The side-peak monitor decides (see Side-peak monitor).
* ``plock`` is set when ``i_sum > 0`` and ``L2(a_sum) - L2(i_sum) <= PTH``, and always when
  ``PTH`` is 0xFFFF.
* With ``fok = (fe_sum >> WL) <= FTH`` and ``strong = cn0 >= 0x2800`` (40 dB-Hz),
  ``flock = plock or fok or (not missed and not strong)``, and then
  ``missed = not plock and not fok``.
* ``clock = (ce_sum >> WL) <= CTH``.
* Lock is ``plock and clock`` in a window in which the side-peak monitor made no correction, and
  it can only be taken with the main peak confirmed: ``locked`` was set, or the window had no
  joint pilot-stage update (``sp_cnt = 0``), or ``sp_main`` is set after the monitor's decision. If
  lock is set and ``locked`` was clear, a lock report is sent; if lock is clear and ``locked`` was
  set, a loss report is sent. ``locked`` takes the lock value.
* Every window sum and count is cleared.

The phase detector is a narrowband one. With the carrier locked the prompt stays on the I axis, so
its in-phase sum grows with the magnitude sum, while on noise alone, or with the carrier slipping,
the in-phase sum averages to zero. The Costas stage compares abs(I) with abs(Q) instead because the
secondary chips still flip the sign. The ratio of the two sums is compared in the log domain, so
the test needs no multiplier, and M_P carries the CORDIC gain of 1.6468. ``PTH`` = 440 therefore
asks for a mean in-phase prompt of at least 0.5 of the mean prompt length, where a locked joint
pilot channel at 35 dB-Hz gives about 0.8 and noise alone 0 with a standard deviation of about
0.14 over 32 updates. A window in which the side-peak monitor fires never shows lock. A joint
pilot channel also needs the monitor to confirm the main peak first, because below 40 dB-Hz a
single window often misses the side peak (see Side-peak monitor). Once lock is set it is kept
without the confirmation, so a C/N0 estimate that wanders across 40 dB-Hz never causes a loss. A
window with no joint pilot-stage update needs no confirmation, because the code then follows a
sideband discriminator, which has no side peak.

Frequency lock follows phase lock. The mean abs(f) test alone is never met below about 40 dB-Hz,
and an FLL that runs at 35 dB-Hz moves the carrier enough to break phase lock, even at a quarter of
the former gain and even after it has been switched off again. The FLL therefore starts off and
stays off while the PLL reaches phase lock on its own, and comes on only after two windows in a
row without phase or frequency lock. A start with a large frequency error on a strong signal must
not wait that long, so a window without lock whose C/N0 estimate is 40 dB-Hz or more starts the
FLL at once. The estimate works on the prompt magnitude, which a frequency error does not rotate, so
it still sees a strong signal that starts well off the carrier as long as the error is small
against the update rate, and at 35 dB-Hz over 32 updates it stays below the threshold. The reset ``F1`` is 2048, an FLL of about 8 Hz that removes
1/32 of the frequency error per update.

With the reset settings a joint pilot channel that starts on the code phase and Doppler of the
signal must report lock within 64 updates (two windows) at 45 dB-Hz. At 35 dB-Hz it reports lock at
the end of its first confirmation run, update 1,024 (32 windows), whatever its carrier phase.
``PULL_IN`` must therefore be at least 1,024 for a channel that may start below 40 dB-Hz, and one
more window (1,056) is a sound margin.

The figures below were measured on the fixed-point loop with ``make model-lock``: joint pilot
tracking with the 0.1-chip full-band spacing and the reset settings, 8 seeds per case, started on
the true code phase and Doppler, at 120 Msps except the 35 dB-Hz side-peak case, which runs 20
seeds at 20 Msps to keep its 1,100 dumps per run short. The side-peak cases start one third of a
chip early or late. A false lock is a window that closes with lock set while the code error is above
1/6 chip, or on noise alone. Each row names the cases given to ``LOCK_CASES``. The case that starts
0.4 cycle off the carrier phase at 35 dB-Hz (``phase35``) was not run with the side-peak lock.

.. list-table:: Lock detection with the reset settings
   :header-rows: 1

   * - case (``LOCK_CASES``)
     - dumps per run
     - lock reported
     - losses after lock
     - false lock windows
   * - signal, 45 dB-Hz (``signal45``)
     - 160
     - 8 of 8, at dump 32 (one at dump 64)
     - 0
     - 0 of 34
   * - signal, 35 dB-Hz (``signal35``)
     - 1,100
     - 8 of 8 at dump 1,024
     - 0
     - 0 of 272
   * - noise alone (``noise``)
     - 200
     - 0 of 8
     -
     - 0 of 48
   * - nearest side peak, 45 dB-Hz (``side45``)
     - 100
     - 8 of 8 after the correction, at dump 64 (one at dump 96)
     - 0
     - 0 of 24
   * - nearest side peak, 40 dB-Hz (``side40``)
     - 100
     - 0 of 8: all corrected by dump 96, then waiting for the confirmation run
     - 0
     - 0 of 24
   * - nearest side peak, 35 dB-Hz, 20 Msps (``side35``, ``LOCK_RATE=20e6``)
     - 1,100
     - 0 of 20: 11 corrected by dump 300 and 18 by dump 1,100, none locked within the run, and the
       2 left on the side peak never locked
     - 0
     - 0 of 680

In the 35 dB-Hz side-peak case the monitor's window mean was 0.054 chip with a deviation of 0.063
chip over 248 windows on the side peak, and -0.002 chip with a deviation of 0.046 chip over 432
windows on the main peak, against 0.141 chip for the reset ``SPTH`` and 0.026 chip for the run
threshold. Over a run of 32 windows the main peak therefore stays 3.3 deviations inside the
threshold, while the side peak lies only 2.5 deviations outside it. A run on the side peak can only
end, however, if the monitor makes no correction in 32 windows in a row.

The C/N0 estimate compares the mean prompt magnitude A with the mean change D of the magnitude
from one update to the next. For Gaussian noise of variance s^2 per component, the mean abs
difference is 2 s / sqrt(pi), so C/N0 = 2 A^2 / (pi D^2 T), with T the update length in seconds
(chips in the update over 10.23 Mchip/s). With L2 as below,

* ``x = 2 (L2(a_sum) - L2(d_sum)) + 5795 - L2(n) - L2(code_rate) + 8192``, where n and
  ``code_rate`` are those of the dump that closes the window
* ``cn0 = clamp((x x 49321) >>> 14, 0, 65535)`` in dB-Hz, unsigned 8.8

5795 is 256 (log2(2 / pi) + log2(10.23 x 10^6)) and 49321 is 10 log10(2) x 2^14, both rounded.
``L2(v)`` is a base-2 logarithm in unsigned 8.8: for v = 0 it is 0; otherwise with k the position of
the highest set bit, ``m = (v >> (k - 8)) & 255`` for k >= 8 and ``(v << (8 - k)) & 255`` for k < 8,
and ``L2(v) = 256 k + m + C[m >> 4]``.

.. list-table:: Logarithm correction
   :header-rows: 1

   * - j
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
   * - C[j]
     - 3
     - 9
     - 14
     - 17
     - 20
     - 21
     - 22
     - 22
     - 21
     - 20
     - 18
     - 16
     - 13
     - 10
     - 6
     - 2

Secondary sync
--------------

The search runs on Costas-stage dumps while ``SYNC_EN`` is set, no secondary phase was supplied and
``synced`` is clear. It uses the pilot of the prompt sideband, code p = 1 (E5a-Q) in joint and E5a
mode and p = 3 (E5b-Q) in E5b mode, whose length is LS = LS[p] and whose chips c[0] to c[LS - 1] are
read from the replica unit. A sign change between consecutive one-epoch prompts shows a secondary
chip transition, whatever the carrier phase.

* When ``prev_valid`` is set before this update, the transition bit is
  ``b = 1`` if ``dd >= 2^14`` or ``dd < -2^14``, and 0 otherwise (dd as in Discriminators). With s
  the dump's secondary index of code p, ``hist[s] = b`` and ``hist_valid[s] = 1``.
* When ``hist_valid`` is set at every index below LS, the hypotheses ``delta = 0`` to ``LS - 1``
  are scored. With ``t[i] = c[i] xor c[(i - 1) mod LS]``, the score of delta is the number of s
  below LS with ``hist[s] == t[(s + delta) mod LS]``.
* The best hypothesis is the lowest delta with the highest score. If its score is at least
  ``SYNC_TH`` the channel is in sync: ``synced = 1``, the update carries ``sync = 1`` and
  ``sec_adj[k] = delta mod LS[k]`` for all four codes, and a sync report is sent with value delta.
  Otherwise the next dump overwrites one history bit and the search repeats.

The data secondary indices follow from the pilot because the four secondary codes start together.

Side-peak monitor
-----------------

The monitor runs on joint pilot-stage updates. For each such update, with ``d_sb`` the code error
from the sideband magnitudes M(5) + M(8) and M(7) + M(10) with h = ``OFF_SB``, and d the full-band
code error, ``sp_sum += d_sb - d`` and ``sp_cnt += 1``.

When a window closes with ``sp_cnt = W``, the mean is ``m = sp_sum >>> WL``. If ``abs(m) >= SPTH``
a correction is made:

* ``k = (abs(m) x SC_RATIO + 2^26) >> 27``, and k = 1 if that is 0
* ``hp = DIV(2^35, SC_RATIO)``, half a subcarrier period in 2^-24 chip
* the update carries ``slew = sign(m) x min(k x hp, 2^24)`` and ``half_cycle = k mod 2``, and a
  side-peak report is sent with value sign(m) x k

On the nearest side peak the full-band loop holds d near 0 while the sideband error is the sideband
discriminator response at 1/3 chip, whose magnitude is 1.5 h (1 - h) chips for a half spacing h
below 1/3 chip. ``SPTH`` must therefore be set from the committed ``OFF_SB`` (half that response is
a sound choice). Plain rounding of m to half periods would miss a narrow spacing, which is why k is
at least 1.

After its decision the monitor confirms the main peak, which lock needs (see Lock detectors and
C/N0). With ``strong`` the window's C/N0 estimate of at least 40 dB-Hz:

* After a correction, ``sp_main``, ``sp_run`` and ``sp_wins`` are cleared.
* Otherwise, when ``sp_cnt`` is below W, ``sp_run`` and ``sp_wins`` are cleared.
* Otherwise, when ``strong``, ``sp_main`` is set and ``sp_run`` and ``sp_wins`` are cleared.
* Otherwise, when ``sp_wins`` is 31, the run ends: ``sp_main`` is set if
  ``abs(sp_run + sp_sum) < 3 x SPTH x 2^(WL + 1)`` and cleared if not, and ``sp_run`` and
  ``sp_wins`` are cleared.
* Otherwise ``sp_run += sp_sum`` and ``sp_wins += 1``.

A run is 32 full windows, whose mean difference must stay below 3/16 of ``SPTH``. Below 40 dB-Hz the
noise of the sideband magnitudes shrinks the monitor's response on the side peak far below its value
on a strong signal, so one window misses most side peaks at 35 dB-Hz and a channel held on one
would show lock. Over a run the noise averages down until the side peak and the main peak fall on
either side of the run threshold (see the figures below). A strong window decides on its own,
because there the window's correction test is already reliable.

Symbols
-------

Symbols are summed when the build has data taps, ``DATA_EN`` is set and the dump has ``sec_wipe``
set. For each data code j (0 for E5a-I on tap 11 with secondary index 0, 1 for E5b-I on tap 12 with
index 2):

* A dump whose secondary index of the code is 0 starts a symbol. If ``sym_open`` is set, the symbol
  in progress is sent first with its ``sym_time`` and sums. Then ``sym_time`` takes the dump time,
  the sums take the tap and ``sym_open = 1``.
* Any other dump adds its tap to the sums when ``sym_open`` is set.

A dump with ``sec_wipe`` clear, or a build or setting without data taps, clears ``sym_open``
without sending. Because every symbol starts on index 0 and dumps never straddle a data symbol, a
data sign change on a secondary-chip boundary never mixes two symbols. A symbol leaves when the next
one starts, and E5a-I goes before E5b-I when both leave on one dump.

Reports and updates
-------------------

Every dump gives exactly one update carrying its channel and generation. Reports carry the dump's
channel, generation and time and leave in this order: sync, side peak, lock or loss, C/N0.

.. list-table:: Report values
   :header-rows: 1

   * - kind
     - value
   * - lock, loss
     - [0] ``plock``, [1] ``flock``, [2] ``clock`` of the closing window, [3] side-peak correction in
       that window
   * - sync
     - [6:0] delta
   * - side peak
     - signed multiple k of half a subcarrier period
   * - C/N0
     - [15:0] estimate, dB-Hz, unsigned 8.8

Timing
------

The update leaves at most 400 cycles after its dump reaches the head of the queue, secondary search
included. A burst of 24 dumps therefore clears in 9,600 cycles, which is less than the shortest dump
of 12,288 cycles.

A dump passes through these steps, each waiting for the results of the one before:

* state and settings read, reinitialisation, symbols and extended sums (4 cycles)
* seven CORDIC vectors, the prompt and six early and late taps (7 issues, 29-cycle pipeline, two
  cycles per micro-rotation)
* discriminator inputs, their sums, the magnitude normalisation and the ratio operands (4 cycles)
* five divisions, e_n, f_n, the two code error ratios and the half period (5 issues, 29-cycle
  pipeline)
* six products, then d_n, then the two DLL products, then the aiding product (four-stage
  multiplier)
* filter sums, each registered before its saturation (8 cycles), and when a window closes five
  logarithms, two products, the side-peak slew and the lock decision
* the secondary search, which reads the code once (2 cycles) and scores one hypothesis per cycle
* state write, update, then the reports and symbols, one per cycle

In the unit testbench the longest time from a dump's arrival (or the previous update, if later) to
its own update was 255 cycles, for a dump that ran a search of a 100-chip code.
