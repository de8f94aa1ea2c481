Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who were given only the requirements and the plan. Each finding below was
shown with a failing case. A second review of the plan added the cases S1 to
S6, and a review of the S back-end plan added R19 to R22. The last column
names the test or run that covers the finding.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A plain integrate-and-dump passes the fs/3 image. One chip's image
       outputs sum to H(0)(1 + e^(-j2pi/3)), so a noiseless reflector gave 81
       nonzero bins and Rayleigh bins about 135 mrad rms of phase error.
     - Serious
     - The dump weights its eight sample positions with fixed shift-add
       weights, solved together with the half-band taps for zero
       intersymbol and zero image response.
     - ``ddc_response``, ``ddc_golay`` (unit), ``top_reflector`` (top). Scatterers between chip
       boundaries are a known issue, see the mth_ddc page.
   * - R2
     - Quantizing only A breaks exact cancellation: a sidelobe of 3,003
       stored as 375 x 2^3 reads back as 3,000 and B adds -3,003. A Q1.15
       phasor cannot hold +1.
     - Serious
     - A and B pass the same normalize and quantize path with symmetric
       rounding, every upstream rounding is symmetric, and the phasor is
       Q2.14 so that +1 is exact.
     - ``pair_cancel`` (unit), ``top_reflector`` (top)
   * - R3
     - Restarting the grid every second loses a pair each second when the
       period does not divide the second.
     - Serious
     - One continuous grid from the origin PPS, A or B by the parity of the
       grid index, grid fields applied only at the origin.
     - ``timebase_grid`` (unit), ``top_launch_grid`` (top)
   * - R4
     - With two frames in flight the DMA can overwrite an unreleased slot.
     - Serious
     - One frame in flight. A frame that meets a full ring or a previous
       frame awaiting responses is dropped at its start and counted.
     - ``dma_ring_full`` (unit), ``top_ring_full`` (top), ``make formal`` ring proof
   * - R5
     - A mid-frame drop leaves a partial burst in the FIFO, which the next
       frame completes into the dropped slot.
     - Serious
     - On a mid-frame drop the FIFO write pointer returns to the start of
       the burst not yet issued.
     - ``dma_overflow`` (unit), ``top_fifo_overflow`` (top)
   * - R6
     - S table writes race the previous B still in mth_pair and mth_phase.
     - Serious
     - Commit reads 1 until the bank is active and the old epoch's last shot
       has left mth_phase, in S until its sensor walk has ended.
     - ``regs_boundary``, ``regs_s_meet`` (unit), ``top_s_commit``,
       ``top_s_drain_write`` (top)
   * - R7
     - A staging write after commit bypasses the range check.
     - Serious
     - Staging writes are refused with SLVERR while commit is pending.
     - ``regs_slverr``, ``regs_commit`` (unit), ``top_registers`` (top)
   * - R8
     - Hysteresis on the fraction alone splits the decimation phase from
       the whole-chip delay at the 7-to-0 wrap, one chip early.
     - Serious
     - The delay is held in samples with hysteresis on the whole value.
     - ``refpath_ramp`` (unit), ``top_delay_drift`` (top)
   * - R9
     - A sample-by-sample frequency aid and a loop phase read at burst end
       miss the 2 kHz and 10 mrad targets at 64 chips.
     - Serious
     - Cross product of two code-wiped 32-chip half sums for frequency, and
       the argument of the coherent code-wiped sum for the launch phase.
     - ``refpath_acquire_64``, ``refpath_acquire_512`` (unit)
   * - R10
     - Word-per-sample pair storage needs 117 macro bits per fiber bin.
     - Serious
     - 13 samples packed into a 312-bit row across eight 2048x39 macros.
     - ``make synth``: 72 macros of 2048x39 for 65,536 fiber bins, 87.75
       macro bits per fiber bin
   * - R11
     - The decimation phase drifts between A and B when the period is not a
       multiple of 8.
     - Minor
     - Dumps realigned per shot to launch plus held delay.
     - ``ddc_realign`` (unit), ``top_launch_grid`` with a period of 3 modulo 8 (top)
   * - R12
     - The first g outputs of a frame paired with the previous pair's bins.
     - Minor
     - Outputs b = 0 to bins - g - 1, and bins not above the gauge refused at
       commit.
     - ``phase_gauge`` (unit), ``regs_commit`` cause 3 (unit)
   * - R13
     - At gauge 16 the delay store reads and writes one entry in one clock.
     - Minor
     - Read ahead of the write, with an assertion in the RAM wrapper.
     - ``phase_gauge`` (unit) and the assertion in ``mth_ram_1r1w``
   * - R14
     - A clipped A was counted twice, as a bad burst and as a B without A.
     - Minor
     - One cause per pair, the lowest event number.
     - ``pair_rules`` (unit), ``top_bad_burst`` (top)
   * - R15
     - A missing burst made timing re-acquire.
     - Minor
     - A bad burst skips the jump test.
     - ``refpath_bad_bursts`` (unit), ``top_bad_burst`` (top)
   * - R16
     - Write error responses were not counted.
     - Minor
     - A counter and a sticky interrupt status bit.
     - ``dma_error`` (unit), ``top_write_error`` (top)
   * - R17
     - Reset of the block mid-burst leaves the memory waiting for beats.
     - Minor
     - The specification resets the interconnect and memory with the block,
       and the reset test does so.
     - ``dma_reset`` (unit), ``top_reset`` (top)
   * - R18
     - Wide multipliers and CORDIC from unnormalized inputs.
     - Minor
     - Normalize ahead of the multipliers in mth_pair and mth_phase.
     - ``pair_random``, ``phase_random`` (unit)
   * - S1
     - Locked timing with a narrow window never finds a code start that
       moved outside it: every burst is classed missing, loops hold, every
       pair is discarded for ever.
     - Serious
     - After a set number of consecutive bursts with energy and no peak,
       timing unlocks and widens its search, keeping the frequency. A timing
       jump re-acquires.
     - ``refpath_reacquire`` (unit)
   * - S2
     - Unwrap state survives a change of ``BIN_OFFSET`` or of the enabled
       fibers, so indices come to mean other places.
     - Serious
     - The layout epoch also counts changes of ``BIN_OFFSET`` and
       ``FIBERS``, and every index is initialized on the first pair after
       it changes.
     - ``unwrap_layout`` (unit), ``regs_commit`` (unit, layout epoch)
   * - S3
     - The leaky high-pass stops leaking below 2^K and leaves a positive
       offset of up to 2^K LSB.
     - Serious
     - A dithered leak that averages acc / 2^K for both signs, with no
       added state bits.
     - ``unwrap_highpass`` (unit)
   * - S4
     - Launch spacing checked against the bin window lets an echo from two
       periods back fold into the window.
     - Serious
     - A configured fiber round trip, at least ``BIN_OFFSET`` + ``BINS``,
       replaces that sum in the scheduler and the commit check.
     - ``timebase_skip``, ``regs_commit`` cause 5 (unit)
   * - S5
     - A commit made while no shots are launched never completes, and the
       staging bank stays locked.
     - Serious
     - While not running a pending commit applies at once and completes when
       nothing of the old epoch is in flight.
     - ``regs_boundary`` (unit)
   * - S6
     - The S lag table cannot express many sensor pairs that the
       requirements allow (lags beyond 16 reflectors, two sensors ending on
       one reflector).
     - Serious
     - A sensor table with two reflector indices per sensor. The summed
       reflectors of a B shot are stored, and the table is walked when the
       B window ends.
     - ``phase_s_reference`` (unit), ``top_s_strain`` (top)
   * - R19
     - A mark count kept from bitmap writes disagrees with a window that a
       commit shortens, so sensors past the new window read sums of an older
       pair with no flag.
     - Serious
     - mth_pair counts the marks of each fiber as the A shot streams,
       saturating at 512, and that count bounds the walk. An index not
       below it gives the invalid word.
     - ``pair_s_edges``, ``phase_s_marks`` (unit), ``top_s_marks``,
       ``top_s_sensors``, ``top_s_window`` (top)
   * - R20
     - A running mark count over a bitmap RAM that is not reset depends on
       what the RAM held before reset.
     - Serious
     - No mark count is kept in mth_regs. The bitmap is undefined after
       reset and the host writes the whole window.
     - ``regs_s_reset`` (unit), ``top_s_tables``, ``top_s_reset`` (top)
   * - R21
     - At 20 kHz with 512 chips the walk of a pair runs past the next A
       launch, where a disabling commit makes the fiber inactive, so a
       table rewrite lands mid-walk. A staged fiber can also be written past
       512 marks while its commit is pending.
     - Serious
     - While a commit is pending, table writes are refused for fibers of
       the staging bank and of the bank it replaces, and marks saturate in
       mth_pair.
     - ``regs_s_guard`` (unit), ``top_s_commit``, ``top_s_drain_write``,
       ``port_s_tables`` (top)
   * - R22
     - Enabled fibers with empty bitmaps give no reflector sum, so no walk,
       no frame and no drop, and a commit waits for ever.
     - Serious
     - The walk starts when the B window ends, whether or not a bin was
       marked, and a frame with no sensors is its header.
     - ``pair_s_edges``, ``phase_s_counts`` (unit), ``top_s_empty`` (top)

