Interference mitigation front end: verification
===============================================

The front end is verified as the tracking block is. The interface specification and the arithmetic
note were written before the RTL, and the models and top-level tests were written from them by
verifiers who read only the package, the stream interface and the port lists of the RTL. Where a
model and the RTL disagree, the specification decides which one is fixed.

Models
------

The bit-exact model (``dv/ifm/model/lao_ifm_model.*``) follows the arithmetic note at sample
granularity, with every word length, rounding and saturation. The unit testbenches of the notch
stage and the blanker and every top-level test compare the design's outputs with it.

The floating-point model (``dv/ifm/model/lao_ifm_float.*``) runs the same algorithm in double
precision. It keeps what shapes the behaviour: the settings, the two-sample delay of the zero update,
the power-of-two normalization of the step and its limit of 2^-14 a part, the hold of the zero
inside |z0|^2 = 1 - 2^-12, the pulse freeze with its run limit, the engagement counters and the
cascade rules, the blanker's windows, warm-up and duty limit, and the delay line. It drops the
rounding, the word lengths and the saturation of the filter state, the stage output and the 8-bit
output, so its output is the ideal against which the design's loss is judged.

Checks and where they run
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - target
     - what is checked
     - against
   * - ``test-ifm-model``
     - hand-worked cases of the bit-exact model
     - the arithmetic note
   * - ``test-ifm-notch``, ``test-ifm-blank``
     - every output, event and flag of one unit under random samples, spacing, settings, tags and
       resets
     - bit-exact model
   * - ``test-ifm-top-*``, ``test-ifm-top-min-*``
     - every output sample and snapshot at the top ports under register traffic, applies, stage
       commands, the duty limit, saturation, overrun, strobes and resets, in the default and the
       smallest build
     - bit-exact model and the interface specification
   * - ``test-ifm-top-regs-reserved``, ``test-ifm-top-min-regs-reserved``
     - every writable word with all ones, all zeros, each bit alone and each bit cleared alone,
       then byte strobes one at a time; reserved bits read 0, reset values hold and no other word
       changes
     - field tables typed from the interface specification
   * - bound checkers (``dv/ifm/bind``)
     - one output per input in order, the mark on the right sample, blanked samples zero, the
       engaged stages a prefix, the zero inside the unit circle, in the unit and top-level tests
     - the interface specification
   * - ``test-ifm-accept-*``
     - the acceptance cases at shortened length: engagement time, engaged stages and their
       interrupts, blanked fraction, the clean case's loss, the zero across pulses, and the design's
       loss against the floating-point model's
     - floating-point model and the targets
   * - ``accept-ifm-full``
     - every acceptance case on 8 seeds at release length, averaged against the targets
     - the targets
   * - ``test-ifm-chain``
     - the front end in front of the one-engine tracking block with a CW at J/N 30 dB: the channel
       locks, stays in tracking, and its measured code phase and Doppler agree with the truth
     - the generator's truth

Acceptance harness
------------------

The harness (``dv/ifm/accept``) drives the top ``lao_ifm_top`` at one sample every three cycles
and runs the floating-point and the bit-exact model on the same samples. The bound checkers are left
out of this build, because with them a case runs 35 times slower (126 s against 3.7 s for the
shortened CW case), and the top-level tests run them on the same design.
Every output sample and every ``SNAP_BLANKED`` of the design must equal the bit-exact model's. The
harness enables the engage, disengage and snapshot interrupts and serves each one over AXI4-Lite,
which gives the time of the first engagement, the interrupt counts and ``SNAP_BLANKED`` of every
statistics window. ``STATUS`` is read at the end with the stream stopped. The first ``LOOKAHEAD``
outputs are fill samples, so output sample n is correlated as antenna sample n - ``LOOKAHEAD``.

Halfway through the convergence the harness acts as software does and sets the output gain. From
the input power and the floating-point model's output power over the last 2^16 samples it takes
half the ratio of their rms levels, keeps unity below 1.5, and otherwise writes the nearest gain
with the finest 8-bit mantissa and applies it with the stream held, so the next sample carries the
tag in the design and in both models. A 30 dB tone notched out leaves about one LSB rms a part,
and at unity gain the output's rounding alone costs the bit-exact model 1.9 dB more than the
floating-point model in the CW case (seed 1). With the gain the two are within 0.2 dB. The clean
case and the DME case keep unity gain.

The generator (``dv/ifm/gen``) is set as follows for every case:

- BPSK code of 10,230 chips at 10.23 Mchip/s (one period per millisecond, no code Doppler, no data),
  45 dB-Hz against complex Gaussian noise of power 2 (sigma 1 a part), a Doppler uniform in
  +-5 kHz, code phase and carrier phase drawn from the seed;
- CW tones at their J/N over the noise power of the sampled band, at frequencies drawn within
  +-0.45 of the sample rate (two tones at least 2 MHz apart over the whole run, one drifting at
  10 kHz/ms);
- DME-like pairs with Poisson arrivals at 3,600 pairs/s, Gaussian pulses of 3.5 us half-amplitude
  width 12 us apart, peak power 30 dB over the noise, each pair on a carrier drawn within +-0.45 of
  the sample rate;
- an 8-bit ADC that rounds and clips, behind a gain set by an AGC on the total input power, averaged
  over blocks of 1,024 samples with a time constant of 128 blocks, to 1,600 LSB^2.

The noise depends on the seed alone and the interference has its own random stream, so the
reference run of a seed (no interference, ADC output correlated without the front end) sees the
same noise as every case of that seed.

The C/N0 meter correlates with the known code at the known delay and Doppler over 1 ms blocks. The
signal power is the mean squared prompt sum less the noise power, and the noise power is the mean
squared sum at eight code offsets more than 1,000 chips from the peak. A case's loss is the
reference C/N0 less the C/N0 at the output.

Runs
----

The shortened cases (``test-ifm-accept-*``, seed 1, 4 ms measured after 2 ms) and ``test-ifm-chain``
are in ``make test``. Each shortened case takes about 4 s and the chained test about 75 s.

``accept-ifm-full`` runs every case on seeds 1 to 8 at 100 ms after 5 ms of convergence, about
four minutes a run at ``nice -n 15`` with three runs side by side. The 40 runs did not fit into the
time we had, so we ran all 8 seeds of the clean and the CW case and seeds 1 to 4 of the other three
(28 runs), each by the target's own command line, on the design before the last change to its
register file, with which the shortened cases pass as well. The figures in the theory note are the means of these
runs. All 28 matched the bit-exact model on every output sample and every ``SNAP_BLANKED``, and the
four runs of the CW and DME case failed their interrupt check (see the theory note), so the target
as a whole fails.

Not run: the acceptance cases with the bound checkers in, the remaining 12 release-length runs (two
CWs, DME, CW and DME on seeds 5 to 8), and the acceptance cases in the one-stage build.
