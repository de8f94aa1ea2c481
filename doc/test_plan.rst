Test plan
=========

The block is verified by self-checking unit and top-level testbenches, which
compare the RTL with models written from the specification. Each feature and
corner case of the requirements and of the interface specification is listed
below with the test cases that check it and the cover points that show it was
exercised. Case names are those of the ``test.mk`` files under ``dv/``. Cover
points are ``cover property`` statements named ``cover_*`` in the assertion
section at the end of the RTL module given in the last column. A condition
that involves module inputs is registered before it is covered, because the
simulator samples such terms after the clock edge when a harness changes the
inputs without evaluating the model first.

Coverage
--------

``make coverage`` rebuilds every test binary with line, branch and user
coverage in ``build/cov``, runs every case, merges the data and reports line
and branch coverage per file under ``rtl/`` and in total, and the hit count
of every cover point with the cases that hit it. It fails when lines or
branches are below 90% in total, or when a cover point named on this page is
never hit, unless it is listed under `Open cover points`_. It also names any
cover point that none of the cases listed with it has hit.

Code between ```ifndef SYNTHESIS`` and its ```endif`` holds only assertions
and cover points and is excluded. Every other exclusion is listed with its
reason in ``dv/coverage_waivers.txt``. Code that no test build elaborates
(the parts of variant S that are not built yet) has no coverage points and is
not counted.

The latest run of ``make coverage`` measured 100.0% of lines (976 of 976)
and 99.8% of branches (888 of 890), and hit every cover point on this page.
Every file under ``rtl/`` with coverage points reached 100% of its lines.
These branches were not reached:

.. list-table::
   :header-rows: 1

   * - File
     - Branch
     - Status
   * - ``mth_phase_vector.sv``
     - The magnitude held at its 16-bit maximum, which needs a magnitude that
       rounds up to 2^16.
     - Not reached by full-scale bins in the phase testbench either. No case
       is known that reaches it.
   * - ``mth_regs_check.sv``
     - The frame size of variant S.
     - Needs a build of the register testbench for variant S.

Timebase and launch grid
------------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Cases
     - Cover points (module)
   * - Grid points from the origin PPS, launch ``GRID_LAUNCH_DELAY`` after its
       point, a period that does not divide the second.
     - ``timebase_grid``, ``top_launch_grid``
     - (checked clock by clock by both cases)
   * - Golay A and B chips at 8 clocks per chip, acousto-optic gate high for
       exactly 8N clocks.
     - ``timebase_grid``, ``top_launch_grid``
     - (checked chip by chip by both cases)
   * - PPS one clock early, one clock late and missing, each failing one
       check, grid kept, lock regained at the next good edge.
     - ``timebase_pps``, ``top_pps_fault``
     - ``cover_pps_one_early``, ``cover_pps_one_late``,
       ``cover_pps_missing``, ``cover_lock_regained`` (mth_timebase)
   * - Reference tick spacing of 47 and 49 clocks and a missing tick.
     - ``timebase_ref``, ``top_ref_fault``
     - ``cover_ref_bad_spacing``, ``cover_ref_missing`` (mth_timebase)
   * - Grid point skipped when closer than 8 * (``ROUND_TRIP`` + N +
       ``GUARD``) to the previous launch, or when the earlier launch has not
       fired.
     - ``timebase_skip``, ``top_b_without_a``
     - ``cover_launch_skipped_spacing``, ``cover_launch_skipped_pending``
       (mth_timebase)
   * - ``CONTROL.RESYNC`` and clearing ``CONTROL.ENABLE`` stop the grid, also
       with a launch already decided.
     - ``timebase_skip``, ``timebase_resync``, ``top_launch_grid``
     - ``cover_launch_cancelled`` (mth_timebase)
   * - ``TIME_SECONDS_SET`` taken at the next wrap, ``TIME_TICKS`` read in
       the clock of a wrap.
     - ``timebase_resync``, ``regs_meet``, ``top_registers``
     - ``cover_seconds_set_at_wrap`` (mth_timebase),
       ``cover_ticks_read_at_wrap`` (mth_regs)