Laser phase-noise cancellation
------------------------------

The plan of the laser correction was reviewed in the same way, from the
requirements and the plan alone (L1 to L5). The double-precision study of
the correction (Architecture, "Laser phase-noise cancellation: model
study") and the working of its fixed-point design added L6 to L13, and
the measurements of the block added L14.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - D at 1.8 kHz has a period of 4 mod 8, so the aux dump interval before
       chip 0 is 12 samples. A loop that assumes 8 misses 5.2 mrad at chip 0
       of every shot with a +100 kHz beat, and the sum turns the biased
       residual into a 25 to 50 kHz ramp that breaks the isolated-reflector
       invariant.
     - Serious
     - The prediction advances by the clocks since the previous aux chip.
     - ``laser_realign`` (unit), ``top_laser_realign`` (top)
   * - L2
     - A loop of about 1 kHz takes the laser frequency noise below it for
       bias, so about 20 % of the A/B difference stays at 10 km and none is
       corrected at 55 km.
     - Serious
     - The bandwidth is a bank field, the interface page gives the rule
       s >= log2(75 ``ROUND_TRIP``) (Bn at most 0.005 / round trip) and the
       range over which the targets hold.
     - ``make laser-full-range`` (full D range in the double-precision
       model), ``model_laser_study``
   * - L3
     - The transmit-time term does not cancel on Rayleigh scatter and leaves
       integrated sidelobes near -22.5 dB at 5 kHz, so the correction gains
       about 7 dB there, not 20.
     - Serious
     - The 20 dB target is measured on reflectors more than N chips apart.
       The interface page states the Rayleigh reduction and floor of the
       double-precision model, and the bit-true chain is held within 1 dB
       of that reduction.
     - ``model_laser_study``, ``model_laser_bit_true``
   * - L4
     - A tracker that is not locked scrambles the pair, and a narrow loop
       cannot pull in +-100 kHz.
     - Serious
     - A frequency aid acquires the offset, and a pair whose A launched
       while the tracker was unlocked is not corrected and is flagged.
     - ``laser_aid`` (unit), ``top_laser_acquire`` (top)
   * - L5
     - The D header leaves about 12,000 clocks before an aux clip at B chip
       1,500, so it cannot carry the verdict.
     - Serious
     - A trailer word after the last output carries the verdict in both
       variants, and the slot-size check counts it.
     - ``dma_trailer`` (unit), ``top_laser_clip_late`` (top)
   * - L6
     - An aux beat at fs/6 folds the laser phase noise at fs/3 into every
       aux chip (1.9 mrad rms at 5 kHz), and the running sum integrates it
       to 20 mrad over 80 chips. S reflectors reach 17.8 dB, not 20.
     - Serious
     - Release 1.2 moves the aux beat to fs/4 with an mth_ddc of its own
       (see L15). The S target is still missed and listed as a known issue.
     - ``model_laser_target_s``, ``top_s_laser_target``
   * - L7
     - The two reflectors of a D gauge-16 product lie 16 chips apart, inside
       a 64-chip code, so their transmit-time sidelobes stay. An ideal aux
       lane reaches 11.3 dB.
     - Serious
     - None, the target cannot be met with 64-chip codes. Listed as a known
       issue.
     - ``model_laser_target_d``, ``top_laser_target``
   * - L8
     - A frequency aid over a few shots leaves about 150 Hz set by the
       laser's own noise, outside the lock-in range of a narrow loop (about
       0.42 Bn). Without a wider stage the narrow loop did not settle.
     - Serious
     - The aid averages 16,384 chips, a wide stage at 16 times the
       bandwidth runs for 2^(s+1) chips, then the narrow loop.
     - ``laser_aid`` (unit), ``top_laser_acquire`` (top)
   * - L9
     - The aux noise summed from the code start differs between A and B. At
       full D range and 60 dB per chip it moves Rayleigh outputs by 132 mrad
       rms without any laser.
     - Serious
     - The interface page states the floor at 60, 70 and 80 dB per chip.
     - ``make laser-full-range``
   * - L10
     - A skipped aux chip loses the laser change over it for the rest of the
       shot, and the frame does not tell.
     - Minor
     - The trailer counts the skipped chips of each window, and the pair is
       DEGRADED when the correction is enabled.
     - ``laser_skip`` (unit), ``top_laser_dropout``,
       ``top_laser_clip_late`` (top)
   * - L11
     - tau_a of 7 samples with G = 8/7 doubles the error, because increments
       over 7 samples taken every 8 do not sum to the laser change.
     - Minor
     - The targets hold at one chip, and G scales the sum for tau_a within
       +-10 %.
     - ``top_laser_tau_short``, ``top_laser_tau_long`` (top)
   * - L12
     - With the correction on, the residual of a noiseless aux beat still
       holds the rounding of its 16-bit phase, whose sum rotates chips of A
       and B differently, so exactly one nonzero bin cannot be promised.
     - Minor
     - The interface page bounds the other bins at 1e-5 of the reflector's
       power with the correction on.
     - ``top_laser_realign`` (top)
   * - L13
     - An integrator that truncates its small increments leaves a mean
       residual (about 1.5 mrad at s = 22 with 2^-56 steps), which the sum
       turns into a frequency ramp over the shot.
     - Serious
     - Every loop increment is exact: the frequency has 54 bits, turns per
       chip times 2^61, so the integrator drives the mean residual to 0.
     - ``laser_track`` (unit)
   * - L14
     - The held frequency follows the receive-time laser frequency at the
       reference tap, which the correction removes from the sensing chips,
       so the derotation turns every product of a corrected pair by a
       random ramp. The block reached 5.1 dB at ``top_laser_target`` and
       2.8 dB at ``top_s_laser_target``. Correcting the reference chips by
       the same angle was built and measured and not kept, because the
       reference then follows the transmit-time wander across the burst
       (31 kHz rms against 13 kHz at 5 kHz over a 64-sample tap).
     - Serious
     - A corrected pair holds an average of the burst frequencies in
       place of the latest estimate. Release 1.1 used a fixed exponential
       average of 64 bursts, and release 1.2 a first-order average with a
       shift in the bank (see L17).
     - ``refpath_average``, ``timebase_held_average`` (unit),
       ``top_laser_target``, ``top_s_laser_target``,
       ``top_laser_strain``, ``top_s_laser_strain`` (top)

