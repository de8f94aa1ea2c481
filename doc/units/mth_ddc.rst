mth_ddc
=======

mth_ddc turns the samples of one converter lane into one complex chip sample
per 8 clocks. A quadrature mixer at fs/6 moves the 80 MHz IF to zero, a
three-tap half-band filters both rails at the full rate, and a weighted
integrate-and-dump sums the filter output over each chip. The dump window is
realigned at every launch, so chip 0 of a shot always starts ``i_delay``
samples after its launch. The reference lane (``REFERENCE`` = 1) also dumps in
the middle of every chip for the timing detector.

The aux lane instance is built with ``MIXER`` = ``MIXER_FS4``, which mixes at
fs/4 (120 MHz) instead and removes the converter offset ahead of the mixer.
Its half-band, dump schedule, latency and chip gain are those of the sensing
lanes, so aux chip m and sensing chip m cover the same samples and have the
same scale.

The unit contains no multiplier. The LO and filter weights are 0, 1, 2 or 4
in magnitude, the dump weights are 0 or 1, and at fs/6 the gain of the
quadrature rail is restored once per chip by a shift-add constant. Every step
before the output rounding is exact, and the rounding is symmetric about
zero, so a negated input gives exactly the negated output.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``REFERENCE``
     - param
     - 1
     - 1 adds the mid-chip dump.
   * - ``MIXER``
     - param
     - ``mixer_e``
     - ``MIXER_FS6`` (0, default) mixes at fs/6 and ``MIXER_FS4`` (1) at
       fs/4. The type is declared in ``mth_ddc_pkg``.
   * - ``i_sample``
     - in
     - ``SAMPLE_W``
     - Converter sample, two's complement, one per clock.
   * - ``i_launch``
     - in
     - 1
     - Launch clock of a shot.
   * - ``i_delay``
     - in
     - ``DELAY_W``
     - Delay from the launch to the start of chip 0, samples, unsigned.
       Taken in the launch clock only.
   * - ``o_valid``
     - out
     - 1
     - A chip sample is presented.
   * - ``o_first``
     - out
     - 1
     - The sample is chip 0 of a shot. Only with ``o_valid``.
   * - ``o_mid``
     - out
     - 1
     - The sample is a mid-chip dump. Only with ``o_valid``, and never when
       ``REFERENCE`` is 0.
   * - ``o_clip``
     - out
     - 1
     - A converter sample of the dumped on-time window was at full scale.
       Only with ``o_valid``, and never with ``o_mid``.
   * - ``o_i``, ``o_q``
     - out
     - ``CHIP_W``
     - Chip sample, two's complement. Undefined while ``o_valid`` is low.

Sample indexing
---------------

Clocks are numbered by rising edge. A signal is in clock c when it is sampled
at edge c, so x(c) is the value of ``i_sample`` in clock c, and the launch
clock L is the clock in which ``i_launch`` is 1. Outputs are registered, and
an output in clock c is the value that a register downstream samples at edge
c.

Let c0 be the first clock in which ``i_rst_n`` is 1 after a clock in which it
was 0. The LO index of sample x(c) is k(c) = (c - c0) mod P, with the LO
period P = 6 for ``MIXER_FS6`` and P = 4 for ``MIXER_FS4``. It runs freely
from reset and is not changed by launches.

Mixer
-----

Each sample is multiplied by the LO weights of its index. With
``MIXER_FS6`` they are:

.. list-table::
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - a_I(k) = 2cos(pi k/3)
     - 2
     - 1
     - -1
     - -2
     - -1
     - 1
   * - a_Q(k) = -2sin(pi k/3)/sqrt(3)
     - 0
     - -1
     - -1
     - 0
     - 1
     - 1

The rails are r_I(c) = a_I(k(c)) x(c) and r_Q(c) = a_Q(k(c)) x(c). The
quadrature weight carries the minus sign, so that a tone x(c) = A cos(pi
k(c)/3 + phi) comes out as o_i + j o_q close to 3A exp(j phi). A carrier above
80 MHz therefore turns the output counter-clockwise.