Registers and commit
--------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Cases
     - Cover points (module)
   * - Reset values, access types, unmapped addresses, reserved bits and
       ignored strobes, the register header.
     - ``regs_access``, ``top_registers``
     - (checked by both cases)
   * - Refused writes: launch delay floor, ring registers while enabled or
       busy, out-of-range values, staging writes while ``PENDING`` is 1.
     - ``regs_slverr``, ``top_registers``
     - ``cover_staging_write_refused`` (mth_regs)
   * - Each commit check alone, the first failed check named in ``CAUSE``.
     - ``regs_commit``, ``top_registers``
     - ``cover_commit_refused`` (mth_regs)
   * - Commit applied at a pair boundary while running and at once while
       stopped, ``PENDING`` held until the last shot of the old epoch has
       left mth_phase.
     - ``regs_boundary``, ``top_registers``
     - ``cover_commit_at_boundary``, ``cover_commit_while_stopped``,
       ``cover_drain_by_shot_done`` (mth_regs)
   * - Commit written in the clock of a pair boundary.
     - ``regs_boundary``, ``top_registers``
     - ``cover_commit_meets_boundary`` (mth_regs)
   * - Layout epoch when ENABLE rises in the clock of an apply.
     - ``regs_boundary``
     - ``cover_enable_meets_apply`` (mth_regs)
   * - Requests that meet: counter read in the clock of its increment,
       ``IRQ_STATUS`` cleared in the clock of its event, read and write in one
       clock, ``RING_CONSUMER`` written with a publication.
     - ``regs_meet``, ``regs_access``
     - ``cover_count_read_meets_increment``, ``cover_irq_clear_meets_event``,
       ``cover_read_waits_for_write``, ``cover_consumer_meets_frame``
       (mth_regs)

Reference path and loops
------------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Cases
     - Cover points (module)
   * - fs/6 mixer, half-band and chip dump at every phase, two dumps per chip
       on the reference lane, full scale and clipping, against the bit-true
       model.
     - ``ddc_response``, ``ddc_golay``, ``ddc_fullscale``, ``ddc_random`` and
       their ``ddc_ref_*`` twins
     - (checked sample by sample)
   * - Dump counter realigned at every launch, also inside a running dump
       and with no delay.
     - ``ddc_realign``, ``ddc_ref_realign``, ``ddc_random``
     - ``cover_realign_in_dump``, ``cover_launch_without_delay`` (mth_ddc)
   * - Acquisition from IF offsets within 100 kHz at 30 dB, residual
       frequency, launch phase and code start within the targets, every code
       length.
     - ``refpath_acquire_64``, ``refpath_acquire_128``,
       ``refpath_acquire_256``, ``refpath_acquire_512``,
       ``refpath_acquire_64_half``
     - (measured by the cases)
   * - Missing and clipped reference burst: pair discarded, frequency held.
     - ``refpath_bad_bursts``, ``top_bad_burst``
     - ``cover_burst_missing``, ``cover_burst_clipped``,
       ``cover_frequency_held`` (mth_carrier), ``cover_drop_missing``,
       ``cover_drop_clipped`` (mth_pair_rules)
   * - Timing unlocked after the miss limit (``SEARCH`` [27:24]) of bursts
       with energy and no peak, then re-acquired.
     - ``refpath_reacquire``
     - ``cover_miss_limit_unlock``, ``cover_reacquire_after_miss_limit``
       (mth_timing)
   * - Code start moved by one chip inside the jump tolerance while locked:
       the whole error is taken at once, no jump.
     - ``refpath_step``
     - ``cover_step_not_aligned`` (mth_timing)
   * - Timing jump: pair discarded, timing re-acquires.
     - ``refpath_reacquire``, ``pair_rules``, ``top_delay_drift``
     - ``cover_timing_jump``, ``cover_reacquire_after_jump`` (mth_timing),
       ``cover_drop_jump`` (mth_pair_rules)
   * - Decimation phase chosen with hysteresis as the modulator delay drifts
       across chip boundaries.
     - ``refpath_ramp``, ``top_delay_drift``
     - ``cover_held_delay_moves`` (mth_timing)
   * - Half-chip step when the code start lies between two chips.
     - ``refpath_acquire_64``, ``refpath_acquire_128``,
       ``refpath_acquire_256``, ``refpath_acquire_512``
     - ``cover_half_chip_step`` (mth_timing)
   * - Launch phases and the pair phasor.
     - ``refpath_phasor``, ``top_pi_step``
     - (checked by both cases)