Laser correction, second round
------------------------------

The plan of the second round (the fs/4 aux lane, the settled average and
the APPLIED bit of the shot record) was reviewed from the requirements and
the plan alone, in the same review as the later features of output
decimation, event triggers, frequency-diverse probes and PTP time. Its
laser findings are L15 to L17.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L15
     - S has no aux DDC of its own. An fs/4 mixer in fiber 7's mth_ddc turns
       fiber 7's 80 MHz IF to -40 MHz, a third of a turn per chip, while the
       correction is off, and an aux lane left at fs/6 keeps the S sensors
       below 20 dB in the model.
     - Serious
     - The aux lane has an fs/4 mth_ddc of its own in both variants. In S it
       sits on lane 8 beside fiber 7's fs/6 instance, with the same launch
       and held delay, and commit check 11 still refuses fiber 7 while the
       correction is enabled.
     - ``ddc_fs4_response``, ``ddc_fs4_golay`` (unit),
       ``top_s_laser_off``, ``top_laser_off``, ``top_s_laser_target`` (top)
   * - L16
     - The held-frequency choice and APPLIED read the tracker's lock in
       different clocks. When the tracker locks in an A launch clock, the
       timebase holds the raw burst frequency (12.8 kHz rms off at 5 kHz)
       while mth_laser applies the angle and reports a clean pair, 214 mrad
       off at 160 chips.
     - Serious
     - APPLIED is one bit of the shot record, formed once from the clock
       before the A's launch clock. The held frequency and mth_laser both
       take it, and an assertion ties the trailer's APPLIED to it. A B
       without its A holds the loop values of its own launch and is not
       corrected.
     - ``timebase_apply_clock``, ``timebase_b_without_a``,
       ``laser_apply``, ``laser_apply_random`` (unit),
       ``top_laser_lock_edge``, ``top_laser_b_without_a`` (top)
   * - L17
     - A long average starts from one burst and is never marked unsettled.
       With shift 10 in S at 20 kHz, a lock after 355 bursts leaves a 9.0 kHz
       seed error, 152 mrad at 160 chips, on pairs reported as applied for
       about 0.25 s, and a floored step leaves a 29 Hz bias.
     - Serious
     - The average is a cumulative mean up to 2^k updates, keeps 15 fraction
       bits and rounds symmetrically, and no pair is corrected before it has
       2^k updates. Those pairs are DEGRADED and counted.
     - ``refpath_average_shift``, ``refpath_average_count`` (unit),
       ``top_laser_settle``, ``top_s_laser_frames``, ``port_settled`` (top)

