Interference mitigation arithmetic
==================================

This note gives every word length, rounding and saturation of the front end at sample granularity,
so that a model written from it is bit-exact with the RTL. The pipeline timing is in the note
Interference mitigation front end: interface specification. Each unit is written below as one step
per sample, in the order in which the RTL applies it.

Notation
--------

- All words are two's complement unless called unsigned. ``a >> k`` is an arithmetic shift right
  (rounding towards minus infinity), ``a << k`` a shift left.
- ``sat(v, W)`` clamps v to [-2^(W-1), 2^(W-1) - 1] and reports whether it clamped.
- ``rnd(v, k)`` = (v + 2^(k-1)) >> k for k >= 1, round half up.
- ``clamp(v, lo, hi)`` limits a register field to its range; every field is used through it.
- A complex word has a real and an imaginary part of the same width. Products are formed exactly in
  as many bits as they need, and only the stated shifts, roundings and saturations drop bits.
- ``lead(u)`` of an unsigned u is the position of its highest set bit, and 0 for u = 0 or 1.

Stream word
-----------

Between units a sample is a complex word of 16 bits a part with 6 fraction bits (``XW`` = 16,
``XF`` = 6), so one input LSB is 64. The input stage forms x = {in_i << 6, in_q << 6}.

Input stage
-----------

For every sample taken (see the interface specification for overrun, marks and tags):

- ``in_power`` += in_i^2 + in_q^2, over the samples of the current statistics window, unsigned 32
  bits;
- the window position advances, and the last sample of a window carries the window-end tag.

Notch stage
-----------

Widths: filter state ``x1`` 28 bits a part with 6 fraction bits (``AW`` = 28), zero ``z`` 20 bits a
part with 18 fraction bits (``ZW`` = 20, ``ZF`` = 18), power estimate ``pw`` unsigned 28 bits with 8
fraction bits, two updates in flight ``dz1`` and ``dz2`` of 20 bits a part, counters unsigned 16 bits,
pulse run ``run`` unsigned 11 bits.

State of a stage and its reset value: z = 0, x1p = 0 (x1 of the previous sample), dz1 = dz2 = 0, pw = 0,
count = 0, run = 0, engaged = 0, frozen = 0. A reset by command or by the cascade sets the same values,
except that frozen is kept.

Settings used (active configuration, clamped): r = ``POLE_SHIFT``, s = ``STEP_SHIFT``, P =
``PULSE_SHIFT``, ``ON_THR``, ``OFF_THR``, ``ENG_COUNT``, ``DIS_COUNT``, and whether the stage is
enabled (k < ``STAGES``).

Inputs of stage k for one sample: x, the tags, up_engaged and up_reset. For stage 0, up_engaged = 1
and up_reset = 0. For stage k + 1 they are the outputs of stage k for the same sample.

Step for one sample::

    # 1 tags
    if apply tag: take the staged settings
    if up_reset or not enabled: reset the stage, was_reset = 1
    if command tag for this stage and enabled:
        freeze:  frozen = 1, dz1 = dz2 = 0
        release: frozen = 0
        seed:    if seed.re^2 + seed.im^2 < ZLIM: z = seed
                 dz1 = dz2 = 0
        reset:   reset the stage, was_reset = 1
    old_engaged = engaged before step 1 (before any reset of this sample)

    # 2 filter
    pr = rnd(z.re * x1p.re - z.im * x1p.im, 18)
    pi = rnd(z.re * x1p.im + z.im * x1p.re, 18)
    q  = p - (p >> r)                                 # each part
    x1 = sat(x + q, 28)                               # each part
    y  = sat(x1 - p, 16)                              # each part
    saturated = any of the four saturations

    # 3 power and pulse
    m     = (x.re^2 + x.im^2) >> 12                   # unsigned, input LSB^2
    over  = (pw >> 8) != 0 and m > ((pw >> 8) << P)
    run   = min(run + 1, 1024) if over else 0
    pulse = over and run < 1024

    # 4 engagement, on the zero used in step 2
    zz = min((z.re^2 + z.im^2) >> 20, 65535)          # unsigned 16 bits
    if enabled and up_engaged and not pulse:
        if not engaged:
            count = count + 1 if zz >= ON_THR else 0
            if count >= ENG_COUNT: engaged = 1, count = 0
        else:
            count = count + 1 if zz < OFF_THR else 0
            if count >= DIS_COUNT: engaged = 0, count = 0
    if not up_engaged: engaged = 0, count = 0

    # 5 output
    out = y if engaged else x
    down_engaged = engaged
    down_reset   = was_reset or (old_engaged and not engaged)

    # 6 zero update, with the update formed two samples earlier
    if enabled:
        if z.re^2 + z.im^2 >= ZLIM: z = z - (z >> 14)                     # each part
        else:                       z = z + dz2                           # each part, in 20 bits
    dz2 = dz1
    adapt = enabled and up_engaged and not frozen and not pulse
    if adapt:
        e  = lead(pw >> 8)
        gr = y.re * x1p.re + y.im * x1p.im            # y times conj(x1p)
        gi = y.im * x1p.re - y.re * x1p.im
        dz1 = clamp each part of rnd(g, s + e - 6) to [-16, 16]
    else:
        dz1 = 0

    # 7 power estimate and filter state
    if enabled and not pulse:
        pw = pw + (((m << 8) - pw) >> 8)
    x1p = x1 (or 0 if the stage is disabled)
    saturation count += saturated

