Interference mitigation theory and targets
==========================================

The front end removes two kinds of interference from the E5 band before a receiver correlates the
samples. Narrowband interference (CW and slowly drifting tones) is taken out by a cascade of
adaptive notch filters, and pulsed interference (DME and TACAN) by blanking the samples around each
pulse. The notches come first, because a strong tone ahead of the blanker would raise its noise
floor above any pulse of similar power. The word lengths and every step are in the note
Interference mitigation arithmetic. This note gives the reasons for the structure and the default
settings, and the targets with the figures measured on the design.

Notch stage
-----------

Each stage is a complex filter with one zero z0 and one pole rho z0, with rho = 1 - 2^-r:

    H(z) = (1 - z0 z^-1) / (1 - rho z0 z^-1)

With z0 on the unit circle at the tone's frequency the zero removes the tone, and the pole just
inside it restores the response a little away from it. The two-sided 3 dB width of the notch is
about 2^-r fs / pi, which is 600 kHz at r = 6 and 120 Msps. The filter state x1 grows by up to 2^r
at the notch frequency, which is why it carries r guard bits above the input.

The zero follows a normalized stochastic gradient of the output power, z0 <- z0 + mu y conj(x1p) /
2^e, where 2^e is the power-of-two estimate of the stage's input power. The step mu = 2^-s then
does not depend on the input level or on the AGC. From z0 = 0 a tone of any level pulls the zero to
the unit circle in roughly 2^s / 2 samples, so a stage engages after about 16,000 samples at the
default s = 15. Two samples of extra delay in the update leave room for the multiply and rounding
at the full rate and do not change this measurably.

Both the notch depth and the adaptation noise grow with r. The zero is held at |z0|^2 below 1 -
2^-12, so the depth at the tone is about 2^-13 / 2^-r, which is 42 dB at r = 6. A tone's residual
correlates with the code like any other narrowband signal, and near the carrier it raises the noise
density by about J_res x fs / (N x Rc) relative to the thermal noise N, so for a 30 dB tone in the
main lobe the residual matters at this depth. A pole closer to the circle (r above 6) narrows the
notch, but the jitter of the adapting zero, scaled by the 2^r growth of x1, then costs more than the
narrower notch saves. The default therefore keeps r = 6. A single notch in the main lobe removes about 600 kHz of the 10.23 MHz
spectrum, 0.25 dB of signal.

A stage engages when |z0|^2 has stayed at or above ``ON_THR`` (0.75) for ``ENG_COUNT`` samples and
disengages after ``DIS_COUNT`` samples below ``OFF_THR`` (0.5). Noise alone keeps |z0| near zero, so
no stage engages without a tone. Stage k + 1 adapts only while stage k is engaged, so a second
stage works on what the first one leaves. With one strong tone this includes the tone's own
residual, and in our runs the next two stages engage on it and deepen the notch. When pulses of the
tone's power also reach the cascade these later stages engage and disengage repeatedly (see the
targets below).

A sample whose power exceeds 2^``PULSE_SHIFT`` (16) times the stage's power estimate is a pulse.
The stage keeps filtering it but freezes the zero, the power estimate and the engagement counters,
so a DME pulse does not pull the zero. The freeze lasts at most 1,023 samples in a row, after which
the power estimate follows a new input level. A DME pulse is over 16 times the noise power for about
6 us (720 samples), inside this limit. A pulse that stays under 16 times the stage's input power,
such as a DME pulse of the tone's power in the CW and DME case, is not frozen, and the zero then
moves by less than the notch half-width across it.

Pulse blanker
-------------

The blanker's magnitude max(|I|, |Q|) + min(|I|, |Q|) / 2 is within 12 % of the true magnitude. The
noise floor is the mean magnitude over samples outside blanking windows, with a time constant of
2^12 samples (34 us) by default, long against a pulse and short against the AGC. A hit is a sample
whose magnitude is over 5 times the floor (``RATIO`` = 0x50). For Gaussian noise the mean magnitude
is about 1.3 sigma a part, so the threshold lies about 6.5 sigma out. Even where the magnitude reads
12 % high, noise alone gives a hit less than once in 10^7 samples, and the clean stream loses nothing
measurable to blanking.

