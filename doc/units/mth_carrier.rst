mth_carrier
===========

mth_carrier measures the carrier of every reference burst: its frequency,
its phase at the start of the code (the launch phase) and, for a B shot, the
phasor that turns B onto its A. It also counts clipped samples on lane 0,
runs the zero-crossing timing detector for mth_timing and publishes one
``burst_t`` per launched shot.

The reference chips are code-wiped with the known chips of the shot and
summed over segments of 32 chips. A vectoring CORDIC gives the phase of each
segment sum. A burst loop follows these phases across the burst and unwraps
them, and a least-squares line through the unwrapped phases gives the
frequency and the phase at chip 0. For a 64-chip code the line runs through
the two 32-chip half sums, so the frequency is the argument of the cross
product of the half sums, as in a cross-product frequency aid. A rotating
CORDIC turns the timing-detector sums of each segment by minus the segment
phase and forms the phasor.

mth_carrier holds the shot values, the two CORDICs with their input
selection, the phasor and the publication. Five submodules hold the rest.

.. list-table::
   :header-rows: 1

   * - Submodule
     - Contents
   * - mth_carrier_clip
     - Clip check on lane 0.
   * - mth_carrier_segment
     - Chip stream, code wipe and segment sums.
   * - mth_carrier_fit
     - Burst loop and least-squares line. It holds the only multiplier of
       the unit (34 x 19 bits, registered inputs and output, used once per
       burst).
   * - mth_carrier_ted
     - Timing-detector sums over the burst and the scaling of the offset.
   * - mth_carrier_average
     - Frequency average and its update count.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_launch``
     - in
     - 1
     - Launch clock of a shot.
   * - ``i_shot``
     - in
     - ``shot_t``
     - Shot record. Shot number, code, ``CLIP``, the carrier shifts of
       ``LOOP`` and ``LASER_AVERAGE.SHIFT`` are taken in the launch clock.
   * - ``i_lane0``
     - in
     - 14
     - Converter samples of the reference tap.
   * - ``i_ref_valid``, ``i_ref_first``, ``i_ref_mid``, ``i_ref_i``, ``i_ref_q``
     - in
     - 1, 1, 1, 16, 16
     - Reference lane output of mth_ddc, on-time and mid-chip dumps.
   * - ``i_ref_delay``, ``i_window``
     - in
     - 16, 8
     - ``o_ref_delay`` and ``o_window`` of mth_timing, taken in the launch
       clock.
   * - ``i_verdict_valid``, ``i_verdict_missing``, ``i_verdict_jump``, ``i_verdict_update``
     - in
     - 1 each
     - Burst verdict of mth_timing.
   * - ``o_result_valid``
     - out
     - 1
     - One clock per burst, when the launch phase, the phasor and the timing
       offset are ready.
   * - ``o_result_clipped``
     - out
     - 1
     - Clip check of the burst, valid with ``o_result_valid``.
   * - ``o_result_offset``
     - out
     - 12
     - Timing offset, samples * 2^8, saturated.
   * - ``o_track_freq``
     - out
     - 24
     - Held frequency, turns per chip * 2^24.
   * - ``o_freq_average``
     - out
     - 24
     - Frequency average rounded to the frequency's scale, turns per chip *
       2^24.
   * - ``o_average_count``
     - out
     - 16
     - Updates of the frequency average, saturating at 65,535.
   * - ``o_burst_valid``
     - out
     - 1
     - One clock per shot.
   * - ``o_burst``
     - out
     - ``burst_t``
     - Burst result.

Chip stream
-----------