Output decimation
-----------------

The plan of output decimation was reviewed in the same review as the laser
correction's second round. The review's E1 and E6 concern it and keep their
ids here. Its E2 to E5 concern event triggers.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A change of spatial decimation alone does not re-initialize.
       Committing K = 4 over K = 1 makes output 50 the sum of products 200 to
       203, compared with the stored phase of bin 50, so every accumulator
       takes a random offset for good.
     - Serious
     - ``DECIMATE_BINS`` and ``DECIMATE_PAIRS`` are layout fields, and so is
       ``UNWRAP.ACCUMULATE`` while M is above 1, because the accumulator
       field then holds the boxcar.
     - ``regs_decimate``, ``regs_s_decimate`` (unit),
       ``top_decimate_bins_commit`` (top)
   * - E6
     - The decimated trailer does not fit one word. At M = 256 the pair
       counts and the skip sums need 44 bits.
     - Serious
     - A second trailer word when M is above 1, with the grid pairs of the
       span and the counts of applied and degraded pairs. Commit check 8
       counts both words.
     - ``dma_trailer_span``, ``pair_decimate`` (unit),
       ``top_decimate_pairs_256``, ``top_s_decimate``, ``port_decimate``
       (top)

Event triggers
--------------

The plan of the event triggers was reviewed in the same review as output
decimation. Its findings keep the review's ids E2 to E5.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E2
     - Record groups of consecutive pairs overlap. Pairs end 5.6 us apart
       while the responses of a group can take 8 us. If the group of pair p
       fails and that of p + 1 is written behind it, publishing p + 1
       publishes the failed records of p or hands them to the host as those
       of p + 1.
     - Serious
     - The frame rule: a group is written only when no earlier group awaits
       responses, and the allowance is 0 while the buffer is held.
     - ``dma_event_error`` (unit), ``top_event_error`` (top), the
       ``dma_events`` runs of ``make formal``
   * - E3
     - Outputs disarm when their record is not kept. With 64 records of a
       passing vehicle, a pump at bin 3,000 that triggers in the same pair is
       only counted, disarms and never re-arms while it runs.
     - Serious
     - Admission is decided in the read-modify-write from an allowance taken
       at the pair's first output, and a trigger beyond it stays armed.
     - ``unwrap_trigger_limit``, ``unwrap_s_trigger_limit`` (unit),
       ``top_event_limit``, ``top_s_event_limit`` (top)
   * - E4
     - The trigger fires on an increment from a faded phase. A faded output
       1.5 rad off at pair p gives ``|d|`` of 3,900 at p + 1.
     - Minor
     - A faded output disarms without a record and re-arms only on a clear
       pair with 2 ``|d|`` below the threshold.
     - ``unwrap_trigger_fade``, ``unwrap_s_trigger_fade`` (unit),
       ``top_event_fade`` (top)
   * - E5
     - A threshold change re-initializes every output when the thresholds
       are guarded like the S tables, because two commits that change the
       fibers are needed.
     - Minor
     - Threshold writes are accepted at any time, one entry per host word,
       and the order within the pair in progress is free and stated.
     - ``unwrap_trigger_threshold_write``,
       ``unwrap_s_trigger_threshold_write``, ``regs_threshold`` (unit),
       ``top_event_threshold_write`` (top)