Sensing path
------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Cases
     - Cover points (module)
   * - Derotation of every lane against the unit model, D and S lane counts,
       and the symmetric output limit.
     - ``derot_d_random``, ``derot_s_random``
     - ``cover_output_limited`` (mth_derot)
   * - Golay correlation for codes of 64 to 512 chips, both correlations,
       and the latency from chip N-1 to the first bin.
     - ``golay_d_codes``, ``golay_s_codes``, ``golay_d_short_codes``,
       ``derot_golay_d_latency``, ``derot_golay_s_latency``
     - (checked sample by sample)
   * - A store in block floating point, B rotated by the phasor and added,
       an isolated reflector giving exactly one nonzero bin, store in flops
       and across several macro rows.
     - ``pair_cancel``, ``pair_random``, ``pair_flops_random``,
       ``pair_full_random``, ``top_reflector``
     - ``cover_initial_pair`` (mth_pair_rules)
   * - A B shot without its A, after reset and after a configuration
       change, an A without its B, a pair launched unlocked, and the lowest
       cause counted when several hold.
     - ``pair_rules``, ``pair_flops_rules``, ``top_b_without_a``
     - ``cover_drop_b_without_a``, ``cover_b_with_nothing_held``,
       ``cover_b_after_epoch_change``, ``cover_drop_a_without_b``,
       ``cover_drop_unlocked``, ``cover_several_causes`` (mth_pair_rules)
   * - Gauge of 1 to 16 bins, fibers disabled, fading flag.
     - ``phase_gauge``, ``phase_fade``, ``phase_random``
     - ``cover_gauge_16``, ``cover_gauge_1``, ``cover_one_fiber``,
       ``cover_faded_output`` (mth_phase_d)
   * - A phase step of exactly pi between shots.
     - ``phase_pi``, ``unwrap_pi``, ``top_pi_step``
     - ``cover_pi_step`` (mth_unwrap)
   * - Increments and the accumulated phase, the leaky high-pass, a new
       layout epoch restarting every bin, write-back deferred by a read.
     - ``unwrap_random``, ``unwrap_highpass``, ``unwrap_layout``,
       ``unwrap_s_random``
     - ``cover_highpass_accumulate``, ``cover_layout_restart``,
       ``cover_write_back_deferred`` (mth_unwrap)
   * - Unwrapped phase tracking an injected strain, datapath phase error
       against the double-precision model, frames word for word against the
       bit-true model.
     - ``top_strain``, ``top_phase_error``, ``top_frames``
     - (measured by the cases)

Frame ring
----------

.. list-table::
   :header-rows: 1

   * - Feature
     - Cases
     - Cover points (module)
   * - Frame format, padding, 256-byte bursts, at most eight outstanding,
       producer wrap at 2S.
     - ``dma_sizes``, ``dma_random``, ``top_frames``
     - ``cover_eight_outstanding``, ``cover_producer_wrap`` (mth_dma)
   * - Every complete pair gives exactly one published frame, in pair order,
       or exactly one count of events 10 to 12.
     - ``top_random``, ``top_bad_burst``, ``top_ring_full``,
       ``top_fifo_overflow``, ``top_write_error``, ``top_reset``
     - (checked by the cases)
   * - The ring never overwrites a frame the host has not released.
     - ``dma_ring_full``, ``dma_random``, ``top_ring_full``
     - (checked at every burst address)
   * - Ring full, or the previous frame awaiting responses, at frame start.
     - ``dma_ring_full``, ``top_ring_full``
     - ``cover_ring_full_at_start``, ``cover_previous_frame_waiting``
       (mth_dma)
   * - DMA FIFO full in mid-frame.
     - ``dma_overflow``, ``top_fifo_overflow``
     - ``cover_overflow_mid_frame`` (mth_dma)
   * - W channel stopped and released while beats are written, on the
       single-port FIFO.
     - ``dma_w_stall``
     - (measured by the case)
   * - Header-only frames (0 outputs) back to back.
     - ``dma_empty_frames``
     - (checked by the case)
   * - Write error response, frame not published.
     - ``dma_error``, ``top_write_error``
     - ``cover_write_error`` (mth_dma)
   * - Ring restarted when ENABLE rises while a frame is in flight, a header
       in the meantime dropped.
     - ``dma_reset``
     - ``cover_restart_waits_for_frame`` (mth_dma)

Reset
-----

Each reset is tested alone, in mid-traffic, with an access in the first clock
after it: ``timebase_reset``, ``regs_reset``, ``ddc_reset``,
``ddc_ref_reset``, ``derot_d_reset``, ``derot_s_reset``, ``golay_d_reset``,
``golay_s_reset``, ``dma_reset`` and ``top_reset``. The reset checks are
made by the cases and by the assertions, and have no cover points.

Not built yet
-------------

The S back end is not built, so these cases have no test yet. Each will get
one with the S reflector selection and sensor table.

.. list-table::
   :header-rows: 1

   * - Case
     - Planned check
   * - A fiber with a common reference reflector paired with 40 others, and
       two sensors that end on one reflector (design review S6).
     - Every sensor of the table gives its conj(x(first)) * x(second), in
       fiber and sensor order, against the model.
   * - A host rewrites the tables of a fiber right after a commit that
       disables it, at minimum launch spacing (design review R6).
     - The previous B is processed with the old tables, and ``PENDING``
       clears only after its last bin left mth_phase.
   * - A host write to the tables of a fiber enabled in the active bank.
     - SLVERR and no change.
   * - Host and datapath on one table RAM in the same clock.
     - The datapath wins and the host access completes in a later free
       clock.

Open cover points
-----------------

Every cover point named on this page is hit by the cases listed with it, so
none is open. A cover point that cannot be hit yet is listed here, in a table
of the cover point and the reason, and ``make coverage`` then reports it as
open instead of failing.
