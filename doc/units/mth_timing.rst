mth_timing
==========

mth_timing predicts where the code of each shot starts at the reference tap,
checks the prediction with a coarse code-start correlator and tracks the
fractional start with the zero-crossing timing detector of mth_carrier. It
keeps the tracked start in samples with 8 fractional bits and offers the
timebase a held delay, in whole samples, that moves only when the tracked
start leaves a hysteresis band around it. The burst checks (energy and
correlation peak), the jump test and the lock state are decided here, once
per burst, and handed to mth_carrier for publication.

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
     - Shot record. Code, code bit, ``after_a``, ``MOD_DELAY``,
       ``SEARCH``, ``BURST_ENERGY``, ``BURST_PEAK`` and ``LOOP`` are taken in
       the launch clock.
   * - ``i_ref_valid``, ``i_ref_first``, ``i_ref_mid``, ``i_ref_i``, ``i_ref_q``
     - in
     - 1, 1, 1, 16, 16
     - Reference lane output of mth_ddc. Only on-time dumps are used here.
   * - ``i_result_valid``
     - in
     - 1
     - mth_carrier has finished its part of the burst.
   * - ``i_result_clipped``
     - in
     - 1
     - The burst is clipped.
   * - ``i_result_offset``
     - in
     - 12
     - Fractional code-start offset from the timing detector, samples * 2^8,
       two's complement.
   * - ``o_ref_delay``
     - out
     - 16
     - Dump delay of the reference lane, samples. Read in the launch clock
       only.
   * - ``o_window``
     - out
     - 8
     - Search half-width W in chips that goes with ``o_ref_delay``.
   * - ``o_verdict_valid``
     - out
     - 1
     - One clock per burst, with the three flags below.
   * - ``o_verdict_missing``
     - out
     - 1
     - The energy or peak check failed.
   * - ``o_verdict_jump``
     - out
     - 1
     - Timing jump, or a good burst off its predicted chip while locked.
   * - ``o_verdict_update``
     - out
     - 1
     - The burst is good and aligned, and mth_carrier may take its frequency.
   * - ``o_track_delay``
     - out
     - 16
     - Held delay, samples (``LOOP_DELAY``).
   * - ``o_locked``
     - out
     - 1
     - Timing locked (``STATUS.TIMING_LOCKED``).

Prediction and search window
----------------------------

The tracked start is P = ``MOD_DELAY`` + d, with the drift d kept in
samples * 2^8 and reset to 0. Let R be P rounded to the nearest sample, N the
code length and W the search half-width, which is ``SEARCH`` [15:8] while
locked and ``SEARCH`` [7:0] while unlocked. The window used is

.. code-block:: text

   W' = min(W, N - 56, 63, floor(R / 8))
   o_ref_delay = R - 8 W'
   o_window    = W'

so that chip 0 of the predicted code falls on dump W' of the reference lane.
The limit N - 56 keeps the end of the search within the publication deadline
of mth_carrier. The limit 63 keeps a code start and the repeat of its first
64 chips 128 chips later (see "Coarse correlator") out of one search. Both
outputs follow the loop state with a pipeline of three clocks and are held
through every launch clock, because the reference DDC takes its delay in that
clock. A change of the state less than three clocks before a launch reaches
only the next launch. The prediction for a launch uses ``MOD_DELAY``, the
code length, the windows and the hysteresis of the launch before it. Until
the first launch after reset these are the reset values of the bank (64
samples, 64 chips, 16 and 8 chips, 2 samples).

B after its A
~~~~~~~~~~~~~

The sensing lanes of a B take the held delay that its record repeats from
its A launch, H_A, while its own prediction has already taken the A's
verdict. Let R_B be the B's own R. When a B is launched directly after the
A of its pair in the same origin (``after_a`` of its record is 1) and
R_B - H_A exceeds 16 samples, the B takes the delay and window that the A
launch used. Its search, clip window and chip
stream then cover exactly the samples of the A's, and its measured start is
formed from the A's delay. H_A is the held delay of the clock before the A
launch clock, which is the clock in which the timebase copies it. The
choice is made in the launch clock from ``after_a`` of the record, so
``o_ref_delay`` and ``o_window`` give the A's values in that clock and the
B's own prediction again from the next clock. A B of a new origin has
``after_a`` at 0, so it never takes the values of an A launched before the
origin.