Write channels and laser lock
-----------------------------

The changes that let the write data of a burst go ahead of its address and
make the laser lock wait for the narrow loop were reviewed before design
work. Their findings keep the review's ids W1 to W6. W7 is the port rule
that earlier releases listed as a known issue, and that this change removes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W7
     - An AXI4 slave may take an address only after some or all of its
       write data. With the first write beat presented only after
       ``awready``, a slave that waits for ``wlast`` before it raises
       ``awready`` never gets a beat, and the first frame hangs.
     - Serious
     - The W side of a burst starts in the clock its address is raised, and
       the data of a later burst never pass an earlier address. The
       interface page states the order of AW, W and B and accepts both
       slave orders.
     - ``dma_*_first_beat``, ``dma_*_last_beat``, ``dma_*_mixed`` (unit),
       ``top_w3_last_beat`` (every address after its last beat),
       ``top_frames_order`` and the other ``*_order`` cases (top),
       ``port_frames_order`` (top, also on the synthesized netlist), the
       ``dma_ring`` and ``dma_events`` runs of ``make formal`` with a slave
       that may hold ``awready`` until ``wlast``
   * - W1
     - A commit from ``LASER.BANDWIDTH`` 12 to 15 leaves the lock set, so the
       next A is corrected with no dwell at the new setting. A commit from
       ``LASER_AVERAGE.SHIFT`` 4 to 10 is settled at once with a 16-update
       average.
     - Serious
     - A change of the active bandwidth, the enabling commit included,
       clears the lock and restarts the dwell, and the A at that boundary
       is not applied. On a change of the shift the update count restarts
       at the smaller of its value and 2^min(old, new), and SETTLED waits
       for the launch that restarts it.
     - ``laser_dwell`` (unit), ``timebase_apply_clock``,
       ``refpath_average_shift`` (unit), ``top_laser_bandwidth_up``,
       ``top_laser_bandwidth_down``, ``top_laser_shift_up`` (top)
   * - W2
     - An aux bias step in the B window after an applied A launch corrupts
       the pair.
     - Minor
     - None needed. LOCK_LOST, and so DEGRADED, is set when the tracker is
       unlocked in any chip of either window.
     - ``top_laser_bias_step`` (a step in each window)
   * - W3
     - A raised burst has sent all its beats and waits for ``awready`` when
       the frame overflows. A rewind to the first burst not yet accepted
       leaves the read pointer past the write pointer, and every later frame
       is shifted by a burst.
     - Serious
     - A burst is issued when its address is raised, for the kind queue,
       the outstanding count, the FIFO reads and the rewind target alike.
       Assertions hold the raised bursts between the read and write
       pointers, the rewind on the end of the last raised burst and the
       fill within 0 to 128 beats.
     - ``dma_raised_overflow`` under each slave order (unit),
       ``top_w3_last_beat``, ``top_fifo_overflow_order`` (top)
   * - W5
     - The write-channel change and the split of mth_dma touch the same
       logic, so a split made first would be proved against the wrong file.
     - Minor
     - The change is made in the unsplit file, and the split is proved
       equivalent to that commit. Mutant rows follow their text.
     - ``make split-proofs``, the mutant rows m71, m72, m84, m88 and m89
   * - W4
     - The lock dwell alone may not reach the S target. The model gave 18.0 dB
       for a settled tracker, and the 20.9 dB of the block came from a window
       chosen after the results.
     - Serious
     - The double-precision model was run over exactly the pairs that the
       dwell rule corrects, with the block's held values, one cause at a
       time. The held frequency at the reset shift of 6 is the main cause,
       the loop width the second (architecture page, model study). The
       dwell is built in any case, and the S target case runs at
       ``LASER_AVERAGE.SHIFT`` 8 and measures every APPLIED pair.
     - ``make laser-study`` (part dwell), ``top_s_laser_target``
   * - W6
     - A 30-minute run on 8 cores does not bound a run on 2, and ``make -j2``
       does not limit tools that size their own parallelism.
     - Minor
     - Every build and proof takes its jobs from one limit, and CI prints
       the wall time of each phase. The run is measured on a clean clone on
       8 cores and on 2 under ``taskset -c 0,1``.
     - ``bash .ci/run`` (README, "Build and test")