On-time dumps are counted from 0 at ``i_ref_first``. With W' the window of
the shot, dump j carries chip k = j - W' for 0 <= k < N, and the mid-chip
dump that follows it lies between chips k and k + 1. With c(k) = +1 for code
bit 0 and -1 for code bit 1 (``golay_bit`` of the shot's code and length),
the code-wiped samples are r(k) = c(k) x(k) for on-time dumps and
m(k) = c(k) y(k) for mid-chip dumps.

Segment m covers chips 32m to 32m + 31, and M = N / 32 segments make a
burst. Each segment gives three complex sums, exact in 22 bits:

.. list-table::
   :header-rows: 1

   * - Sum
     - Terms
   * - G(m)
     - r(k) for every chip of the segment.
   * - P(m)
     - r(k) once for a sign change after chip k and once for a sign change
       before it (k > 0).
   * - Q(m)
     - m(k) for every k < N - 1 with c(k) != c(k + 1).

Segment phases and the burst loop
---------------------------------

A vectoring CORDIC (``mth_cordic``, a half-turn pre-rotation and 16
``mth_cordic_stage`` iterations, 24-bit x and y, 18-bit angle in turns *
2^18) gives the phase
a(m) of G(m). Segment 0 sets the reference b = a(0). The loop keeps a phase
p and a frequency f (turns * 2^23 per chip), both 0 at segment 0. For every
later segment it predicts q = p + f, takes the error e = a(m) - b - q wrapped
to half a turn, and the unwrapped phase u(m) = q + e, with u(0) = 0. Segment 1
sets p = u(1) and f = e. From segment 2 on, p = q + (e >>> ``LOOP`` [3:0])
and f = f + (e >>> ``LOOP`` [7:4]). The loop only has to keep the
unwrapping right, so its shifts do not change the estimates below as long
as the phase moves by less than half a turn between predictions.

Frequency and launch phase
--------------------------

With S = sum u(m) and C = sum over m of (u(0) + ... + u(m)), the slope of
the least-squares line is

.. code-block:: text

   num  = (M + 1) S - 2 C
   freq = round(num * K(M) / 2^s(M))        turns per chip * 2^24

.. list-table::
   :header-rows: 1

   * - M
     - K(M)
     - s(M)
   * - 2
     - 2
     - 0
   * - 4
     - 209715
     - 20
   * - 8
     - 99864
     - 22
   * - 16
     - 49345
     - 24

K(M) / 2^s(M) is 12 / (M (M^2 - 1)) to within 4e-6. The launch phase is the
phase of the line at the centre of chip 0, which is also the argument of the
coherent sum of all code-wiped chips derotated by the line:

.. code-block:: text

   phi = b * 2^6 + ((S * 2^6) >>> log2 M) - freq * 16 M + (freq >>> 1)     turns * 2^24
   launch_phase = (phi + 2^7) >> 8                             turns * 2^16

The chip-0 dump of the reference DDC is centred 3.5 samples after the code
start, so the launch phase is the carrier phase at that point.

Phasor
------

A holds the launch phase of the latest A burst published. For a B burst,
with d = phi_A - phi_B modulo 2^16, the phasor is exactly (16384, 0) when
d = 0, and otherwise the rotating CORDIC turns (159189, 0) by d * 4 in
turns * 2^18 and each output is rounded half away from zero after a shift
by 4. An A burst publishes (16384, 0).

Timing detector
---------------

After segment m the rotating CORDIC turns P(m) and Q(m) by -a(m), and the
real parts are summed over the burst into T_P and T_Q. On the DDC kernel a
mid-chip dump at a sign change moves by a third of the chip value per sample
of offset, and P counts two chip values per sign change, so the offset is
6 T_Q / T_P samples, or 24 tan(2 pi z) with the angle z below. Both sums
are shifted right together until they fit 20 bits, the vectoring CORDIC
takes x = T_P and y = T_Q / 4, and the angle z (turns * 2^18) gives

.. code-block:: text

   offset = (z >>> 3) + (z >>> 6) + (z >>> 7) - (z >>> 10)     samples * 2^8

saturated to 12 bits. The offset is 0 when T_P is not positive. A positive
offset means the code arrives later than the reference dumps.

Clip check
----------

Samples of lane 0 are counted from 0 in the launch clock. Within samples
``i_ref_delay`` + 8 W' to that plus 8N - 1, every sample at +8191 or -8192
counts, up to 1023. The burst is clipped when the count exceeds ``CLIP``.

Held frequency and publication
------------------------------

The burst is published in the clock after ``i_verdict_valid``. The held
frequency takes the burst frequency when ``i_verdict_update`` is 1, so a
missing, clipped, jumped or unaligned burst leaves it as it was. It is 0 at
reset.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``shot``
     - Shot number of the launch.
   * - ``missing``, ``jump``
     - From the verdict.
   * - ``clipped``
     - Clip check.
   * - ``launch_phase``
     - Launch phase, turns * 2^16.
   * - ``freq``
     - Held frequency after this burst.
   * - ``phasor_re``, ``phasor_im``
     - Phasor, Q2.14.

The burst is published about 60 clocks after the on-time dump of chip N - 1
when the search of mth_timing is already over, and otherwise about 10 clocks
after the search ends. Counted from the clock in which the reference DDC
emits chip N - 1 this is at most 80 clocks, with W' at most N - 56. The
reference lane runs at most 7 samples behind the sensing lanes in an A and
at most 16 in a B, locked or not (mth_timing page, "Timing"), so the bound
of ``BURST_LATENCY`` (96) holds in every shot.

Frequency average
-----------------

The frequency average A follows the bursts that update the held frequency.
It is a signed 39-bit value in turns per chip * 2^39, and n counts its
updates up to 65,535. Both are 0 after reset. For a burst of frequency f
that updates the loops, with k the ``LASER_AVERAGE.SHIFT`` of the burst's
own shot record,

.. code-block:: text

   n' = min(n + 1, 65535)
   s  = min(k, floor(log2 n'))
   A' = A + rsym(f * 2^15 - A, s)
   o_freq_average = rsym(A', 15)

with rsym as in the interface specification (a division by 2^s rounded to
the nearest integer, ties away from zero). The difference is formed exactly
in 40 bits, and A' always lies between A and f * 2^15. A, n and
``o_freq_average`` change in the clock in which the held frequency takes f,
so they read their new values in the publication clock. ``o_freq_average``
reads 0 until the first update, which sets A = f * 2^15.

In the launch clock of a shot whose ``LASER_AVERAGE.SHIFT`` k_new differs
from the k_old of the previous launch (0 after reset), n is set to
min(n'', 2^min(k_old, k_new)), where n'' is n' when a verdict updates the
average in the same clock and n otherwise. A and ``o_freq_average`` are
kept. The update of that clock uses k_old, the shift of its own burst's
record. The new n is read from the clock after the launch clock.

A 40-bit add, a variable shift and a rounding do not fit one clock, so the
new values are formed every clock by a five-stage pipeline from the current
A, n, f and k, and the verdict only loads them. Each 40-bit add is split
into two 20-bit halves in consecutive clocks, because a single one missed
the clock in synthesis at the slow corner. The rounding is taken as a carry
into the add: rsym(d, s) = (d >>> s) + c for s > 0, where c is 1 when bit
s - 1 of d is set and either d >= 0 or a bit below s - 1 is set.

.. list-table::
   :header-rows: 1

   * - Clock
     - Work
   * - 1
     - Low half of d = f * 2^15 - A, n' and s.
   * - 2
     - High half of d.
   * - 3
     - d >>> s and the carry c.
   * - 4
     - Low half of A + (d >>> s) + c.
   * - 5
     - High half of A + (d >>> s) + c.
   * - Verdict
     - A and n loaded. ``o_freq_average`` is the loaded value >>> 15 plus
       its own carry.

The loaded values are exact only when A, n, f and k did not change in the
five clocks before the verdict. The fit sets f at least 11 clocks before
its verdict, k is taken at the launch, n is restarted only at a launch, and
A and n change otherwise only at verdicts, which come one per burst. An
assertion checks the five clocks. The average is held by mth_timebase for the pairs that mth_laser corrects, because the
burst frequency of such a pair still carries the laser frequency noise at
the reference tap.

Verification
------------

``dv/unit/refpath`` runs the reference mth_ddc, mth_timing and mth_carrier
in one wrapper from a C++ model of the reference tap. The model draws the
converter samples of lane 0: a tone at 80 MHz plus an IF offset, modulated by
the code from the code start on (a fractional start, the chips averaged over
each sample period), amplitude 3000, white Gaussian noise at the stated SNR
per converter sample (tone power over noise variance), laser phase noise
as the difference of a Wiener phase over a 20-sample tap delay, rounding and
clipping to 14 bits. Each trial resets the units and draws the IF offset
uniformly within +/-100 kHz, the carrier phase and a code start within
+/-2.5 chips (64 chips) or +/-7.5 chips (512 chips) of ``MOD_DELAY``. The
truth of a burst is the injected offset, the noise-free carrier phase 3.5
samples after the injected start, and the injected start. Figures are over
every burst that updated the loops. The average cases read A through a
probe of the wrapper and compare it with an integer model of the interface
specification's arithmetic, in which rsym rounds the magnitude. ``LOOP`` is
0x2644, ``SEARCH`` 0x04020810, ``BURST_ENERGY`` 2000, ``BURST_PEAK`` 4000
and ``CLIP`` 16 unless stated (the chip samples are about 9000 in
magnitude). From the second trial on, each trial begins with a reset in the
middle of a burst.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case
     - Result
   * - ``refpath_acquire_64``
     - 200 trials, 64 chips, 30 dB, 100 Hz laser linewidth
     - Frequency error after the first burst 1429 Hz rms (target 2 kHz),
       later bursts 1243 Hz rms. Launch-phase error 4.55 mrad rms (target
       10 mrad), A minus B 6.59 mrad rms. Code-start error 0.015 samples
       std (target 1/16 chip = 0.5 samples)
   * - ``refpath_acquire_64_half``
     - As above with every code start half a sample off the sample grid
     - 1523 Hz rms first burst, 5.41 mrad rms, 0.021 samples std
   * - ``refpath_acquire_128``
     - 60 trials, 128 chips, 30 dB, 100 Hz laser linewidth
     - 400 Hz rms first burst, 2.79 mrad rms, 0.013 samples std
   * - ``refpath_acquire_256``
     - 60 trials, 256 chips, 30 dB, 100 Hz laser linewidth
     - 135 Hz rms first burst, 1.88 mrad rms, 0.013 samples std
   * - ``refpath_acquire_512``
     - 60 trials, 512 chips, 30 dB, 100 Hz laser linewidth
     - Frequency error after the first burst 38 Hz rms, launch-phase error
       1.35 mrad rms, code-start error 0.012 samples std
   * - ``refpath_bad_bursts``
     - Two missing and two clipped bursts while locked, 64 chips
     - Flags as injected on exactly those shots, held frequency and delay
       unchanged, published frequency equal to the held one
   * - ``refpath_phasor``
     - No noise, no offset, 8 trials
     - 8 of 16 pairs with equal launch phases, each gave exactly
       (16384, 0). Every phasor of every case within 3 LSB of
       16384 exp(j d)
   * - ``refpath_average``
     - 64 chips, k = 6. Acquisitions, bad-burst and jump runs against a
       model of the average, then 1,600 bursts with a 5 kHz laser over a
       64-sample tap at an offset of 23 kHz
     - A, n and ``o_freq_average`` matched the model in every clock (8
       loads, 151 steps, 21 bursts held). Over the 1,279 bursts after the
       first 320 the held frequency was 12,793 Hz rms off the offset and the
       average 1,176 Hz rms (ratio 0.092, 0.089 for white estimates)
   * - ``refpath_average_shift``
     - 64 chips. Eight runs of 24 bursts from reset at offsets of both
       signs with k drawn for every burst, then 1,100 bursts at k = 15, at
       k = 8 from burst 560 and with k drawn again from burst 900
     - A, n and ``o_freq_average`` matched the model in every clock (1,269
       steps). Updates at every s from 0 to 9, 107 with s = k below
       floor(log2 n), 349 changes of k between updates, step ties 23
       positive and 23 negative, output ties 1 and 9. Restarts with k
       raised 133 with n at or below 2^min(k_old, k_new) and 56 above it,
       with k lowered 126 and 56
   * - ``refpath_average_restart``
     - 64 chips. Six runs of 99 bursts from reset, k drawn from 0 to 7 for
       every shot, the next launch placed in the publication clock of
       the burst before it or one or two clocks later
     - A, n and ``o_freq_average`` matched the model in every clock (583
       steps). Restarts with k raised 118 with n at or below the limit and
       148 above it, with k lowered 129 and 144. Restarting launches in the
       clock of an update 137, one clock after it 168, two clocks 154
   * - ``refpath_average_count``
     - 64 chips, k = 15, 65,600 bursts
     - A, n and ``o_freq_average`` matched the model in every clock. n
       reached 65,535 at the 65,535th burst and held there over the 64
       updates after it
   * - every case
     - Publication
     - One result per shot in order, locked or not, at most 96 clocks
       after the sensing chip N - 1 and at most 80 clocks after the
       reference chip N - 1

The largest systematic error comes from the reference DDC. When the code
start is not on a sample, the dump windows next to a sign change hold part
of the neighbouring chip and pass a little of the fs/3 image. With no noise
and no IF offset, a start half a sample off the grid gives up to 1.9 kHz of
frequency error and 5 mrad of launch-phase bias at 64 chips (0.6 mrad
between A and B). At 512 chips the line through 16 segments averages it
out.