R_A lies within h samples of H_A (see "Timing"). An aligned burst moves the
prediction by at most 3 samples, and a burst found at L = +1 or +2 by at
most 8 or 16, so only an A found at L = +2 with R_A above H_A, or at L = +3
or later, makes its B take the A's values. This follows a jump to a later
start, an acquisition from far before the start (the first A after reset is
predicted with the reset ``MOD_DELAY``) or a step of two chips or more
inside a jump tolerance of 16 samples or more. The B's code starts where
the A's did, so the B is found at the A's lag and not aligned, and its
update sets d from the start that it measures, which is the A's. It
neither locks timing nor updates the frequency, so timing locks at the
next A at the earliest.

In the first two cases timing is already unlocked at the B. The pair of
the late A is discarded under event 6 after a jump and under event 7 after
an acquisition, and the next pair under event 7, because its A is launched
unlocked. In the third case timing is still locked, and the launch phases
of both shots come from a grid two or more chips off the code. Such a B is
published as a jump, with the jump update of "Loop rules", and its pair is
discarded under event 6. A B whose own prediction lies at most 16 samples
after H_A keeps it, and acquires, locks and tracks as an A does.

Coarse correlator
-----------------

The on-time dumps, counted from j = 0 at ``i_ref_first``, are shifted right
by 4 (arithmetic) to x(j) of 12 bits, because the correlator only has to
place the peak. They enter a six-stage Golay lattice:

.. code-block:: text

   a'(k+1) = z^-(2^k) a'(k) + b'(k)
   b'(k+1) = z^-(2^k) a'(k) - b'(k)      a'(0) = b'(0) = x

Its outputs after dump j are the correlations with A and B of 64 chips of a
code starting at dump j - 63. The first 64 chips of every code longer than 64
are A of 64, so B is used only for a 64-chip B shot. The two terms of the
last stage are the half correlations of that code: H1 = z^-32 a'(5), the
correlation of dumps j - 63 to j - 32 with A of 32, and H2 = b'(5), that of
dumps j - 31 to j with B of 32 (the B of 64 is H1 - H2). The magnitude of a
complex value is max(|I|, |Q|) + (min(|I|, |Q|) >> 1).

The search covers starts s = 0 to 2W'. The largest magnitude C wins, the
earliest of equal ones. L = s - W' is the lag of the peak from the
prediction in chips. The peak is C times 16 / 64 (shifted right by 2), so
it is in units of the chip samples.

The window of the winning start s is then checked for a whole code, with
three figures:

- S, the sum of the magnitudes of x(j) over dumps 8 floor((s - 1) / 8) to
  s + 63, which are the window of s and the 1 to 8 dumps before it from a
  multiple of 8 on. Dumps before dump 0 count as 0. The dumps before the
  window are needed because the last chips of a code that ends in the first
  dumps of the window would otherwise be left out of S.
- The magnitudes of H1 and H2 of start s.
- For N of 256 and 512, the segment correlations G1, the correlation of
  dumps s + 64 to s + 127 with B of 64, and for N of 512 also G2, that of
  dumps s + 128 to s + 191 with A of 64. G0 is the winning correlation.
  Chips 64 to 127 of every code of 256 and 512 chips are B of 64, and chips
  128 to 191 of both codes of 512 chips are A of 64. Segment m passes when
  2 |G(m)| >= C and |G(m-1) + G(m)| > |G(m-1) - G(m)|.

The energy is S / 4, truncated. Because x(j) is the dump divided by 16, it is
the sum of the dump magnitudes over the dumps of S divided by 64, in units of
the chip samples.
The energy and the peak are compared with the 16-bit thresholds.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Energy
     - energy >= ``BURST_ENERGY``
   * - Peak
     - peak >= ``BURST_PEAK``, 8 C > 5 S, 4 |H1| >= C and 4 |H2| >= C, and
       for N of 256 and 512 every segment passes
   * - Missing
     - energy or peak check fails
   * - Good
     - both pass and mth_carrier did not report a clipped burst

