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