Launch spacing and the chip grid of a burst
-------------------------------------------

Four faults of the released block were found with failing cases and
mended together. G2 was found while G1 was mended.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - G1
     - The first point of a new origin was never skipped, so after a
       resync or a set ENABLE it launched at any distance from the previous
       launch: inside an A or a B code (assertions in mth_pair_d and
       mth_laser), after a code while its bin window still took samples
       (the echoes of the new code in bins 19 to 24 of a B at 128 chips),
       or 88 clocks after an A, whose burst was then counted as missing.
       Two origins within one code left a shot uncounted.
     - Serious
     - Every point, the first of an origin included, is skipped when its
       launch would fire fewer than 8 * (``ROUND_TRIP`` + N + ``GUARD``)
       clocks after the previous launch that fired, of any origin, by
       launch clocks. The record marks the first launch of an origin and a
       B launched right after its own A, which pairing, timing and the
       laser unit use in place of pair numbers, so a B of a new origin
       never pairs with an A of an earlier one. The frame span restarts at
       the first launch of an origin.
     - ``timebase_origin_*``, ``timebase_two_origins``,
       ``timebase_enable_again`` (unit), ``pair_origin``,
       ``pair_s_origin`` (unit), ``top_origin_*``, ``top_s_origin_*``
   * - G2
     - A 512-chip code is launched and ENABLE cleared. A commit of N 64,
       ``ROUND_TRIP`` 64 and ``GUARD`` 16 applies at once, and the first
       point of the next origin falls 1,152 clocks after the old launch,
       inside its code, although it keeps the spacing of the active bank.
     - Serious
     - The spacing of the previous launch's own decision bounds the next
       launch as well.
     - ``timebase_origin_shrink`` (unit)
   * - G3
     - With the start 5 chips outside a locked window of 3 chips, the
       correlator took a sidelobe of a partial correlation for the peak,
       and the pair was kept with a B minus A launch phase 0.024 turns off.
     - Serious
     - The window of the winning start is checked for a whole code (see
       W1 to W4 below).
     - ``refpath_grid_outside`` (unit), ``top_grid_outside``,
       ``top_s_grid_outside``
   * - G4
     - With a jump tolerance of 52 samples and a step of 16 samples at an
       A, the burst was found two chips off its prediction, no jump, and
       the pair was kept with a B minus A launch phase of 0.389 turns,
       because mth_carrier wipes the code on the predicted grid.
     - Serious
     - Every good burst found off its predicted chip while timing is
       locked is published as a jump, whatever the tolerance, and its pair
       is discarded under event 6. The loop update is unchanged.
     - ``refpath_step``, ``refpath_grid_tolerance`` (unit),
       ``top_grid_tolerance``, ``top_s_grid_tolerance``