A start that lies within the window fills the window of its lag, so C is
about S and each half about C / 2, and its segments follow the code. A start
outside the window is found, if at all, on a sidelobe or on a repeat of the
first 64 chips. A sidelobe leaves part of the window of its lag empty, which
takes one half below C / 4 or C below 5 S / 8. In codes of 256 and 512
chips, A of 64 recurs at chip 128 (and at 256 and 384 in 512 chips), and
the chips that follow each repeat differ in sign from those that follow chip
63, so a segment fails. Worked on the dumps of every code, every W' and
every whole or half-chip start, without noise (``model_timing_starts``), a
start inside the window gives C / S of 0.98 or more, and every start at
least one chip outside it that passes the half and segment tests gives C / S
of at most 0.38. The segment
test needs the carrier to turn by less than a quarter turn over 64 chips,
which holds for IF offsets below 234 kHz.

Measured start
--------------

The measured start M of a good burst is, in samples after the launch:

.. list-table::
   :header-rows: 1

   * - Case
     - M
   * - L = 0 (aligned)
     - ``o_ref_delay`` + 8 W' + clamp(offset, -3, +3)
   * - L = +1 or -1, and the magnitude at L = 0 at least half the peak
     - ``o_ref_delay`` + 8 W' + 4 L
   * - Other L
     - ``o_ref_delay`` + 8 W' + 8 L

The half-chip step stops the search from alternating between two lags when
the start lies near the middle of two chips. The offset is clamped because
the detector overstates offsets beyond about two samples. The error of the
burst is e = M - ``MOD_DELAY`` - d, against the loop state at the time of the
decision.

Loop rules
----------

One burst is decided when its search, its segment test and the result of
mth_carrier are all in, and its state update follows five clocks later.

.. list-table::
   :header-rows: 1

   * - Burst
     - Update
   * - Missing, energy check passed
     - Miss count + 1. When it reaches ``SEARCH`` [27:24], timing unlocks
       and the count returns to 0. A limit of 0 never unlocks.
   * - Missing, energy check failed
     - Nothing.
   * - Clipped
     - Nothing.
   * - Good, locked, abs(e) > ``SEARCH`` [23:16] samples, or a B that took
       its A's delay and window
     - Jump: unlock, d = M - ``MOD_DELAY``, miss count 0.
   * - Good, locked, aligned, no jump
     - d = d + (e >>> ``LOOP`` [11:8]), miss count 0.
   * - Good, locked, not aligned, no jump
     - d = d + e, miss count 0. The burst is published as a jump.
   * - Good, unlocked
     - d = M - ``MOD_DELAY``, miss count 0. Timing locks when the burst is
       aligned and abs(offset) <= 1 sample.

A missing burst therefore never takes the jump test, and a bad burst leaves
the delay as it was. While locked the loop is of first order, so a start that
drifts by r samples per burst is followed with a lag of about r * 2^g samples,
g being ``LOOP`` [11:8]. The jump tolerance must exceed that lag, or the drift
is taken for jumps. Unlocking keeps d, so the wide search is centred on the
last start, and it leaves the frequency of mth_carrier untouched.

mth_carrier wipes the code on the predicted chip grid, so the launch phase of
a burst found at L other than 0 comes from a grid off its code. Every good
burst that is not aligned while timing is locked is therefore published with
the jump flag, whatever the jump tolerance, and its pair is discarded under
event 6. Only the loop update of the table tells a jump beyond the tolerance
from a start moved within it. While timing is unlocked the pair of the burst
is discarded anyway, because its A was launched unlocked or a burst before
it unlocked timing.

A code start that leaves the search window gives bursts without a peak (see
"Coarse correlator"), locked or unlocked. Those whose energy check passes,
which needs part of the code in the window of the winning start, count as
misses, and timing unlocks after ``SEARCH`` [27:24] of them. Timing therefore
never locks on a start that is not the code's. The energy is taken over the
window of the start found, so a start anywhere within the search window
passes the energy check of a burst that a start at the prediction passes.
When the start comes back into the window, the next good burst locks timing
again, or moves it there with a jump.