With ``MIXER_FS4`` the weights are:

.. list-table::
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
   * - a_I(k) = 2cos(pi k/2)
     - 2
     - 0
     - -2
     - 0
   * - a_Q(k) = -2sin(pi k/2)
     - 0
     - -2
     - 0
     - 2

Both rails have the same gain, so the quadrature rail needs no restore. A
tone x(c) = A cos(pi k(c)/2 + phi) comes out as o_i + j o_q close to
3A exp(j phi), and a carrier above 120 MHz turns the output
counter-clockwise.

Offset removal
--------------

With ``MIXER_FS4`` the mixer takes x'(c) in place of x(c), the sample less an
estimate of the converter offset. A constant offset would otherwise reach
the rails at fs/4, which the kernel passes (see "Response at fs/4"). The
estimate is a leaky integrator E with 14 fraction bits. It moves once per LO
period, because the four samples of a period sum to 0 for a tone at fs/4,
so the aux beat does not dither it. Block j holds the samples c0 + 4j to
c0 + 4j + 3, with c0 the first clock after reset, and e_j is the rounded
estimate used throughout block j:

.. code-block:: text

   v(c)  = x(c) - e_j                          c in block j
   S_j   = v(c0 + 4j) + ... + v(c0 + 4j + 3)
   E_j   = S_0 + S_1 + ... + S_(j-1),           E_0 = 0
   e_j   = rsym(E_(j-1), 14),                    e_0 = 0
   x'(c) = x(c) - min(2047, max(-2047, e_j))

with rsym(v, n) = R(v, n) of "Output scaling", which rounds half away from
zero. E is 29 bits, e and v are 16 bits and S is 18 bits, and none of them
wraps. Every step is odd-symmetric, so a negated input still gives exactly
the negated output. The estimate runs in every clock from reset, with or
without launches. ``o_clip`` still looks at x(c), the converter sample
itself.

Each block adds 4 (x - e) to E on average, so E settles where e equals the
mean of x, with a time constant of 2^14 samples (16,384 clocks, 34 us,
2,048 chips). A constant offset d within +-2,047 is removed exactly once
e = d. Until then the aux chips carry the part r of the offset not yet
removed, which falls by e^-1 every 2^14 samples, as an on-time output of
magnitude 0.707 r. A full offset of 2,047 falls below one LSB of the sample
after 7.6 time constants (125,000 samples, 260 us), so it is gone before the
frequency aid of mth_laser, which takes 16,384 chips (273 us) from the first
launch, has ended. An offset beyond +-2,047 keeps its excess. A beat of
amplitude A within 100 kHz of fs/4 swings E by about A / sqrt(2) either way
whatever its offset from fs/4. For any beat within full scale the swing is
less than the 2^14 that one step of e spans, so once settled a beat without
noise leaves e at the offset.

x' lies within +-10,239 and needs 15 bits, so the sample taps of the fs/4
build are 15 bits wide. The half-band output then stays within +-40,956 and
the dump within +-245,736, inside the widths of the package, and the largest
output for any input is 30,716 in magnitude.

Half-band and dump
------------------

The half-band output is centred on its middle tap:

.. code-block:: text

   u(c) = r(c-1) + 2 r(c) + r(c+1)

for each rail. A dump over the window that starts at sample s weights the
8 half-band outputs u(s) to u(s+7) by w = (0, 1, 1, 1, 1, 1, 1, 0), so it
depends on the 8 samples x(s) to x(s+7) only:

.. code-block:: text

   y(s) = u(s+1) + u(s+2) + ... + u(s+6)
        = sum over t = 0..7 of g(t) r(s+t),   g = (1, 3, 4, 4, 4, 4, 3, 1)

Both sums are exact and are the same for both mixers. y_I fits 19 bits for
any input, and y_Q fits 18 bits with ``MIXER_FS6`` and 19 bits with
``MIXER_FS4``.

Output scaling
--------------

With R(v, n) = sign(v) floor((abs(v) + 2^(n-1)) / 2^n), which rounds half away
from zero:

.. list-table::
   :header-rows: 1

   * - Output
     - ``MIXER_FS6``
     - ``MIXER_FS4``
   * - ``o_i``
     - R(y_I, 3)
     - R(y_I, 3)
   * - ``o_q``
     - R(887 y_Q, 12)
     - R(y_Q, 3)

The constant 887/512 = 1.7324219 restores the sqrt(3) of the fs/6 quadrature
rail (887 = 1024 - 128 - 8 - 1). It is 2.1e-4 high, which leaves the Q rail
0.02 % above the I rail.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``MIXER_FS6``
     - ``MIXER_FS4``
   * - Gain, IF amplitude to output magnitude
     - 3 (I), 3.00064 (Q)
     - 3 (I and Q)
   * - Full-scale sine (amplitude 8191)
     - 24573
     - 24573
   * - Largest output for any input
     - 32766 (I), 28382 (Q)
     - 30716 (I and Q), 24575 with the offset estimate at 0
   * - Noise gain against an 8-sample boxcar
     - -0.67 dB (efficiency 0.857)
     - -0.67 dB (efficiency 0.857)

The largest outputs come from a square wave at full scale that follows the
signs of g(t) a(k), at fs/4 with the offset estimate at its clamp, so
clipped input cannot overflow ``CHIP_W``.

Dump schedule
-------------

A launch in clock L with ``i_delay`` D requests a start at sample S = L + D.
A later launch in clock L' cancels the request if S is not below L', so the
cancelled shot gets no dumps. A request that is not cancelled becomes a start
when sample S arrives. D = 0 is allowed.