``ZLIM`` = 2^36 - 2^24, so the zero is pulled back once its squared magnitude reaches 1 - 2^-12. The
shrink of step 6 does not use the update, and an update can move the zero past ``ZLIM`` by at most
sqrt(2) x 2^-14 in magnitude before the next shrink, so the magnitude stays below 1. Step 6 uses
the zero after step 1 and before its own update, which is also the zero of steps 2 and 4. The
update formed in step 6 uses y and x1p of this sample (x1p before step 7). It waits in dz1 and dz2,
so a gradient formed on sample n reaches the zero used by sample n + 3, where the plain gradient
would reach sample n + 1. The two extra samples give the update its own multiply, sum and rounding
cycles at the full rate, because the filter recursion already takes the three cycles of a sample.
With steps of 2^-8 and below the delay does not change the adaptation measurably. The shift
s + e - 6 is at least 2 because s >= 8. A seed at or beyond ``ZLIM`` is refused by the stage, which
keeps its zero but still discards the updates in flight.

Note that the saturation count of a stage counts samples, not parts: a sample counts once however
many of its four values clamped. A disabled stage passes x, reports down_engaged = 0 and down_reset =
1 on every sample, and counts nothing.

A power estimate below one input LSB squared declares no pulse, so the estimate can rise from its
reset value of zero.

At most 1,023 samples in a row are pulses. From the 1,024th sample over the pulse level on, the
stage treats its input as signal until a sample falls below that level. Without this limit the
power estimate would never follow a step in the input power larger than 2^P, because every sample
after the step would be a pulse, and a stage just out of reset (pw = m / 256 after its first
sample) would freeze for good. A DME pulse of 3.5 us stays over 16 times the noise power for about
6 us (720 samples at 120 Msps), inside the limit.

A sample raises the disengage event when old_engaged is 1 and either the stage was reset or engaged
is 0 after step 4. It raises the engage event when engaged is 1 after step 4 and either old_engaged
is 0 or the stage was reset. Both can be raised by one sample (a reset engaged stage that engages
again at once with ``ENG_COUNT`` = 1). The engaged and disengaged interrupt bits follow these
events.

Pulse blanker
-------------

The blanker is written as one step per input sample h into the blanker. The step first serves the
output side for sample h - L (``L`` = ``LOOKAHEAD``), then the detection side for sample h. Widths:
magnitude unsigned 16 bits with 6 fraction bits, floor ``fl`` unsigned 32 bits with 16 fraction bits
below the magnitude scale, post counter 12 bits, duty count 17 bits.

State and reset values: fl = 0, index i = 0 (samples since reset, saturating at 2^16), post_cnt = 0,
prev_hit = 0, the blank flags of the delay line, fill = 0 (samples entered since reset, saturating
at L), duty position 0, duty count 0, duty_seen = 0.

Detection settings (taken when the tagged sample enters): ``ENABLE``, ``FIXED``, ``FLOOR_SHIFT`` K,
``RATIO``, ``BLANK_THR``, ``PRE`` (clamped to L - 1), ``POST``. Duty settings (taken when the tagged
sample leaves the delay line): ``DUTY_SHIFT`` D, ``DUTY_MAX``.

Output side for sample n = h - L::

    if fill < L:
        out = 0, no mark, no tags, not blanked            # the line holds no sample of this stream
    else:
        if apply tag on n: take the duty settings, duty position = 0, duty count = 0, duty_seen = 0
        want = blank_flag[n]
        blanked = want and duty count < DUTY_MAX
        if blanked: duty count += 1
        if want and not blanked and not duty_seen: duty events += 1, duty_seen = 1
        out = 0 if blanked else sample n, with the mark and tags of n
    duty position += 1
    if duty position == 2^D: duty position = 0, duty count = 0, duty_seen = 0
    limited = duty count >= DUTY_MAX

A fill sample advances the duty position like any other. ``limited`` is the duty state after this
output and is used by the detection side of the same step.

Detection side for sample h with stream word x::

    if apply tag on h: take the detection settings
    mag = max(|x.re|, |x.im|) + (min(|x.re|, |x.im|) >> 1)    # |v| of -32768 is 32767
    thr = BLANK_THR if FIXED else ((fl >> 16) * RATIO) >> 4
    warm = i < 2^K
    hit  = not warm and mag > thr
    post_blank = hit or post_cnt > 0
    quiet = not hit and post_cnt == 0
    if hit: post_cnt = max(post_cnt - 1 if post_cnt > 0 else 0, POST)
    elif post_cnt > 0: post_cnt -= 1
    if warm or quiet or limited:
        fl = fl + (((mag << 16) - fl) >> K)
    blank_flag[h] = ENABLE and post_blank
    if ENABLE and hit: blank_flag[h - j] = 1 for j = 1 to PRE
    hits += hit, pulses += hit and not prev_hit
    prev_hit = hit, i += 1, fill += 1

The detection side never reaches a sample that has already left, because ``PRE`` is at most L - 1.
``blanked`` counts in ``SNAP_BLANKED`` for the window of sample n. Hits and pulses count for the
window of sample h.

Output stage
------------

Settings: ``GAIN_MANT`` M (unsigned 8 bits) and ``GAIN_SHIFT`` t (7 to 20). For each sample::

    v   = x * M                                         # each part, 25 bits
    o   = sat(rnd(v, t), 8)                             # each part
    clip = either part clamped
    out_power += o.re^2 + o.im^2

Unity gain is M = 128 and t = 13, the reset value. A fill sample is zero and leaves as zero, and it
is in no statistics window.

Statistics windows
------------------

The input stage numbers the samples of a window from 0 to 2^``STAT_SHIFT`` - 1, taking
``STAT_SHIFT`` from the active configuration at position 0, and sets the window-end tag on the last.
Each count of a unit (``in_power``, the saturation count of each stage, hits, pulses, blanked, duty
events, clips and ``out_power``) includes the window-end sample and then restarts at zero for the
next sample. The snapshot registers take the completed counts when the window-end sample leaves the
output stage.