Code starts outside the search window
-------------------------------------

The burst checks of the block at the time judged a burst on the first 64
chips of its code and on absolute thresholds. Two faults were found with
failing cases, and the checks that mend them were reviewed in the same way
before their RTL was written, which found W3 and W4.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - W1
     - D, N 64, locked at W' 8, reset thresholds. The start moves 45 chips
       later. A of 64 correlates with itself 43 chips on at 13 over the 21
       chips in the window, so the A is found at L = +2 on that sidelobe, is
       a jump, and the B, 43 chips off the new prediction, is found aligned
       on a sidelobe of B of 64 and locks timing. The next pair is kept
       with bins and launch phases from a start 43 chips off its code.
       Steps of 39 to 48 chips fail in this way.
     - Serious
     - The winning start must also pass 8 C > 5 S, where S sums the
       magnitudes over its own window, and both of its half correlations
       must reach C / 4. A sidelobe leaves part of its window empty and
       fails one of them.
     - ``refpath_sidelobe_64``, ``refpath_sidelobe_sweep_64``,
       ``refpath_outside_unlocked`` (unit), ``top_sidelobe``,
       ``top_sidelobe_steps``, ``top_s_sidelobe``, ``model_timing_starts``
   * - W2
     - D, N 256, ``MOD_DELAY`` 1,088, locked. The start moves 128 chips
       earlier. Chips 128 to 191 of A and B of 256 are A of 64 again, up
       to sign, so both bursts are found aligned with full energy and peak,
       and the pair is kept 128 chips off its code. No ``BURST_ENERGY``
       rejects it.
     - Serious
     - In codes of 256 and 512 chips the 64-chip segments that follow the
       winning start (B of 64, and A of 64 in 512 chips) must be at least
       half as strong as C and turn with it, not against it. The chips
       after every repeat of the first 64 differ in sign. The search
       half-width is at most 63, so a start and its repeat 128 chips later
       are never in one search.
     - ``refpath_repeat_256``, ``refpath_repeat_512``,
       ``refpath_outside_unlocked`` (unit), ``top_repeat``,
       ``top_s_repeat``, ``model_timing_starts``
   * - W3
     - N 64, W' 5, 20 dB reference SNR, +100 kHz, reset thresholds, the
       start 66 chips before the prediction. With S taken over the last 57
       to 64 dumps of the window from a multiple of 8 on, the last chips of
       the code, in dumps 0 to 2, were left out of S, and about 1 % of the
       bursts passed 8 C > 5 S on noise, some at L = 0.
     - Serious
     - S runs over the window and the 1 to 8 dumps before it from a
       multiple of 8 on, so it holds every dump of the window.
     - ``refpath_code_end_64`` (unit), ``model_timing_starts``
   * - W4
     - N 256, unlocked half-width 63, reset thresholds, 40 dB, the start
       63 chips after the prediction. The energy was taken over the
       predicted code, which held one chip of it, so every burst failed the
       energy check, which changes nothing, and the start was never
       acquired.
     - Serious
     - The energy is taken over the window of the start found (S / 4).
     - ``refpath_late_in_window`` (unit), ``top_late_start``,
       ``model_timing_starts``