Each start begins a schedule that runs until the next start S'. The schedule
has on-time windows at s = S + 8m for m = 0, 1, 2 and so on, and, when
``REFERENCE`` is 1, mid-chip windows at s = S + 8m + 4. A window is dumped
when it ends before the next start (s + 7 < S'). Windows that straddle S' are
dropped, so outputs are never closer than 8 clocks (4 on the reference lane).
At a realignment, chip 0 comes 8 to 15 clocks after the last dump of the
earlier schedule (8 to 11 on the reference lane).

The dump of the window at s is presented in clock s + 12 with either mixer.
``o_first`` is 1 on the on-time dump with m = 0 and ``o_mid`` on every
mid-chip dump. The reference lane presents on-time and mid-chip dumps
alternately, 4 clocks apart. Until the first start after reset, ``o_valid`` stays 0. After a start
the dumps go on every 8 clocks without end, and there is no last chip.

``o_clip`` is 1 on the on-time dump of the window at s when any of the
converter samples x(s) to x(s+7) was +8191 or -8192. Mid-chip dumps never
carry it.

Reset
-----

A clock with ``i_rst_n`` at 0 clears every request and schedule. No dump is
presented after that clock until a start from a launch after the reset, and
a launch in a clock with ``i_rst_n`` at 0 is ignored. Dumps due in that clock
itself are still presented. The LO index restarts at 0 in the first clock
with ``i_rst_n`` at 1.

Filter design
-------------

A rectangular chip of value b at exactly fs/6, x(c) = b A cos(pi k(c)/3 +
phi), gives on each rail a constant term and an image at fs/3. The image of
the I rail is b A cos(2 pi k(c)/3 + phi), and a window sees it as a
sequence of period 3. An input that is quantized or clipped still repeats
every 6 samples within a chip, so its distortion adds only components at
multiples of fs/6 to the rails.

For an on-time window, the output for the chip is sum g(t) r(s+t) over one
chip. A component at frequency 2 pi q/6 contributes nothing for every phase
exactly when the kernel folded modulo 6, g(t) + g(t+6) for t < 2 and g(t)
otherwise, is the same at every residue. Then the output of a chip is 4 times
the sum of r over one period of 6, and it no longer depends on where the chip
starts relative to the LO. The fs/3 image, and the fs/6 and fs/2 products of
quantization, are removed together.

The kernel g is the half-band h convolved with the dump weights. The part of
g that falls into a neighbouring chip must have a zero sum (no intersymbol
term) and a zero response at fs/3 (no image), so each residue modulo 3 of
that part must sum to 0. A spill of up to 3 consecutive samples has no two
samples of one residue, so it must be 0 sample by sample, and g must lie
within one chip. A half-band of n taps then leaves 9 - n dump weights: 6 for
the three-tap half-band h = (1, 2, 1)/4 and 2 for the seven-tap one. Only the
three-tap half-band keeps the dump matched to the chip, and w(0) and w(7) are
0. A half-band of 11 taps or more is longer than a chip and is not used.

The kernels of one chip with a constant fold are g = (a, b, K, K, K, K, K - a,
K - b). Division by h needs a double zero at z = -1, and g'(-1) = 0 gives
b = a + K/2. Among these, the kernel with the least noise is the symmetric
one, a = K/4, which also makes the on-time and mid-chip dumps mirror images.
With K = 4 it is g = (1, 3, 4, 4, 4, 4, 3, 1), and dividing by (1, 2, 1)
gives w = (0, 1, 1, 1, 1, 1, 1, 0). All coefficients are integers, so the
on-time dump of an isolated chip is exactly one nonzero output per rail,
with an image term of exactly 0.

Response by phase
-----------------

The table gives the chip-rate response to one rectangular chip at fs/6 when
the window starts p samples after the chip, as a fraction of the on-time
main term (24 per unit of r). The chip falls partly in the window that
contains its start (main) and partly in the one before (previous). Image
terms are magnitudes of the complex output and do not depend on the carrier
phase. The last column is the larger of the summed responses of both windows
to the fs/6 and to the fs/2 harmonic. Phase 4 is the geometry of the
mid-chip dump of the reference lane.

.. list-table::
   :header-rows: 1

   * - p
     - Main
     - Previous
     - Image, main
     - Image, previous
     - fs/6, fs/2 harmonics
   * - 0
     - 1.0000
     - 0.0000
     - 0.0000
     - 0.0000
     - 0.0000
   * - 1
     - 0.9583
     - 0.0417
     - 0.0417
     - 0.0417
     - 0.0833
   * - 2
     - 0.8333
     - 0.1667
     - 0.1102
     - 0.1102
     - 0.3005
   * - 3
     - 0.6667
     - 0.3333
     - 0.1102
     - 0.1102
     - 0.5069
   * - 4
     - 0.5000
     - 0.5000
     - 0.0722
     - 0.0722
     - 0.5833
   * - 5
     - 0.3333
     - 0.6667
     - 0.1102
     - 0.1102
     - 0.5069
   * - 6
     - 0.1667
     - 0.8333
     - 0.1102
     - 0.1102
     - 0.3005
   * - 7
     - 0.0417
     - 0.9583
     - 0.0417
     - 0.0417
     - 0.0833

At an IF offset from fs/6 the on-time image is no longer exactly 0. It is
-94.5 dB at 10 kHz, -74.5 dB at 100 kHz and -54.7 dB at 1 MHz, below the
main term.

The constants, gains, bounds and the response tables of both mixers are
printed by ``rtl/gen/ddc_design.py``, which also writes
``rtl/mth_ddc_pkg.sv``.

Response at fs/4
----------------

The fs/4 mixer keeps the sensing kernel g = (1, 3, 4, 4, 4, 4, 3, 1), so the
aux chips are dumped as the sensing chips are. A rectangular chip at fs/4
gives on each rail a constant term and an image at fs/2. The half-band has
its zero at fs/2, so sum g(t) (-1)^t = 0 and the image of a chip that fills
its window is exactly 0 at every LO alignment. The generator checks this in
integers. For a chip on the dump grid, the on-time sums per unit amplitude
are (24, 0) for the component cos(pi k/2) and (0, 24) for -sin(pi k/2) at
each of the four alignments of the chip start to the LO, and the windows
before and after the chip sum to exactly 0. An aligned chip therefore has no
intersymbol term and no image term, and its gain is 3 as on the sensing
lanes. Any chip whose samples satisfy x(c+2) = -x(c) is an exact tone at
fs/4, so quantization that is symmetric about zero changes only its
amplitude and phase.

The table gives the response at fs/4 in the layout of the fs/6 table. The
last column is the summed response of both windows to a component at fs/4
on the rails, as a fraction of the on-time main term.

.. list-table::
   :header-rows: 1

   * - p
     - Main
     - Previous
     - Image, main
     - Image, previous
     - fs/4 on the rails
   * - 0
     - 1.0000
     - 0.0000
     - 0.0000
     - 0.0000
     - 0.1179
   * - 1
     - 0.9583
     - 0.0417
     - 0.0417
     - 0.0417
     - 0.1919
   * - 2
     - 0.8333
     - 0.1667
     - 0.0833
     - 0.0833
     - 0.2635
   * - 3
     - 0.6667
     - 0.3333
     - 0.0833
     - 0.0833
     - 0.2357
   * - 4
     - 0.5000
     - 0.5000
     - 0.0833
     - 0.0833
     - 0.2635
   * - 5
     - 0.3333
     - 0.6667
     - 0.0833
     - 0.0833
     - 0.2357
   * - 6
     - 0.1667
     - 0.8333
     - 0.0833
     - 0.0833
     - 0.2635
   * - 7
     - 0.0417
     - 0.9583
     - 0.0417
     - 0.0417
     - 0.1919

The kernel has a triple zero at fs/2, so the on-time image at an IF offset
stays below -131 dB up to 1 MHz (-191 dB at 100 kHz).

The kernel folded modulo 4 is (5, 7, 7, 5), not a constant, so a component
at fs/4 on the rails is not removed. It comes from a constant offset or an
fs/2 component at the converter, and the offset removal above takes the
constant part out ahead of the mixer. A constant input d gives an on-time output
of magnitude 0.707 d at every alignment (5.657 d before the output shift),
0.236 of the output of a tone of amplitude d. It is the same on every chip
of a schedule, because a chip is two LO periods long.

Among the one-chip kernels after the half-band, the dump weights
(1, 0, 1, 1, 0, 1) with g = (1, 2, 2, 3, 3, 2, 2, 1) fold to a constant
modulo 4 with the best noise efficiency (0.889). They would remove the
offset, but they need a gain restore of 3/2 and differ from the sensing
kernel with which the laser correction was studied, so the unit keeps the
sensing kernel on the aux lane too.

Scatterers between chip boundaries
----------------------------------

A scatterer whose delay is not a whole number of chips puts chip edges inside
the dump windows, and the response tables then give image terms of up to 0.11
of the main term. Rayleigh backscatter fills every bin with such scatterers.
The image of a chip turns by 2 pi/3 from one chip to the next, so the Golay
correlation does not compress it, and it spreads over the bins within one code
length as a floor. The floor follows the conjugate of the scatterer phases, so
strain turns it against the wanted term and it appears as strain error.

The limit is set by the signal more than by the kernel. The converter lane
carries Re{e(t) exp(j 2 pi 80 MHz t)}, and the spectrum of rectangular chips
at 60 Mchip/s reaches well past 80 MHz. The part of the envelope spectrum
160 MHz below the carrier falls at -80 MHz, and after the mixer it lies on
the wanted band at baseband with the level of the chip spectrum sidelobes
there. It has the same frequency as the wanted signal, so no filter after the
converter can remove it. A low-pass ahead of the converter at 150 MHz to
200 MHz does not act on it either, because on the converter input it sits at
80 MHz. Band limiting of the probe envelope itself, which acts on both sides
of the carrier, removes the overlap, and then the rejection of the kernel
around fs/3 sets the image.

The figures below come from a double-precision model of the chain, run by
``rtl/gen/ddc_image.py`` with these conditions:

* real IF at fs/6 and at fs/6 + 20 kHz, rectangular BPSK chips at fs/8,
  Golay A and B of 64 chips;
* two scatterers per chip at uniformly random continuous delays, with complex
  Gaussian amplitudes, on each of two polarization lanes;
* LO alignment and launch phase random for each shot, B rotated by the exact
  launch-phase difference, IF offset removed exactly;
* gauge 8, strain 1.5 sin(2 pi n/7) rad on every scatterer beyond one bin,
  12 pairs, accumulated against pair 0;
* gauge outputs across the strain bin with both bins at least 2 bins clear of
  it, above a tenth of the mean magnitude of the gauge product, 48 scenes;
* image power is the image part against the wanted part of the A plus B
  output over all bins.

The band limits are a 4th-order Butterworth low-pass at 150 MHz and a
2nd-order one at 200 MHz on the converter input, and a 4th-order Butterworth
at 90 MHz on the probe envelope. The low-pass kernel is a Kaiser-windowed
72-tap low-pass at 30 MHz over 9 chips with none of the exact constraints. It
shows what any kernel can reach, and its strain error was not measured
because its response spans several bins.

.. list-table::
   :header-rows: 1

   * - Delays
     - Band limit
     - Kernel
     - Image power
     - Strain error, rms
     - Strain error, median
   * - Continuous
     - Unlimited
     - Boxcar (1, 1, 1, 1, 1, 1, 1, 1)
     - -16.9 dB
     - 377.7 mrad
     - 123.9 mrad
   * - Continuous
     - Unlimited
     - (1, 3, 4, 4, 4, 4, 3, 1)
     - -19.1 dB
     - 411.5 mrad
     - 105.6 mrad
   * - Continuous
     - Unlimited
     - (3, 5, 8, 8, 8, 8, 5, 3)
     - -19.4 dB
     - 420.9 mrad
     - 100.4 mrad
   * - Continuous
     - Unlimited
     - Low-pass, 72 taps
     - -20.3 dB
     - not measured
     - not measured
   * - Continuous
     - Receiver, 4th order, 150 MHz
     - Boxcar (1, 1, 1, 1, 1, 1, 1, 1)
     - -17.6 dB
     - 376.9 mrad
     - 120.2 mrad
   * - Continuous
     - Receiver, 4th order, 150 MHz
     - (1, 3, 4, 4, 4, 4, 3, 1)
     - -20.5 dB
     - 276.3 mrad
     - 85.8 mrad
   * - Continuous
     - Receiver, 4th order, 150 MHz
     - (3, 5, 8, 8, 8, 8, 5, 3)
     - -21.0 dB
     - 261.8 mrad
     - 83.0 mrad
   * - Continuous
     - Receiver, 4th order, 150 MHz
     - Low-pass, 72 taps
     - -21.8 dB
     - not measured
     - not measured
   * - Continuous
     - Receiver, 2nd order, 200 MHz
     - Boxcar (1, 1, 1, 1, 1, 1, 1, 1)
     - -17.6 dB
     - 386.2 mrad
     - 128.1 mrad
   * - Continuous
     - Receiver, 2nd order, 200 MHz
     - (1, 3, 4, 4, 4, 4, 3, 1)
     - -20.4 dB
     - 304.2 mrad
     - 90.1 mrad
   * - Continuous
     - Receiver, 2nd order, 200 MHz
     - (3, 5, 8, 8, 8, 8, 5, 3)
     - -20.9 dB
     - 313.8 mrad
     - 80.3 mrad
   * - Continuous
     - Receiver, 2nd order, 200 MHz
     - Low-pass, 72 taps
     - -21.8 dB
     - not measured
     - not measured
   * - Continuous
     - Probe, 4th order, 90 MHz
     - Boxcar (1, 1, 1, 1, 1, 1, 1, 1)
     - -19.8 dB
     - 302.3 mrad
     - 91.1 mrad
   * - Continuous
     - Probe, 4th order, 90 MHz
     - (1, 3, 4, 4, 4, 4, 3, 1)
     - -27.7 dB
     - 109.8 mrad
     - 40.0 mrad
   * - Continuous
     - Probe, 4th order, 90 MHz
     - (3, 5, 8, 8, 8, 8, 5, 3)
     - -30.2 dB
     - 75.3 mrad
     - 26.1 mrad
   * - Continuous
     - Probe, 4th order, 90 MHz
     - Low-pass, 72 taps
     - -39.2 dB
     - not measured
     - not measured
   * - Whole chips
     - Unlimited
     - Boxcar (1, 1, 1, 1, 1, 1, 1, 1)
     - -19.9 dB
     - 448.9 mrad
     - 73.8 mrad
   * - Whole chips
     - Unlimited
     - (1, 3, 4, 4, 4, 4, 3, 1)
     - -93.4 dB
     - 0.1 mrad
     - 0.0 mrad
   * - Whole chips
     - Unlimited
     - (3, 5, 8, 8, 8, 8, 5, 3)
     - -99.4 dB
     - 0.1 mrad
     - 0.0 mrad

The rms is dominated by outputs close to a fade, so the median is given as
well. At whole-chip delays the image power left is that of the 20 kHz IF
offset in half of the scenes.

With unlimited chips or a low-pass receiver, every kernel stays within about
1 dB of the floor set by the chip spectrum sidelobes, the low-pass kernel
included. With the probe envelope band-limited, the one-chip kernel
(3, 5, 8, 8, 8, 8, 5, 3), a (1, 1, 1) prefilter with dump weights
(3, 2, 3, 3, 2, 3), lowers the image by 2.5 dB against the kernel of this
unit, and the low-pass kernel shows that 9 dB more would need a kernel longer
than one chip, which the exact constraints rule out. The unit keeps the
half-band (1, 2, 1) with (1, 3, 4, 4, 4, 4, 3, 1) on every lane, because the
other kernel costs about 10 um^2 per lane and gains nothing without a
band-limited probe. The strain bound of the interface specification holds for
scatterers at whole-chip delays, and the figures above are the bound for
Rayleigh scatterers at continuous delays under the stated conditions.

Implementation
--------------

The samples x(c+1), x(c) and x(c-1) are held in three 14-bit registers. The
LO weight of each tap is folded into its half-band tap, so u(c) is one
three-input sum of shifted and inverted samples, with the +1 of each inverted
term entered as a carry, and it is registered at the full rate. The LO index
is a one-hot ring of P bits, so the tap weights decode in one gate level. One
accumulator per rail sums u over positions 1 to 6 of each window, and the
reference lane has a second pair for the mid-chip windows, which overlap the
on-time ones. A sum holds for three clocks after its window, and the two
output stages read it there, so no dump register is needed.

A 16-bit down counter takes ``i_delay`` at the launch and marks the sample at
the start. The mark travels with the samples to the half-band output, where
it resets a 3-bit window position. Before the first start after reset no dump
is armed.

.. list-table::
   :header-rows: 1

   * - Edge
     - Registers loaded
   * - s
     - x(s), with its start mark when s is a start.
   * - s + 2
     - u(s), window position 0.
   * - s + 4 to s + 9
     - Accumulator, u(s+1) to u(s+6).
   * - s + 10
     - 7 y_Q (``MIXER_FS6`` only).
   * - s + 11
     - Outputs, rounded, with y_Q and y_I read again from the accumulator.
       With ``MIXER_FS6`` the Q output is formed from (7 y_Q << 7) - 9 y_Q,
       and with ``MIXER_FS4`` from y_Q as the I output is from y_I. They are
       presented in clock s + 12.

The fs/4 build adds the offset removal ahead of the first sample tap. v is
registered, the partial sum of a period adds one v per clock and is handed
on with the last one in the clock of the next period's first sample, E adds
it one clock later (LO index 1), and e and its clamp are loaded from E in the
clock of index 3, so each register takes a single add. The input sample
passes one 15-bit subtract ahead of the tap. Otherwise its
half-band taps are 0, 2 or 4 in magnitude, and its Q output stage is a copy
of the I stage. The full-scale test of ``o_clip`` reads the converter
samples, so the fs/4 build delays that flag by three clocks beside the taps.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Use
   * - Samples
     - 3 x 14 (3 x 15 at fs/4)
     - Half-band taps.
   * - Offset removal
     - 29 + 18 + 18 + 16 + 16 + 12 + 3 (fs/4 only)
     - E, partial and period sums, v, e and its clamp, full-scale flags.
   * - Half-band output
     - 17 + 16 (17 + 17 at fs/4)
     - u_I, u_Q.
   * - Accumulators
     - 19 + 18 (19 + 19 at fs/4, twice when ``REFERENCE`` is 1)
     - On-time (and mid-chip) sums.
   * - Output stage
     - 22 (none at fs/4)
     - 7 y_Q.
   * - Outputs
     - 2 x 16 + 4
     - ``o_i``, ``o_q``, flags.
   * - Control
     - 16 + 1 + P + 3 + 3 + 8
     - Delay counter and request, LO index, start marks, window position,
       clip, state and stage flags.

Results
-------

Synthesis of the unit alone at the slow corner gave the figures below
before the offset removal was added to the fs/4 build:

.. list-table::
   :header-rows: 1

   * - Figure
     - ``REFERENCE`` = 0
     - ``REFERENCE`` = 1
     - ``MIXER_FS4``, ``REFERENCE`` = 0
   * - Cell area
     - 151 um^2
     - 188 um^2
     - 131 um^2
   * - Flip-flops
     - 203
     - 243
     - 182
   * - Setup slack at 2.083 ns
     - 402 ps
     - 274 ps
     - 164 ps

Synthesis spends spare time on area, so the fs/4 build shows less slack
although its logic is shallower. With the offset removal, synthesis of the
fs/4 build alone at the same corner gave 209 um^2 and 296 flip-flops, and
met 2.083 ns with 98 ps to spare by its estimate of the layout. Built for speed, the fs/4 build reaches a
period of 515 ps and the fs/6 build 657 ps, which is set by the sqrt(3)
stage.

The unit tests in ``dv/unit/ddc`` compare every output with a bit-true model
of this page, for both values of ``REFERENCE`` and for the fs/4 build, on
random input with random launches, realignments and resets. They also
measure the following:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - Isolated chip at fs/6, on time, six LO alignments
     - One nonzero on-time output per chip, the same at every alignment.
   * - Isolated chips at the eight phases
     - The response table above. Each entry is checked to 0.002 and came out
       within 0.0001.
   * - 32 Golay codes of 128 chips at fs/6, amplitude 500 to 8191
     - Every chip equals the code times one constant K. The ratio of the
       magnitude of K to the amplitude is 2.9998 to 3.0009, and the phase
       of K is within 0.36 mrad of the carrier phase.
   * - Worst-case square wave at full scale
     - Largest output 32766 (I) and 28382 (Q).
   * - Negated input
     - Every output exactly negated.
   * - A sample at +8191 or -8192 at each window position, next to the
       window, one step inside the rails and before a realignment
       (``ddc_clip``, ``ddc_ref_clip``, ``ddc_fs4_clip``)
     - ``o_clip`` set on exactly the on-time dump whose window holds the
       sample, never on a mid-chip dump or on a window dropped at the
       realignment.
   * - fs/4: isolated chip on the chip grid at the four LO alignments
       (``ddc_fs4_response``)
     - The same on-time output at every alignment, equal to the sums of
       this page and to 3 x(0) + j 3 x(3) of the quantized tone, and 0 in
       the windows before and after the chip.
   * - fs/4: isolated chips at the eight phases
     - The fs/4 response table above, each entry within 0.0002.
   * - fs/4: 16 Golay codes of 128 chips, amplitude 500 to 8191, IF offset
       0, +100 kHz, -100 kHz and random within 100 kHz (``ddc_fs4_golay``)
     - Every chip within 1.93 LSB per rail of the double-precision chip
       without image, against a bound of 2 LSB from the input quantization
       and the output rounding. The error is 0.54 LSB rms, and the ratio of
       the output magnitude to the amplitude is 2.9987 to 3.0020. At zero
       offset every chip equals the code times chip 0.
   * - fs/4: worst-case square wave at full scale (``ddc_fs4_fullscale``)
     - Largest output 24577 (I) and 24576 (Q), with a removed estimate of up
       to 4 LSB, within 24575 plus three times the estimate and within
       30,716, and every output of a negated input exactly negated.