A DME pulse at 30 dB above the noise stays over this threshold for about +-3 us around its peak.
Every sample within ``PRE`` samples before a hit and ``POST`` samples after it is blanked (112 each,
0.93 us), so the pulse's tails are covered down to a few times the noise. The look-ahead delay line
of ``LOOKAHEAD`` samples gives the pre-window. With 3,600 pairs/s the windows cover 5 to 10 % of the
samples, which costs 0.2 to 0.45 dB of C/N0.

The duty limit stops blanking once ``DUTY_MAX`` samples of a window of 2^``DUTY_SHIFT`` have been
blanked (25 % by default). This keeps a strong continuous interferer, which the notches are for,
from blanking the whole stream.

Output
------

A removed 30 dB tone leaves the rest of the signal about 30 dB lower in the ADC's range, about one
LSB rms a part with an AGC on total power. The output gain (``GAIN_MANT`` and ``GAIN_SHIFT``, steps
under 1 dB) lets software restore the level for a receiver that requantizes the samples, using the
windowed input and output power.

Targets
-------

The targets are measured with the front end alone at 120 Msps. The generator adds a BPSK code of
10.23 Mchip/s (10,230 chips, 1 ms) at 45 dB-Hz to complex Gaussian noise and the interference of
each case, and an 8-bit ADC quantizes the sum behind an AGC that holds the total input power at
1,600 LSB^2 (28 LSB rms a part on noise alone). The C/N0 is measured by correlating with the known
code at the known delay and Doppler over 1 ms blocks. The signal power is the mean squared prompt
sum less the noise power, which comes from sums at eight code offsets far from the peak. Each loss
is against the same seed without interference, correlated at the ADC output without the front end.

The figures below are measured by ``make accept-ifm-full`` (100 ms after 5 ms of convergence a
seed), on the design and on the floating-point model from the same samples, with the output gain set
by the harness as the verification note describes. Each case ran on the seeds the last column gives.

.. list-table::
   :header-rows: 1
   :widths: 22 24 24 14 16

   * - case
     - target
     - design, mean of the seeds (range)
     - floating-point model
     - seeds
   * - no interference, default settings
     - loss at most 0.2 dB, no stage engages, blanked fraction at most 10^-4
     - 0.00 dB on every seed, no stage engaged, nothing blanked
     - 0.00 dB
     - 8
   * - one CW at J/N 30 dB
     - engaged within 20,000 samples, loss at most 1 dB
     - engaged after 14,071 to 16,653 samples, loss 0.93 dB (0.33 to 2.96)
     - 0.88 dB
     - 8
   * - two CWs at 25 dB, one drifting 10 kHz/ms
     - loss at most 1.5 dB
     - 0.66 dB (0.31 to 1.60)
     - 0.59 dB
     - 4
   * - DME pairs, 3,600 pairs/s, 30 dB
     - loss at most 1 dB
     - 0.34 dB (0.27 to 0.42), blanked fraction 5.7 %
     - 0.34 dB
     - 4
   * - CW and DME together
     - loss at most 1.5 dB
     - 1.16 dB (0.78 to 2.12), blanked fraction 5.4 %
     - 1.14 dB
     - 4
   * - every case
     - design within 0.5 dB of the floating-point model
     - largest difference 0.14 dB in one run
     -
     - 28
   * - full rate
     - one sample every three cycles, fixed latency, bit-exact to the fixed-point model
     - every output sample and every ``SNAP_BLANKED`` of the 28 runs equal to the bit-exact model
       at one sample every three cycles (the cycle timing is checked by ``test-ifm-top-stream``)
     -
     - 28

The loss of one CW depends on where the tone falls. A tone close to the carrier (1.5 MHz away on
seed 4) costs 2.9 dB, because the residual of a 42 dB notch still lies in the main lobe of the
code, and tones elsewhere cost 0.3 to 1.4 dB. The other cases show the same spread (two CWs 1.6 dB
on seed 2, CW and DME 2.1 dB on seed 3). The mean over the seeds meets each loss target, and the
design stays within 0.15 dB of the floating-point model in every run.

One check fails at release length, so ``accept-ifm-full`` fails. In the CW and DME case the stages
behind the first engage and disengage on the tone's residual, 3 to 6 times in 105 ms on every seed
run, so the engage interrupts do not match the engaged stages at the end. We also saw, in an earlier
run of the floating-point model alone on DME seed 5 (not among the design's runs above), stage 0
engage once on pulses without a tone, 8.7 M samples in.