``o_verdict_update`` is 1 for a good burst without a jump that is aligned
while locked, or that locks timing.

Held delay
----------

With H the held delay and h the hysteresis ``LOOP`` [14:12], H becomes R,
the tracked start rounded to the nearest sample, in the clock after
abs(P - H) exceeds h samples. The whole value is held, so the chip count and
the decimation phase that the sensing DDCs take from it never split. H is 0
at reset and takes R within three clocks. ``o_track_delay`` is H.

Timing
------

The verdict leaves 7 clocks after the last of its inputs (search, the
segment test for N of 256 and 512, result of mth_carrier), and mth_carrier
publishes the burst in the next clock. The segment test ends with dump 2W' +
64m + 63 of its last segment m, which for W' of at most 63 comes 65 chips or
more before the on-time dump of chip N - 1, so it never sets the time of the
verdict. The search ends about 8 (W' + 64 - N) + 10 clocks after the on-time
dump of chip N - 1 when that is positive. Counted from the clock in which the
reference DDC emits chip N - 1, the burst is therefore published after at
most 80 clocks, reached at W' = N - 56, and after at most 74 clocks when W'
is smaller. Both figures hold at every code length, because W' never exceeds
N - 56, and they do not depend on where the code starts.

The first bin of a shot reaches mth_pair 104 clocks after the sensing DDCs
emit chip N - 1 (mth_derot page), and mth_carrier must publish within
``BURST_LATENCY`` (96) clocks of that clock. The reference lane may
therefore run at most 16 samples behind the sensing lanes. The held delay
and the prediction follow the same loop state, and H takes R whenever the
tracked start leaves the hysteresis band, so at every launch R lies within
h samples of the H that the record copies. An A therefore runs at most 7
samples behind its sensing lanes. A B runs at most 16 samples behind with
its own prediction and at most 7 with its A's. The worst publication is 96
clocks after the sensing DDCs emit chip N - 1, which leaves 8 clocks
before the first bin. This holds in both variants, at every code length, locked or
unlocked, and for every start that the windows and the jump tolerance
allow. A reference lane ahead of its sensing lanes only publishes earlier.

Assumptions
-----------

The reference burst of a shot and its verdict must finish before the next
launch. This holds when ``MOD_DELAY`` + 8 (N + W') plus about 100 clocks is
below the grid period. The first launch after reset must come at least
three clocks after it, once H has taken R.

Verification
------------

The unit is tested together with mth_carrier and the reference mth_ddc in
``dv/unit/refpath`` (see the mth_carrier page for the model and the
figures).

.. list-table::
   :header-rows: 1

   * - Make target
     - Case
     - Result
   * - ``refpath_acquire_64``
     - 200 acquisitions from reset at 64 chips
     - Code-start error 0.015 samples std (0.002 chip), locked after 4
       bursts at most
   * - ``refpath_acquire_512``
     - 60 acquisitions from reset at 512 chips
     - Code-start error 0.012 samples std (0.0015 chip), locked after 4
       bursts at most
   * - ``refpath_ramp``
     - Modulator delay ramp of 24 samples (3 chips) over 480 shots, timing
       gain 2, hysteresis 2
     - 11 steps of the held delay, each to the nearest sample of the start,
       never more than 2.15 samples from it, no flag
   * - ``refpath_reacquire``
     - Start moved 6 chips outside a 2-chip locked window, then a 2-chip
       jump inside it
     - 4 bursts missing, unlocked at the 4th, locked again 3 bursts later
       with the frequency kept. Jump flagged, locked again at the next burst
   * - ``refpath_step``
     - Start moved one chip while locked, jump tolerance 16 samples
     - Published as a jump, timing still locked, held delay moved to the
       new start at once
   * - ``refpath_grid_outside``
     - Start moved 5 chips earlier, then back to 5 chips outside a locked
       window of W' = 3 (R of 24), reset thresholds
          - 16 bursts missing with C / S at most 0.086,
       unlocked at the 4th miss, locked again once the start is back; the
       other launch phases within 0.001 turn
   * - ``refpath_grid_tolerance``
     - Step of 16 samples later at a tolerance of 52, and of 8 earlier at
       a tolerance of 9
     - Both published as jumps with timing locked, held delay at the new
       start at once
   * - ``refpath_bad_bursts``
     - Missing and clipped bursts while locked
     - Flags as injected, delay and frequency unchanged, no jump
   * - ``refpath_steps_later_64``, ``refpath_steps_later_512``
     - Start on whole chips at ``MOD_DELAY`` 64, then a step of 1 to 8 chips
       later at an A launch, one run per step
     - Every shot as the loop rules give. The B took its A's delay and
       window from 3 chips on, and timing locked at the B up to 2 chips
       and at the next A beyond
   * - ``refpath_steps_earlier_64``, ``refpath_steps_earlier_512``
     - As above from ``MOD_DELAY`` 72, steps earlier
     - Every shot as the loop rules give, every B with its own prediction
   * - ``refpath_start_64``, ``refpath_start_512``
     - ``MOD_DELAY`` and start of 96 to 128 samples from reset
     - Every shot as the loop rules give. The first B took its A's delay
       and window, and timing locked at the second A
   * - ``refpath_sidelobe_64``
     - Start moved 45 chips later at an A for four pairs while locked at
       W' = 8, then back, IF offset -98 kHz, reset thresholds
     - Every shot as the loop rules give, the 8 bursts outside the window
       missing on the C / S test (C / S at most 0.60, the smaller half at
       most 0.01 of C), unlocked at the 4th and locked again at the first
       burst back
   * - ``refpath_sidelobe_sweep_64``
     - As above for steps of 33 to 64 chips later, one run per step
     - Every shot as the loop rules give, every burst outside the window
       missing with the energy check passed (C / S at most 0.89, the
       smaller half at most 0.04 of C) and every run unlocked at the 4th
   * - ``refpath_repeat_256``
     - ``MOD_DELAY`` 1088, start 128 chips earlier (64 samples after the
       launch) while locked at W' = 8, IF offset 99 kHz, then 128 chips
       later
     - Every shot as the loop rules give, the earlier bursts missing on the
       segment test (C / S at most 0.90), unlocked at the 4th and locked
       again at the first burst back, and the later ones missing on the
       energy check with timing still locked
   * - ``refpath_repeat_512``
     - ``MOD_DELAY`` 3136, starts 128, 256 and 384 chips earlier while
       locked at W' = 8
     - As the earlier run at 256 chips, with C / S at most 0.89
   * - ``refpath_outside_unlocked``
     - From reset with the start outside the unlocked window for 12 bursts:
       45 chips later at 64 chips, 128 chips earlier at 256 chips and 384
       chips earlier at 512 chips
     - Every shot as the loop rules give, never locked outside the window,
       locked at the first burst back
   * - ``refpath_code_end_64``
     - ``SEARCH`` 0x0402_0505 (W' = 5), ``MOD_DELAY`` 600, start 66 chips
       before the prediction so that the last 3 chips of the code fall on
       dumps 0 to 2, 20 dB, IF offset +100 kHz, reset thresholds, 200
       bursts from reset after a first pair beyond the reset window
     - Every burst missing on the peak or C / S test with the energy check
       passed (C / S at most 0.31), and timing never locked
   * - ``refpath_late_in_window``
     - ``SEARCH`` 0x0402_083F (unlocked W' = 63), from reset at 256 chips
       (``MOD_DELAY`` 1088) and 512 chips (3136), start 62 chips after the
       prediction at 30 dB and 63 chips after it at 40 dB, reset
       thresholds, after a first pair searched at the reset ``MOD_DELAY``
     - Every shot as the loop rules give, the A of pair 1 and its B found
       at L = +62 or +63 with an energy of 9,498 to 10,066, and timing
       locked from the A of pair 2 on
