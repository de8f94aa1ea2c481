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

Top-level testbenches
---------------------

The top-level cases of D (``dv/top``) and S (``dv/top_s``) and the
port-only cases (``dv/port``) share one environment
(``dv/common/env_base.h``). It holds the clock loop and reset, the PPS and
10 MHz sources with their faults, the converter lanes from the optics model,
the AXI4-Lite host, the write memory with its back-pressure and error
responses, and the choice of case by ``+test`` and ``+seed``. The memory
takes each address before its data unless ``+order`` asks for
``first_beat``, ``last_beat`` or ``mixed`` (the unit cases of mth_dma take
the same option). The D and S
cases add a host that commits banks, takes an origin at a PPS edge and polls
the frame ring (``dv/top/top_env.h``). The port-only cases judge every frame
from the write channels and the memory alone, so they also run on the
synthesized netlist.

The optics model (``dv/common/optics.h``) follows the block's own code bit
and acousto-optic gate. In the D layout lane 0 is the reference tap, lanes 1
and 2 carry fiber 0 (X and Y) and lanes 3 and 4 fiber 1. In the S layout
lane k carries fiber k - 1. Each sensing lane holds scatterers at whole or
fractional lags, either Rayleigh backscatter at every whole lag or discrete
reflectors, and a strain phase turns the scatterers of one fiber, or of all,
from a given lag on. The reference tap has white noise at the stated SNR per
converter sample and each sensing lane white noise of a stated rms. Samples
are rounded symmetrically about zero to 14 bits and clipped.

One laser feeds the probe and the local oscillator. Its phase phi is a
Wiener phase, and each clock adds a Gaussian step of variance
2 pi linewidth / fs. A lane sample at clock t beats the light that arrives
then against the local oscillator at t. The reference tap therefore sees
phi(t - D) - phi(t), with D the modulator delay (``MOD_DELAY``), and a
scatterer at lag L adds phi(t - D - 8L) - phi(t). The probe history holds the
laser phase of every clock and grows with the longest delay in use. Each case
sets its own linewidth, and ``+linewidth=N`` sets it for a whole run.

The aux lane (lane 5 in D, lane 8 in S) is dark unless a case lights it. It
then carries the beat of the interface specification ("Laser correction"),
A cos(pi t / 3 + phi(t) - phi(t - tau_a) + theta(t) + omega_a t), with
tau_a in samples (linear between clocks) and theta a bias with a constant
drift. Its white noise is set by the SNR per chip at the aux mth_ddc output,
which gives a chip of 3 A and 5.25 times the converter noise variance, so
sigma = A sqrt(9 / (5.25 SNR)). Clip bursts and dropouts scale the amplitude
over a span of samples. The aux noise has its own random generator, so
lighting the aux lane leaves every other lane unchanged.

.. list-table::
   :header-rows: 1

   * - Cases
     - Laser linewidth
   * - ``top_strain_laser``, ``top_s_strain_laser``, ``top_s_laser_strain``
     - 100 Hz
   * - ``top_s_random``
     - 300 Hz
   * - ``top_random``, ``top_s_frames``, ``top_s_laser_off``
     - 500 Hz
   * - ``top_phase_error``, ``top_phase_error_bins``, ``top_s_full_load``
     - 1 kHz
   * - ``top_frames``, ``port_frames``, ``port_settled``,
       ``top_s_laser_frames``
     - 2 kHz
   * - ``top_s_laser_target``, ``top_s_laser_offset``
     - 5 kHz
   * - Every other top-level and port-only case
     - 0
   * - ``refpath_*``
     - 100 Hz, seen by the tap over 20 samples (``+linewidth`` and
       ``+tap_delay`` of the unit testbench give other values)

Cases that compare frames with the bit-true model, or phases with the
double-precision model, give both the converter samples that the block saw,
so the linewidth only changes the scene they judge. Strain tracking is judged
against the injected strain. At a nonzero linewidth it therefore also
measures the laser phase noise over the lags of each output, and the A and B
shots of a pair no longer see the same laser phase, so part of the Golay
sidelobes stays in every bin.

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
has no coverage points and is not counted.

Each model writes its data to a file of its own when its final block runs,
and the points are then cleared, so that a case that builds the design
several times (``port_reset_states`` builds it 32 times) never reads the
counters of a deleted model. Cover points are judged by name and module,
because two units may use the same name (``cover_empty_walk`` in mth_pair_s
and mth_phase_s).

The latest run of ``make coverage``, in CI on a clean clone, measured 99.7%
of lines (1,620 of 1,625) and 99.8% of branches (1,267 of 1,270), and hit
all 112 cover points on this page. Two of the lines not reached are the
overflow branch of mth_dma_frame in the state that writes the first trailer word
(a FIFO that fills exactly when the trailer is due), and three are the
default item of the group state case of mth_dma_events, which lists every
state. Two of the three branches not taken are in mth_dma_frame, that overflow
and a clock without a beat in the state of the second trailer word's beat,
and one is in mth_laser. The
magnitude clamp of
``mth_phase_vector.sv`` is excluded, because the rounded magnitude cannot
exceed 65535 (the reason is in the waiver).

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
   * - The first point of a new origin tested against the previous launch
       that fired, of any origin, by launch clocks: inside an A and a B
       code, after a code within the spacing, ENABLE set again within the
       spacing, two origins within one code, a cancelled launch, launch
       delays that differ between origins, and a spacing shortened while
       the grid is stopped. Every launch clock, the skip count and the two
       record bits are compared with the rule.
     - ``timebase_origin_in_a``, ``timebase_origin_in_b``,
       ``timebase_origin_after_code``, ``timebase_enable_again``,
       ``timebase_two_origins``, ``timebase_origin_delay``,
       ``timebase_origin_shrink``
     - ``cover_first_point_skipped``, ``cover_first_launch_b``,
       ``cover_skipped_by_fired_span`` (mth_timebase)
   * - ``CONTROL.RESYNC`` and clearing ``CONTROL.ENABLE`` stop the grid, also
       with a launch already decided.
     - ``timebase_skip``, ``timebase_resync``, ``top_launch_grid``
     - ``cover_launch_cancelled`` (mth_timebase)
   * - Resyncs and ENABLE set again whose new origin's first point falls
       inside an A code, inside a B code, after a code but inside its bin
       window, and two origins within one code, in D and S. The launch
       waveform is checked clock by clock, and COUNT[3], every other counter
       and every frame against the model. In D one reflector per lane at
       bin 0 leaves every other bin of every pair at 0, and output periods
       of 2 check the span of the first frame of each origin.
     - ``top_origin_in_a``, ``top_origin_in_b``, ``top_origin_in_window``,
       ``top_origin_in_window_64``, ``top_origin_enable``,
       ``top_origin_two``, ``top_origin_small``, ``top_origin_span``,
       ``top_s_origin_in_a``, ``top_s_origin_in_b``,
       ``top_s_origin_enable``, ``top_s_origin_two``
     - (checked clock by clock and against the model)
   * - ``TIME_SECONDS_SET`` taken at the next wrap, ``TIME_TICKS`` read in
       the clock of a wrap.
     - ``timebase_resync``, ``regs_meet``, ``top_registers``
     - ``cover_seconds_set_at_wrap`` (mth_timebase),
       ``cover_ticks_read_at_wrap`` (mth_regs)
   * - APPLIED of an A launch set when ``LASER.ENABLE`` of the record is
       set, the laser tracker is locked, the frequency average is settled
       (n >= 2^k and k not above the shift of the latest launch) and the
       record has no change of ``LASER`` against the latest launch, all in
       the clock before the launch clock, its held frequency
       taken from the average when APPLIED is set and from the carrier loop
       otherwise, both repeated by its B. All three change every few clocks
       around the launches, k of 0, 3, 6 and 15. ``LASER_STATUS.SETTLED`` in
       every clock.
     - ``timebase_held_average``, and every other ``timebase_*`` case with
       ``LASER.ENABLE`` at 0
     - ``cover_laser_applied`` (mth_timebase)
   * - The lock or the settled average changed for one clock two clocks
       before the launch clock, one clock before it, in it and one clock
       after it, each way: only the clock before the launch clock decides
       APPLIED and the held frequency.
     - ``timebase_apply_clock``
     - (checked at every A launch)
   * - The change term and the shift term: ``LASER.BANDWIDTH`` changed,
       ``LASER.ENABLE`` set and cleared, ``LASER_AVERAGE.SHIFT`` raised and
       lowered, mostly in the clock after a pair boundary and some in the
       clock before an A launch or in its launch clock. No APPLIED after a
       bandwidth change, a set ENABLE or a raised shift, APPLIED after a
       lowered shift, SETTLED low from a raised shift up to the clock after
       the next launch.
     - ``timebase_laser_change``
     - (checked at every A launch and in every clock)
   * - A B without its A, after a bank change that skips the A points and
       after a resync whose spacing launches every third point (each B
       following the A of another pair): APPLIED 0 and the loop values of
       its own launch, never those of the launch before it.
     - ``timebase_b_without_a``
     - ``cover_b_without_a`` (mth_timebase)
   * - Period fields of every record: p mod M and PERIOD_END in each B, 0 in
       each A, M of the bank in the clock after the pair boundary. M of 7,
       256, 3 and 1 committed at boundaries on a grid that skips four points
       in five, up to pair 3,400, then a resync to a grid that launches
       every point, and a launch delay of more than two grid periods. With
       M = 1 in every other ``timebase_*`` case.
     - ``timebase_period``, and every other ``timebase_*`` case
     - ``cover_period_end_decimated`` (mth_timebase)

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
   * - From the ports alone: ``VERSION`` 0x00000105, every bank word's reset
       value and reserved bits with ``LASER_AVERAGE``, ``DECIMATE_PAIRS`` and
       ``DECIMATE_BINS`` from staging 0x0180 and active 0x0280, a read-only
       active bank, a refused commit that copies nothing, and commits of
       ``LASER_AVERAGE.SHIFT`` 15 and 0. The layout epoch follows a change of
       ``ACCUMULATE`` only while the new M is above 1, and checks 13 and 14
       refuse with nothing changed. Every unmapped offset of both banks reads
       0 and ignores a write of all ones, before and after a commit of a bank
       without zero words. A write and a read in the first clock after
       reset, three times.
     - ``port_registers``, ``port_s_registers``
     - (checked by both cases)
   * - Refused writes: launch delay floor, ring registers while enabled or
       busy, out-of-range values, staging writes while ``PENDING`` is 1.
     - ``regs_slverr``, ``top_registers``
     - ``cover_staging_write_refused`` (mth_regs_bank)
   * - Each commit check alone, the first failed check named in ``CAUSE``.
     - ``regs_commit``, ``top_registers``
     - ``cover_commit_refused`` (mth_regs_bank)
   * - Commit applied at a pair boundary while running and at once while
       stopped, ``PENDING`` held until the last shot of the old epoch has
       left mth_phase.
     - ``regs_boundary``, ``top_registers``
     - ``cover_commit_at_boundary``, ``cover_commit_while_stopped``,
       ``cover_drain_by_shot_done`` (mth_regs_bank)
   * - A drain whose shot is never reported done, ended by the done of the
       next shot and not before it.
     - ``regs_drain_lost``
     - (checked by the testbench)
   * - Commit written in the clock of a pair boundary.
     - ``regs_boundary``, ``top_registers``
     - ``cover_commit_meets_boundary`` (mth_regs_bank)
   * - Layout epoch when ENABLE rises in the clock of an apply.
     - ``regs_boundary``
     - ``cover_enable_meets_apply`` (mth_regs_bank)
   * - At the ports, ``DECIMATE_PAIRS`` and ``DECIMATE_BINS`` reset to 1 in
       both banks with 9 and 5 bits, M of 0, 257 and 511 refused with cause
       13, K of 0, 3 and 31 and K above ``BINS`` - ``GAUGE`` refused with
       cause 14, check 8 with the outputs of K of 2, and the layout epoch
       after commits of M, K, ``ACCUMULATE`` and ``FADE`` with M of 1 and
       above 1.
     - ``top_registers``
     - (checked by the case)
   * - A commit of ``DECIMATE_BINS`` alone while running (design review
       E1): a new layout epoch in ``EPOCH`` and in the header, and an
       initialization frame with every increment 0 and half the outputs.
       ``FADE`` alone keeps the layout, M and ``ACCUMULATE`` with M of 3
       and the return to M and K of 1 change it. Every lane bin, phase
       output, header, body word and trailer against the model.
     - ``top_decimate_bins_commit``
     - (checked by the case)
   * - Requests that meet: counter read in the clock of its increment,
       ``IRQ_STATUS`` cleared in the clock of its event, read and write in one
       clock, ``RING_CONSUMER`` written with a publication.
     - ``regs_meet``, ``regs_access``
     - ``cover_count_read_meets_increment``, ``cover_irq_clear_meets_event``
       (mth_regs_irq), ``cover_read_waits_for_write`` (mth_regs_host),
       ``cover_consumer_meets_frame`` (mth_regs)
   * - D: the S table space reads 0 and takes writes without effect, the
       datapath table ports read 0.
     - ``regs_d_tables``
     - (checked by the case)
   * - S reset values (``FIBERS`` 0x00, ``SENSORS`` 0), bitmap and sensor
       words written and read back, with the tables in flops and on macros.
     - ``regs_s_access``, ``regs_s_full_access``, ``top_s_tables``,
       ``port_s_tables``
     - (checked by the cases)
   * - Host and datapath on one table RAM in the same clock: the datapath
       wins and the host access completes in a later free clock, also during
       runs of datapath reads in every clock.
     - ``regs_s_tables``, ``regs_s_full_tables``, ``top_s_tables``
     - ``cover_table_waits_for_datapath`` (mth_regs)
   * - S table writes refused with SLVERR and no change: a fiber enabled in
       the active bank, in the staging bank while ``PENDING`` is 1, or in the
       bank being replaced while the old epoch drains, and ``SENSORS`` above
       256.
     - ``regs_s_guard``, ``regs_s_meet``, ``top_s_tables``,
       ``top_s_drain_write``, ``port_s_tables``
     - ``cover_table_write_refused_by_staging`` (mth_regs)
   * - S table write in the clock of an apply, judged against the banks
       before it.
     - ``regs_s_meet``
     - ``cover_table_write_meets_apply`` (mth_regs)
   * - S commit checks: the output count as the sum of ``SENSORS`` over the
       enabled fibers (check 8) and ``GRID_PERIOD`` against ``WALK_CLOCKS``
       (check 10), a ``SENSORS`` or ``GRID_PERIOD`` write just before the
       commit.
     - ``regs_s_commit``, ``top_s_tables``
     - (checked by both cases)
   * - A host rewrites the tables of a fiber right after a commit that
       disables it, at minimum launch spacing (design review R6). The
       previous B is processed with the old tables, and ``PENDING`` clears
       only after its last sensor left mth_phase.
     - ``regs_s_meet``, ``top_s_commit``, ``top_s_commit_slack``,
       ``top_s_drain_write``
     - ``cover_drain_by_shot_done`` (mth_regs_bank)
   * - ``LASER`` bank field with its reset value and reserved bits,
       ``LASER_STATUS`` and ``LASER_FREQ`` read from the tracker in the
       read clock, ``VERSION`` 1.3, the counter and interrupt bit of event
       13, also with another event in the same clock.
     - ``regs_laser``, ``regs_s_laser``, ``regs_access``, ``regs_reset``
     - (checked by the cases)
   * - ``LASER_AVERAGE`` at 0x0180 and 0x0280 with its reset value 6, every
       shift from 0 to 15 committed to ``o_cfg``, its reserved bits, the
       staging guard while ``PENDING`` reads 1, an access in the first clock
       after reset, and ``LASER_STATUS.SETTLED``.
     - ``regs_average``, ``regs_s_average``, ``regs_reset``,
       ``regs_access``, ``top_registers``
     - (checked by the cases)
   * - The unmapped offsets of both banks (0x40 to 0x7C and 0x8C to 0xFC)
       read 0 and take writes with OKAY, also while ``PENDING`` reads 1.
     - ``regs_bank_map``, ``regs_s_bank_map``, ``regs_access``,
       ``top_registers``
     - (checked by the cases)
   * - Check 8 with the trailer word at the page limit, check 12 at every
       bandwidth, check 11 in S only, the first failed check named when
       several fail, and the S table guard with the correction on.
     - ``regs_laser``, ``regs_s_laser``, ``regs_s_commit``
     - (checked by the cases)
   * - ``DECIMATE_PAIRS`` and ``DECIMATE_BINS`` with their reset values,
       masks and active copies. Check 13 at M of 0, 1, 256, 257 and 511, and
       at a write whose [8:0] is 0. Check 14 at K of 0 to 32, in D at
       ``BINS`` - ``GAUGE`` of K - 1 and K, and in S for every K above 1.
       Check 8 with the second trailer word (a bank that fits at M of 1 and
       fails by 4 bytes at M of 2), with K (a bank that fits only at K of 2
       or 4) and with a K that check 14 refuses, taken as written. The first
       failed check named with checks 13 and 14. The layout epoch over M, K
       and ``ACCUMULATE`` at M of 1 and above. The staging guard while
       ``PENDING`` reads 1, an apply at a pair boundary, and an access in the
       first clock after reset.
     - ``regs_decimate``, ``regs_s_decimate``, ``regs_commit``,
       ``regs_s_commit``, ``regs_bank_map``, ``regs_access``
     - (checked by the cases)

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
   * - fs/4 mixer of the aux lane against the bit-true model. Isolated chips
       on the chip grid at the four LO alignments equal the page's sums,
       with the windows before and after them at 0, and the response at
       every phase matches the page. Golay codes with an IF offset within
       100 kHz stay within the quantization bound of the double-precision
       chip.
     - ``ddc_fs4_response``, ``ddc_fs4_golay``, ``ddc_fs4_fullscale``,
       ``ddc_fs4_random``
     - (checked sample by sample)
   * - Offset removal ahead of the fs/4 mixer. Constant offsets of +-2,047,
       1,000, -64 and +-3,000 LSB under a tone of 5,000 LSB, from reset. The
       chips against those of the tone alone carry 0.707 of the part not yet
       removed, within 10 % of its decay d e^(-t / 2^14) from 0.5 to 3 time
       constants, and after 8 time constants they are within 2.5 LSB of the
       tone alone (of 0.707 of the excess beyond 2,047). A negated input
       gives the negated chips. The bit-true model of the testbench follows
       the estimate of the unit page, and the Golay and full-scale cases
       subtract the estimate it removed.
     - ``ddc_fs4_offset``
     - ``cover_offset_clamped`` (mth_ddc)
   * - Dump counter realigned at every launch, also inside a running dump
       and with no delay.
     - ``ddc_realign``, ``ddc_ref_realign``, ``ddc_fs4_realign``,
       ``ddc_random``
     - ``cover_realign_in_dump``, ``cover_launch_without_delay`` (mth_ddc)
   * - Clip flag of an on-time dump for a sample at +8191 or -8192 at each
       of the 8 window positions, none for a sample next to the window, one
       step inside the rails or in a window dropped at a realignment.
     - ``ddc_clip``, ``ddc_ref_clip``, ``ddc_fs4_clip``, and every other
       ``ddc_*`` case
     - (checked dump by dump)
   * - Acquisition from IF offsets within 100 kHz at 30 dB and a 100 Hz
       laser seen over a 20-sample tap delay, residual frequency, launch
       phase and code start within the targets, every code length.
     - ``refpath_acquire_64``, ``refpath_acquire_128``,
       ``refpath_acquire_256``, ``refpath_acquire_512``,
       ``refpath_acquire_64_half``
     - (measured by the cases)
   * - The same acquisition with the laser seen over a 64-sample tap path,
       the modulator delay of the test (``+tap_delay=64``).
     - ``refpath_acquire_64_tap`` (a known failure), ``refpath_acquire_512_tap``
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
       the whole error is taken at once, timing stays locked, and the burst
       is published as a jump.
     - ``refpath_step``
     - ``cover_step_not_aligned`` (mth_timing)
   * - Code start moved outside a locked window of 3 chips: bursts with
       energy that fail 8 C > 5 S, counted as missing, timing
       unlocked at the miss limit. Steps of 1 and 2 chips inside jump
       tolerances of 9 and 52 samples: published as jumps, pairs discarded
       under event 6. No frame is published with a launch phase of B minus
       A more than 0.01 turn from the true 0.
     - ``refpath_grid_outside``, ``refpath_grid_tolerance``,
       ``top_grid_outside``, ``top_grid_tolerance``,
       ``top_s_grid_outside``, ``top_s_grid_tolerance``
     - ``cover_missing_by_found_energy``,
       ``cover_off_grid_jump_within_tolerance`` (mth_timing)
   * - Code start outside the search window on a sidelobe (33 to 64 chips
       later at 64 chips), on a repeat of the first 64 chips (128 chips
       earlier at 256 chips, 128, 256 and 384 at 512) or with only its last
       3 chips in the window (66 chips before the prediction at 64 chips,
       20 dB), locked and from reset: every burst missing, timing unlocked
       at the miss limit and never locked until the start is back in the
       window. A start 62 or 63 chips after the prediction in an unlocked
       window of 63 chips at 256 and 512 chips is found and locked. Every
       shot is compared with the loop rules and every check with the check
       table on the recorded dumps.
     - ``refpath_sidelobe_64``, ``refpath_sidelobe_sweep_64``,
       ``refpath_repeat_256``, ``refpath_repeat_512``,
       ``refpath_outside_unlocked``, ``refpath_code_end_64``,
       ``refpath_late_in_window``
     - ``cover_missing_by_half``, ``cover_missing_by_segment_sign``,
       ``cover_missing_by_segment_size``, ``cover_window_limit_63``
       (mth_timing)
   * - The same in the block: a start 45 chips later at 64 chips, steps of
       33 to 48 chips later and a start 128 chips earlier at 256 chips, each
       from the A of pair 4 while locked, then back. Every burst outside its
       window is missing, timing unlocks at the miss limit and locks again
       at the return, and no pair with such a burst is published. A start 50
       chips late in an unlocked window of 63 chips at ``BURST_ENERGY``
       0x1000 is acquired. Every counter and lock state is compared with the
       loop rules and every kept frame with the bit-true model.
     - ``top_sidelobe``, ``top_sidelobe_steps``, ``top_repeat``,
       ``top_late_start``, ``top_s_sidelobe``, ``top_s_repeat``
     - (checked by the cases)
   * - Timing jump: pair discarded, timing re-acquires.
     - ``refpath_reacquire``, ``pair_rules``, ``top_delay_drift``
     - ``cover_timing_jump``, ``cover_reacquire_after_jump`` (mth_timing),
       ``cover_drop_jump`` (mth_pair_rules)
   * - Every burst, locked or not, published within ``BURST_LATENCY`` of the
       sensing chip N - 1 and within 80 clocks of the reference chip N - 1.
       A B whose own prediction lies more than 16 samples after the held
       delay copied at its A is searched with the A's delay and window,
       neither updates nor locks, and is a jump when timing was locked at
       its launch.
     - every ``refpath_*`` case
     - (checked burst by burst)
   * - Code start on whole chips, then a step of 1 to 8 chips at an A
       launch, later from a ``MOD_DELAY`` of 64 and earlier from 72, at 64
       and 512 chips. The prediction, window, flags and lock of every shot
       are compared with the loop rules of the timing page.
     - ``refpath_steps_later_64``, ``refpath_steps_earlier_64``,
       ``refpath_steps_later_512``, ``refpath_steps_earlier_512``
     - (checked by the cases)
   * - The same steps in the block, one run from reset for each, with timing
       locked before the step. Every counter is compared with the loop and
       pairing rules, every kept pair must be published with its frame
       equal to the bit-true model, and no assertion may fire.
     - ``top_verdict_later``, ``top_verdict_later_512``,
       ``top_verdict_earlier``, ``top_verdict_earlier_512``,
       ``top_s_verdict_later``
     - (checked by the cases)
   * - ``MOD_DELAY`` and the modulator delay of 96 to 128 samples from
       reset, so that the first A, predicted with the reset ``MOD_DELAY``,
       is found 4 to 8 chips late. Shots, counters and frames are checked
       as in the two rows above.
     - ``refpath_start_64``, ``refpath_start_512``, ``top_verdict_start``,
       ``top_s_verdict_start``
     - ``cover_b_takes_a_unlocked`` (mth_timing)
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
   * - First launch three clocks after a reset that follows locked shots.
     - ``refpath_first``
     - (checked by the case)
   * - Missing flag of each burst against the energy, S / 4 of the winning
       start on its on-time dumps, on both sides of the threshold.
     - ``refpath_energy``
     - (checked by the case)
   * - Frequency average of the bursts that update the carrier loop at
       k = 6, loaded by the first one after reset, held over missing,
       clipped and jumped bursts, A, n and the output compared with a model
       of the interface specification in every clock. With a 5 kHz laser
       over a 64-sample tap its rms error stays below 0.2 of that of the
       held frequency (1/sqrt(127) for white estimates).
     - ``refpath_average``
     - (checked and measured by the case)
   * - Frequency average with k taken from each burst's own record and
       changed between bursts, the ramp s = min(k, floor(log2 n)) up to
       s = 9 at least, s held at k below floor(log2 n), and ties of the
       step and of the output rounded away from zero on both signs, and n
       saturated at 65,535 with updates after it, against the model in
       every clock. The count restarted to min(n, 2^min(k_old, k_new)) at
       each launch with a new k, for k raised and lowered with n above and
       at or below the limit, and at launches from six clocks before the
       publication of an updating burst to two clocks after it, the same
       clock included.
     - ``refpath_average_shift``, ``refpath_average_count``,
       ``refpath_average_restart``
     - ``cover_average_shift_limited``, ``cover_average_tie_positive``,
       ``cover_average_tie_negative`` (mth_carrier_average)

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
   * - Correction angle of each chip added to its NCO angle, against the
       unit model, with angles 32 clocks and 1 clock after their chips, and
       the alignment of the angle queue through a reset.
     - ``derot_d_angle``, ``derot_s_angle``, ``derot_d_angle_early``,
       ``derot_s_angle_early``
     - (checked sample by sample, queue assertions in mth_derot)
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
     - ``pair_rules``, ``pair_flops_rules``, ``pair_s_rules``,
       ``top_b_without_a``, ``top_s_pairing``
     - ``cover_drop_b_without_a``, ``cover_b_with_nothing_held``,
       ``cover_b_after_epoch_change``, ``cover_drop_a_without_b``,
       ``cover_drop_unlocked``, ``cover_several_causes`` (mth_pair_rules)
   * - A B of a new origin after an A of an earlier one with the same pair
       number: the A is counted as event 9 and the B as event 8, and the
       frame span restarts at the first launch of the origin, A or B.
     - ``pair_origin``, ``pair_s_origin``, ``top_origin_two``,
       ``top_origin_span``, ``model_selftest``
     - (checked against the model)
   * - Temporal decimation in the pairing rules: a header only for a kept
       pair whose B record ends its period, every kept pair streaming its
       bins (D) or sums and walk (S) with PERIOD_END as ``emit`` in the
       context, flag bit 6 with M above 1, flags 0, 1, 2 and 5 ORed over
       the kept pairs of the span, the span length with emitting pairs
       discarded, skipped and reached by a B alone, restarted by the first
       launch of an origin in mid-span and saturating at 4,095, and the D
       output count with K of 2, 4, 8 and 16, then M = 1.
     - ``pair_decimate``, ``pair_s_decimate``
     - ``cover_kept_not_closing``, ``cover_flags_from_span``,
       ``cover_origin_in_span``, ``cover_span_of_several_pairs``
       (mth_pair_rules)
   * - A B pairs only when its record marks it as a B with its A. The
       first launch of an origin as the B of pair 0 right after the A of
       pair 0 of the origin before (the A counted 9, the B 8, no frame),
       the same with causes of their own, as a B after an A of another pair
       number, as a B with no A held, as the A of pair 1 and as the A of
       pair 0 after an A of pair 0. The span restarts at the first launch
       of every origin, and its flags are dropped there. The counts and the
       span of every header are written out in the case.
     - ``pair_origin``, ``pair_s_origin``
     - (checked by the cases, and reached by the cover run of the pairing
       proof)
   * - S bitmap lookup and marks: a word request at every eighth window bin
       of an enabled fiber only, each sum with its fiber, reflector index and
       latency against the model, the A store written with a partly filled
       last row, store in flops, in 256x32 macros and at full size.
     - ``pair_s_cancel``, ``pair_s_random``, ``pair_s_edges``,
       ``pair_s_flops_random``, ``pair_s_full_random``
     - (checked sum by sum)
   * - S sums in every clock while every enabled fiber has adjacent marks.
     - ``pair_s_edges``, ``pair_s_full_overflow``, ``top_s_adjacent``
     - ``cover_full_rate`` (mth_pair_s)
   * - More than 512 marks on a fiber: later marks dropped in both shots,
       header flag bit 5 set for that pair only, exactly 512 marks without
       the flag.
     - ``pair_s_full_overflow``, ``top_s_marks``
     - ``cover_overflow`` (mth_pair_s)
   * - A kept B with no marked bin: the walk comes with M = 0 and no sums
       (design review R22).
     - ``pair_s_edges``
     - ``cover_empty_walk`` (mth_pair_s)
   * - Gauge of 1 to 16 bins, fibers disabled, fading flag.
     - ``phase_gauge``, ``phase_fade``, ``phase_random``
     - ``cover_gauge_16``, ``cover_gauge_1``, ``cover_one_fiber``,
       ``cover_faded_output`` (mth_phase_d)
   * - Frames back to back from the clock after a shot end, each output with
       its own frame's context and fade level.
     - ``phase_context``
     - (checked output by output)
   * - Spatial decimation in D: K = 2, 4, 8 and 16, random gauges, bins
       and data, both fibers and one, products left over at the end
       dropped, the running sum aligned with the sum's exponent larger,
       equal and smaller, full-scale coherent groups that reach 2^34, and a
       decimated frame right after another. Every phase, magnitude, fade
       flag, frame flag, context and latency against the model.
     - ``phase_decimate``
     - ``cover_group_16``, ``cover_leftover`` (mth_phase_d)
   * - Group sums of 2^31 or more at K = 16 and 8 whose real and imaginary
       parts, of either sign, lie exactly on a rounding tie of the
       normalization of w or 1 to 15 below or above one. At least 20 exact
       ties in each component and sign, and 20 near ties on each side. Every
       phase, magnitude and fade flag against the model.
     - ``phase_decimate_ties``
     - (checked output by output)
   * - S reflector store written in every clock, sensors walked fibers
       ascending with no clock lost between fibers, every output, index,
       flag, latency and done pulse against the model, walks of 2,048
       sensors within ``WALK_CLOCKS``.
     - ``phase_s_random``, ``phase_s_order``, ``phase_s_full``,
       ``phase_s_stream``
     - ``cover_every_clock``, ``cover_fiber_change`` (mth_phase_s)
   * - A fiber with a common reference reflector paired with 40 others, and
       two sensors that end on one reflector (design review S6). Every sensor
       gives its conj(x(first)) * x(second), in fiber and sensor order.
     - ``phase_s_reference``, ``top_s_strain``, ``top_s_sensors``
     - (checked against the model by every case)
   * - Sensor indices at and past the mark count: output invalid, phase and
       magnitude 0, fade set, the unwrap state kept. A window shortened and
       lengthened under a running bitmap gives the invalid word for the lost
       marks, and the next pair initializes (design review R19).
     - ``phase_s_marks``, ``unwrap_s_invalid``, ``top_s_sensors``,
       ``top_s_marks``, ``top_s_window``
     - ``cover_invalid`` (mth_phase_s), ``cover_invalid_output``
       (mth_unwrap)
   * - 0 and 256 sensors per fiber, one fiber alone, a walk with no sensors
       and header-only frames.
     - ``phase_s_counts``, ``top_s_empty``, ``port_s_frames``
     - ``cover_empty_walk`` (mth_phase_s)
   * - A phase step of exactly pi between shots.
     - ``phase_pi``, ``unwrap_pi``, ``unwrap_s_pi``, ``top_pi_step``,
       ``top_s_pi_step``
     - ``cover_pi_step`` (mth_unwrap)
   * - Increments and the accumulated phase, the leaky high-pass, a new
       layout epoch restarting every bin, write-back deferred by a read.
     - ``unwrap_random``, ``unwrap_highpass``, ``unwrap_layout``,
       ``unwrap_s_random``, ``unwrap_s_highpass``, ``unwrap_s_layout``,
       ``unwrap_s_rate``
     - ``cover_highpass_accumulate``, ``cover_layout_restart``,
       ``cover_write_back_deferred`` (mth_unwrap)
   * - Temporal decimation in mth_unwrap: words for emitting frames only,
       the increment-mode boxcar over the period written and cleared at the
       emitting frame and checked against the sums of the increments, the
       high-pass without effect on it, the dither counter counting every
       frame in accumulate mode, layouts that start at a frame that does not
       emit, and M = 1 after them. With M = 256, emitting frames missing so
       that one frame carries three periods (a boxcar above 2^21), and
       missing frames inside a period.
     - ``unwrap_boxcar``, ``unwrap_carry``, ``unwrap_s_boxcar``
     - ``cover_boxcar_emit``, ``cover_silent_frame`` (mth_unwrap)
   * - Unwrapped phase tracking an injected strain, without laser phase
       noise and with a 100 Hz laser, datapath phase error against the
       double-precision model, frames word for word against the bit-true
       model.
     - ``top_strain``, ``top_strain_laser``, ``top_phase_error``,
       ``top_frames``, ``top_s_strain``, ``top_s_strain_laser``,
       ``top_s_frames``, ``top_s_random``
     - (measured by the cases)
   * - Datapath phase error against the double-precision model over the
       outputs whose bins (in S, reflector sums) are all above a tenth of
       their fiber's mean amplitude, the selection of the bound, in D and
       S.
     - ``model_accuracy``, ``model_s_accuracy``, ``model_budget``,
       ``model_budget_60``, ``top_phase_error_bins``,
       ``top_phase_error_cancel``, ``top_s_frames``
     - (measured by the cases)
   * - The same error over the outputs above a tenth of their fiber's mean
       output magnitude, an extra measurement without a bound.
     - ``model_accuracy_output``, ``model_s_accuracy_output``,
       ``model_budget_output``, ``model_budget_output_60``,
       ``top_phase_error``, and reported by the cases of the row above
     - (measured by the cases)
   * - One output of fiber 0 whose two gauge products nearly cancel (the
       output's magnitude about 0.053 of the sum of the product
       magnitudes), summed by ``DECIMATE_BINS`` 2 or as the X and Y
       products of one bin, at gauges 1 to 8, with three random draws of
       the reflector phases of four pairs each and the product phase
       turning from pair to pair. The scene has 64-chip codes, no noise and
       an IF of exactly fs/6. The output must be the only one selected, the
       converter must not clip, every frame must equal the bit-true model,
       and every draw must be under 2 mrad rms by bin amplitudes.
     - ``top_phase_error_cancel``
     - (measured by the case)
   * - Decimated outputs in D: the phase error of the sum of K gauge
       products against the double-precision model of the same sum, over
       the outputs whose summed modulus is above a tenth of their fiber's
       mean (the extra selection), at K of 4 and 16 (2 mrad rms each), and
       strain tracking at M of 8 in accumulate mode, measured from the pair
       that initialized. Every frame of both cases is also compared with the
       bit-true model.
     - ``top_decimate_accuracy``, ``top_decimate_strain``
     - (measured by the cases)
   * - An isolated reflector per lane or fiber under exact conditions: a
       sensor that pairs it with an empty marked bin reads a magnitude of
       exactly 0.
     - ``top_reflector``, ``top_s_reflector``
     - (checked by both cases)
   * - Frames, header fields, counters and the interrupt judged from the
       ports and registers alone, against the bit-true model, at the layout
       sizes.
     - ``port_frames``, ``port_s_frames``
     - (checked by both cases)
   * - Laser phase-noise cancellation from an aux interferometer lane, in
       the double-precision model of the study (Architecture, "Laser
       phase-noise cancellation: model study"). The laser matches theory,
       the correction recovers a known laser phase and changes nothing but
       its own aux noise without a laser.
     - ``model_laser_study``
     - (measured by the case)
   * - The 20 dB reduction of the laser-induced phase noise on reflectors
       more than N chips apart at 5 kHz, in the double-precision model with
       the aux beat at fs/4, the tracker of the mth_laser page on every aux
       chip and ``LASER.BANDWIDTH`` from the bandwidth rule of the study,
       s >= log2(150 ``ROUND_TRIP``): D gauge-16 products of two reflectors
       16 chips apart (4 groups, 424 bins), and S sensors over 80 chips and
       over 160 chips and more (6 reflectors per fiber, 500 bins). Seed 1,
       8 pairs a narrow-loop time constant apart.
     - ``model_laser_target_d`` (a known failure), ``model_laser_target_s``
     - (measured by the cases)
   * - The trailer word of every S and port-only frame with the correction
       disabled: ENABLED, APPLIED and DEGRADED are 0. On a dark aux lane
       (fiber 7 without light in S) LOCK_LOST is 1 and both skip counts equal
       the chips of the window. When fiber 7 carries sensing light only the
       skip counts' bound and LOCK_LOST before the earliest possible lock are
       fixed without the bit-true model, and only these are checked, except
       in ``top_s_laser_off``, which compares every trailer with the model.
     - Every ``top_s_*`` and ``port_*`` case
     - (checked by the cases)
   * - S with the correction off (``LASER.ENABLE`` 0, ``LASER_AVERAGE.SHIFT``
       2) and all eight fibers, lane 8 carrying fiber 7's reflectors into its
       own fs/6 mth_ddc and into the fs/4 aux mth_ddc. Every frame word
       equals the bit-true model without the correction, every trailer
       equals the bit-true mth_laser run on the recorded aux dumps, and
       every pair holds the latest estimate although the average settles
       after four updates. ``COUNT[13]`` stays 0. Commits of the correction
       with ``FIBERS`` 0xFF and 0x80 while running are refused with cause 11
       and leave the active bank and the epoch.
     - ``top_s_laser_off``
     - (checked by the case)
   * - Held values of every frame of an S laser case, from the registers
       alone. Before every launch, after its pair boundary, the host reads
       ``LOOP_FREQ``, ``LOOP_DELAY`` and ``LASER_STATUS``, and reads
       ``LASER_STATUS`` again just after the launch. A changed
       ``LOOP_FREQ`` is one update of the frequency average and an unchanged
       one may hide an update of equal value, so the testbench keeps every
       update count that the reads allow, each with its average formed by
       the arithmetic of the interface specification. ``SETTLED`` must match
       wherever the counts agree. A frame is APPLIED exactly when its bank
       enables the correction and LOCKED and the settled average hold in
       its A launch clock. An applied frame holds one of the averages, and
       every other frame holds the ``LOOP_FREQ`` of its A launch.
     - ``top_s_laser_off``, ``top_s_laser_frames``, ``top_s_laser_full``,
       ``top_s_laser_strain``, ``top_s_laser_target``
     - (checked by the cases)
   * - ``LASER_STATUS.SETTLED`` before every launch against the updates
       that ``LOOP_FREQ`` shows, with ``LASER_AVERAGE.SHIFT`` 3 and then 5,
       0, 15 and 1 committed while running, so that it rises and falls with
       the shift of the active bank. The correction is enabled on a dark aux
       lane, so every pair is degraded, holds the latest estimate although
       the average has settled, and equals the model without the
       correction.
     - ``port_settled``
     - (checked by the case)
   * - In S a commit of the correction with fiber 7 enabled is refused with
       cause 11, and one with ``LASER.BANDWIDTH`` of 0, 1 or 15 with cause
       12, leaving the active bank, ``LASER_AVERAGE`` included, and the
       epoch. Bandwidths 2 and 14 are taken with their ``LASER_AVERAGE``.
       With the correction on a dark aux lane every complete pair is
       degraded (event 13) and left uncorrected, and its frame equals the
       bit-true chain without the correction.
     - ``top_s_laser_refused``
     - (checked by the case)
   * - S at full load with the correction: 1,792 sensors, 256 on each of
       fibers 0 to 6. This is the most a corrected S block takes, because
       fiber 7's lane is the aux lane and check 11 refuses it while the
       correction is enabled. 512-chip codes and a 20 kHz grid. Once LOCKED
       and SETTLED read 1 every pair is corrected without a skip and every
       frame is published. ``LASER.BANDWIDTH`` is 2 and
       ``LASER_AVERAGE.SHIFT`` 3, a wide loop that locks within a few pairs
       and an average over eight bursts, because the case is about load and
       not about the loop's range.
     - ``top_s_laser_full``
     - (checked by the case)
   * - Frames and trailers with the correction against the bit-true chain,
       a 2 kHz laser, ``LASER.BANDWIDTH`` 2 and ``LASER_AVERAGE.SHIFT`` 6,
       so that the tracker locks about 14 pairs before the average settles.
       The bit-true mth_laser runs on the recorded aux lane, and an A launch
       is applied when the model's lock shows in its clock and the update
       count has settled. Every trailer and every frame word must match, at
       least 4 frames are locked with the average unsettled (DEGRADED
       without APPLIED) and at least 8 are corrected.
     - ``top_s_laser_frames``
     - (checked by the case)
   * - Strain tracking in S at a 100 Hz laser with the correction, under 20
       mrad rms over the corrected pairs, with ``LASER.BANDWIDTH`` 6 from the
       bandwidth rule for a round trip of 110 chips. Every pair launched
       once LOCKED and SETTLED read 1 is corrected. The pairs before give
       the figure without the correction. The latest run, with the lock
       dwell, gave 5.9 mrad rms over 1,150 corrected sensor outputs and
       26.2 mrad over the 3,151 before the lock.
     - ``top_s_laser_strain``
     - (measured by the case)
   * - Laser-induced phase noise of S sensors over reflectors 80 chips apart
       (and 160), 64-chip codes, a 5 kHz laser, 60 dB aux SNR per chip, tau_a
       of one chip, the aux beat at fs/4 plus 73 kHz, ``LASER.BANDWIDTH`` 6
       and ``LASER_AVERAGE.SHIFT`` 8, 200 pairs: at least 20 dB lower with
       the correction over both spans, measured over every pair whose
       trailer reads APPLIED. The run with the laser corrects the pairs
       launched once the tracker is locked after its dwell and the average
       settled, and leaves those before uncorrected, and a run without the
       laser on the same scatterers gives the reference phases. Shift 8
       settles after 256 bursts, before the lock, and its choice follows the
       model study of the architecture ("Release 1.5: lock dwell and the S
       target"). The double-precision
       chain of the model study, run on the recorded samples of both runs
       and driven by the block's launches, held delays, held frequencies,
       launch phases and APPLIED, must reach a reduction within 1 dB of the
       block's over each span. The case also reports the figures with the
       share of the held frequency fitted out, because the frequency held
       for an uncorrected pair follows the laser seen by the reference tap
       and turns the two reflectors of a sensor by a ramp over its span.
       The latest run reached 24.5 dB over 80 chips and 23.5 dB over 160
       chips (151.4 to 9.0 mrad and 262.5 to 17.5 mrad over the 66
       corrected pairs from pair 135), and the double model driven by the
       block's values 24.4 and 23.4 dB. The average settled from pair 128.
     - ``top_s_laser_target``
     - (measured by the case)
   * - The scene of ``top_s_laser_target`` with a constant converter offset
       of 64 LSB on the aux lane. Its run with the laser is made again and
       measured against the run without the laser that
       ``top_s_laser_target`` wrote. APPLIED of every pair and both
       reductions must be within 0.5 dB of that case's own run.
     - ``top_s_laser_offset``
     - (measured by the case)
   * - The bit-true chain with the correction (``dv/model``) on D Rayleigh
       scatter over 400 bins at gauge 16, 64-chip codes, a 5 kHz laser,
       tau_a of one chip, 60 dB aux SNR per chip and a beat at fs/6 plus
       73 kHz, seeds 1 and 2 of 16 pairs. Its reduction of the
       laser-induced phase noise must be within 1 dB of that of the
       double-precision model in the same scenes. The two trackers differ in
       structure. The bit-true one is that of the mth_laser page at
       ``BANDWIDTH`` 7 (the bandwidth rule at 400 bins), runs on every aux
       chip and is locked on an aux run without laser before the scene
       starts. The study's tracker updates in the shot windows only, with
       gains scaled by their share of clocks, after an aid over 16 shots.
     - ``model_laser_bit_true``
     - (measured by the case)

The accuracy cases print the phase error over both selections of the
interface specification ("Invariants and accuracy"), the selection of the
bound by bin amplitudes and the extra one by output magnitude, apart from
``top_decimate_accuracy``, which measures the extra one alone. Each case
checks 2 mrad rms on the selection that the table gives, in every model
scene and over all frames of a top-level case. ``top_phase_error_cancel``
checks every draw as well. The model scenes come from fixed seeds, and the
top-level cases compare the outputs of the design with the double-precision
model driven by the frame headers.

.. list-table::
   :header-rows: 1

   * - Case
     - Scenes or frames
     - 2 mrad checked on
     - Runtime
   * - ``model_accuracy``
     - 6 D scenes, seed 1
     - Bin amplitudes (a known failure)
     - 21 s with the model self-test
   * - ``model_accuracy_output``
     - 6 D scenes, seed 1
     - Output magnitude
     - 21 s with the model self-test
   * - ``model_s_accuracy``
     - 8 S scenes, seed 1
     - Bin amplitudes
     - 3 s
   * - ``model_s_accuracy_output``
     - 8 S scenes, seed 1
     - Output magnitude
     - 3 s
   * - ``model_budget``
     - 12 D scenes, seed 1
     - Bin amplitudes (a known failure)
     - 5 s
   * - ``model_budget_output``
     - 12 D scenes, seed 1
     - Output magnitude
     - 5 s
   * - ``model_budget_output_60``
     - 60 D scenes, seed 7
     - Output magnitude (a known failure)
     - 25 s
   * - ``model_budget_60``
     - The same 60 D scenes
     - Bin amplitudes (a known failure)
     - 12 s
   * - ``top_phase_error``
     - 28 D frames
     - Output magnitude checked, bin amplitudes reported
     - 3 s
   * - ``top_phase_error_bins``
     - The same 28 D frames
     - Bin amplitudes checked (a known failure)
     - 3 s
   * - ``top_phase_error_cancel``
     - 192 D frames in 48 draws
     - Bin amplitudes, every draw and all frames (a known failure)
     - 29 s
   * - ``top_s_frames``
     - 35 S frames of eight fibers, accumulated phase
     - Both
     - 7 s
   * - ``top_decimate_accuracy``
     - 16 D frames at K of 4 and 16 at K of 16
     - Output magnitude of the sum
     - 22 s

Laser correction unit
---------------------

The unit cases drive mth_laser alone and compare every angle, status output
and verdict with the bit-true model of the unit page.

.. list-table::
   :header-rows: 1

   * - Feature
     - Cases
     - Cover points (module)
   * - Frequency aid over 16,384 chips 8 clocks apart, wide stage for
       2^(s+1) chips, narrow stage, and the lock indicator after a window of
       1,024 chips.
     - ``laser_aid``, ``laser_track``
     - ``cover_laser_aid_to_wide``, ``cover_laser_wide_to_narrow``
       (mth_laser)
   * - Prediction over the clocks since the previous aux chip, with n other
       than 8 in the aid and in the loop.
     - ``laser_realign``, ``laser_verdict``
     - ``cover_laser_aid_realigned``, ``cover_laser_loop_realigned``
       (mth_laser)
   * - Skipped chips, and the restart from the aid after a window with a
       mean residual of 1/8 turn or more.
     - ``laser_skip``
     - ``cover_laser_skipped_chip``, ``cover_laser_relock`` (mth_laser)
   * - Frequency at its clamp.
     - ``laser_random``
     - ``cover_laser_freq_clamp`` (mth_laser)
   * - Decision at the A launch, a B without its A, a window ended by the
       next chip 0, DEGRADED verdicts and the held trailer word with the
       shot number of the B.
     - ``laser_verdict``, ``laser_random``
     - ``cover_laser_b_without_a``, ``cover_laser_window_cut``,
       ``cover_laser_verdict_degraded`` (mth_laser_shot)
   * - APPLIED from ``laser_apply`` of the A record against the lock
       indicator, a B record that differs from its A, and the assertion
       that ties every trailer's APPLIED to the record of the pair's A.
     - ``laser_apply``, ``laser_apply_random``
     - (asserted at every verdict)
   * - Acquisition from reset at every ``BANDWIDTH`` from 2 to 14 at the
       aux assumptions of the interface.
     - ``laser_acquire_b2`` to ``laser_acquire_b9``,
       ``laser_acquire_b8_minus``, and ``laser_acquire_b10`` to
       ``laser_acquire_b14`` under ``make laser-acquire``
     - ``cover_laser_aid_to_wide``, ``cover_laser_wide_to_narrow``
       (mth_laser)
   * - Reset in traffic, angles 0 until the next applied chip 0.
     - ``laser_reset``
     - (checked by the case)
   * - Lock after the dwell of three narrow time constants, the dwell
       restarted by a change of ``BANDWIDTH``, by a set ``ENABLE`` and by a
       window above the lock limit.
     - ``laser_dwell``
     - ``cover_laser_dwell_changed``, ``cover_laser_dwell_failed``,
       ``cover_laser_locked_after_dwell`` (mth_laser)

The model is ``dv/model/mth_model_laser.h``. The testbench compares the
status outputs in every clock, each at the latency the unit page gives it,
and the clock of every output and verdict. Besides that comparison, each
case checks the following from its stimulus and the ports alone.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - ``laser_track``
     - With a locked tracker on a +100 kHz beat and commits of
       ``BANDWIDTH`` and ``AUX_MIN`` in mid-run, the mean residual taken
       from the angles of corrected shots is below 1/256 turn and the tracker
       frequency is within 2 kHz of the beat. Each commit of ``BANDWIDTH``
       is followed by its dwell, and the record bits are formed as
       mth_timebase forms them, so 33 of the 36 pairs are applied, all but
       the first pair after reset and after each commit.
   * - ``laser_aid``
     - From reset at offsets of -100, 0 and +100 kHz, the stage reads 0, 1
       and 2 in that order, the wide stage starts at chip 16,384, the narrow
       stage 2^(s+1) chips later, and the lock indicator is set after the
       dwell, at chip 16,384 + 2^(s+3). An A launched 14, 15 or 16 clocks
       after the chip that sets the lock indicator, whose record bit the
       testbench forms from ``o_locked`` of its launch clock as mth_timebase
       does, is applied only when ``o_locked`` reads 1 in that clock. A lone
       B early in the aid keeps that A from being the first launch after
       reset.
   * - ``laser_skip``
     - The skip counts of each window match the weak and clipped chips of
       the stimulus, and a pair with skipped chips is DEGRADED. A dropout of
       4,500 chips in a long A window saturates its count at 4,095, sets
       LOCK_LOST and restarts the tracker from the aid, which locks again.
   * - ``laser_realign``
     - Chip 0 comes 8 to 15 clocks after the previous aux chip, launch
       periods include 4 mod 8 clocks, and 33 of the 34 pairs are applied, all
       but the first after reset, which changes ``LASER`` against the reset
       values.
   * - ``laser_verdict``
     - One verdict per pair whose A and B were launched, in pair order, each
       with the shot number of the pair's B launch, and none for a B without
       its A, whose angles stay 0. A pair launched before lock is DEGRADED
       and not APPLIED, and a disabled pair is neither.
   * - ``laser_random``
     - Random windows, gains and enables, B without A, weak and clipped
       runs, commits of ``BANDWIDTH`` 2 to 14 between chips and gaps of 16
       to 55 clocks. The wide stage is ended by a commit of a narrower
       bandwidth, the narrow loop runs 3,000 chips at s = 22, and a 300 kHz
       beat drives the frequency to its limit. Shot numbers start at
       2^32 - 256, so the verdicts name shots on both sides of the wrap.
   * - ``laser_dwell``
     - Locked at ``BANDWIDTH`` 2, commits of ``BANDWIDTH`` 3 (wider dwell),
       ``ENABLE`` 1, ``ENABLE`` 0, ``AUX_MIN``, ``BANDWIDTH`` 2, 3 within the
       dwell and 2 again, then 2,048 chips whose mean residual lies between
       1/16 and 1/8 turn. A change of ``BANDWIDTH`` or a set ``ENABLE``
       drops the lock with its own chip and the lock returns at the first
       window end at least R = 3 * 2^(s+1) chips later, while a cleared
       ``ENABLE`` and ``AUX_MIN`` leave it. After the windows above the
       limit the lock returns exactly R chips after the last of them.
   * - ``laser_reset``
     - Reset in mid-acquisition and in the A shot of a pair, each followed
       by a chip in the first clock after it. The angle is 0 until the next
       chip 0, and the pair cut by the reset gets no verdict.
   * - ``laser_apply``
     - An A record with APPLIED 1 in the wide stage (unlocked), APPLIED 0
       after lock, a B record of 1 after an A of 0 and the reverse, a B
       without its A whose record is 1, and a disabled pair. The trailers
       read 0xF, 0x5, 0x3, 0x5, 0x3 and 0x0 in bits [3:0], and every chip
       of an applied shot has a nonzero angle while the others have none.
   * - ``laser_apply_random``
     - 231 verdicts over random record bits through acquisition, lock, a
       restart from a dark aux lane and a second acquisition. Each APPLIED
       equals the record bit of the launch before its B: 53 applied while
       unlocked, 38 not applied while locked, 53 applied while locked and
       87 neither.
   * - ``laser_acquire_b2`` to ``laser_acquire_b14``,
       ``laser_acquire_b8_minus``
     - From reset, +100 kHz (-100 kHz in ``_minus``), 60 dB per chip, 5 kHz
       Lorentzian linewidth over tau_a of one chip, a bias drifting at
       1e-7 rad per chip. The stages read 0, 1, 2 without a restart, the
       lock indicator is set exactly at chip 2^(s+3) + 16,384 and holds to the end,
       and the tracker frequency ends within 1 kHz of the offset. The
       settings from 10 up run under ``make laser-acquire``, outside
       ``make test``, because together they take about 40 minutes of CPU
       (estimated from the rate of setting 9).

Every acquisition case from 2 to 11 locked exactly at chip 2^(s+3) + 16,384
and stayed locked. The settings from 12 to 14 lock at 8,404,992 to
33,570,816 chips and were not run with the dwell. The
CPU times were measured on a shared machine, with the simulator taking most
of each run.

.. list-table::
   :header-rows: 1

   * - ``BANDWIDTH``
     - Lock chip
     - From the first chip
     - Frequency at the end
     - CPU
   * - 2
     - 24,576
     - 0.41 ms
     - 99,999.9 Hz
     - 0.8 s
   * - 3
     - 32,768
     - 0.55 ms
     - 99,999.2 Hz
     - 1.2 s
   * - 4
     - 49,152
     - 0.82 ms
     - 100,001.5 Hz
     - 1.6 s
   * - 5
     - 81,920
     - 1.37 ms
     - 100,000.7 Hz
     - 2.5 s
   * - 6
     - 147,456
     - 2.46 ms
     - 100,000.9 Hz
     - 4.7 s
   * - 7
     - 278,528
     - 4.64 ms
     - 100,001.0 Hz
     - 10.1 s
   * - 8
     - 540,672
     - 9.01 ms
     - 100,000.9 Hz
     - 17.5 s
   * - 8, -100 kHz
     - 540,672
     - 9.01 ms
     - -99,999.1 Hz
     - 17.9 s
   * - 9
     - 1,064,960
     - 17.7 ms
     - 100,000.9 Hz
     - 39.5 s
   * - 10
     - 2,113,536
     - 35.2 ms
     - 100,001.0 Hz
     - 95.2 s
   * - 11
     - 4,210,688
     - 70.2 ms
     - 100,001.0 Hz
     - 230 s

Laser correction at the top level
---------------------------------

The D cases run the whole block with a lit aux lane at fs/4 and 60 dB per
chip. Each case records the converter samples, runs the bit-true model of
mth_laser over the recorded aux lane (a dump schedule restarted at every
launch plus its held delay) and gives its angles to the model chain, so
every frame that reaches the DMA and every trailer word is compared bit for
bit. The host also reads ``LOOP_FREQ``, ``LOOP_DELAY`` and ``STATUS`` twice
before every launch, between its own accesses. The burst of a launched shot
updates the frequency average in the model with the ``LOOP_FREQ`` read
before the next launch, unless it left that value as it was and timing
unlocked. The laser scenes have no bad reference burst and no drift of the
code start, so every other burst is good and aligned. The model forms
APPLIED of every A from ``LASER.ENABLE``, its lock and the settled average
in the clock before the launch clock, and predicts the held frequency of
every frame, the average when APPLIED is set and the loop estimate read
before the A otherwise. A frame whose held values the model cannot predict
fails the case. In release scenes the aux lane is dark, and every frame of
the existing cases must carry LOCK_LOST and a skip count of ``BIN_OFFSET`` +
``BINS`` + N - 1 in each window. Cases that do not depend on the loop's range use ``BANDWIDTH`` 2 so
that lock comes after about 156,000 clocks. At the default
``LASER_AVERAGE.SHIFT`` of 6 the average is settled after 64 bursts, long
before that.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and checks
   * - ``top_laser_realign``
     - ``GRID_PERIOD`` 1,212 (4 mod 8), isolated reflector, noiseless aux
       beat at +100 kHz without laser noise, ``BANDWIDTH`` 2, correction
       committed after lock. The commit restarts the lock dwell, and the
       pairs until the lock returns read ENABLED, DEGRADED and LOCK_LOST.
       After it the other bins of every lane hold less than 1e-5 of the
       reflector's power, every trailer reads ENABLED and APPLIED, and the
       count of nonzero bins is printed.
   * - ``top_laser_acquire``
     - Correction enabled from reset, +100 kHz beat, ``BANDWIDTH`` 2. Frames
       before lock equal the model without the correction and read DEGRADED
       without APPLIED, all later ones APPLIED, ``COUNT[13]`` counts the
       unapplied pairs and ``IRQ_STATUS`` bit 13 is set.
   * - ``top_laser_clip_late``
     - Clip burst over B chips 250 to 252 of a 263-chip window. Trailer skip
       count B of 3 with DEGRADED, ``COUNT[13]`` up by one, ``IRQ_STATUS``
       bit 13 and ``o_irq`` set, lock kept.
   * - ``top_laser_dropout``
     - Dropouts on chip boundaries: 4 chips of an A window, B chip 250 to A
       chip 10 of the next pair (the loop coasts, no relock), and 3,000
       chips (restart from the aid, unapplied pairs, relock).
   * - ``top_laser_commit``
     - ``LASER.ENABLE`` and ``GAIN`` (1024, 900, 1100) committed at random
       points of a pair. Each trailer follows the epoch of its pair. The two
       commits that set ``ENABLE`` restart the lock dwell, and the pairs from
       their boundary until the lock returns read ENABLED, DEGRADED and
       LOCK_LOST, at least 20 pairs each, as ``COUNT[13]`` counts them.
   * - ``top_laser_bandwidth_up``, ``top_laser_bandwidth_down``
     - Locked and corrected at ``BANDWIDTH`` 2 (3), a commit of 3 (2) while
       pairs run. The pair of the boundary and every pair until the lock
       returns are uncorrected, DEGRADED and LOCK_LOST, and the first pair
       corrected again launches between 8 R and 8 (R + 2,048) + 4 periods
       clocks after the boundary launch, R = 3 * 2^(s+1) chips of the new
       setting. Held frequencies, APPLIED, trailers and frames equal the
       model, and ``COUNT[13]`` its degraded verdicts.
   * - ``top_laser_shift_up``
     - Locked and corrected at ``LASER_AVERAGE.SHIFT`` 2, a commit of 5
       while pairs run. The boundary pair and the next pairs until the count
       has taken 2^5 - 2^2 further bursts are uncorrected and DEGRADED
       without LOCK_LOST (14 or 15 pairs), then every pair is corrected.
       Held frequencies, APPLIED, trailers and frames equal the model.
   * - ``top_laser_bias_step``
     - Windows of 2,163 chips, ``BANDWIDTH`` 2. An aux bias step of 2 rad at
       chip 40 of the A window of an applied pair, and after the relock one
       at chip 40 of the B window of another. Both pairs read APPLIED,
       DEGRADED and LOCK_LOST, frames and trailers equal the model, and
       ``COUNT[13]`` equals the model's degraded verdicts.
   * - ``top_laser_tau_short``, ``top_laser_tau_long``
     - tau_a of 7.2 and 8.8 samples with ``GAIN`` 1138 and 931, the reflector
       scene of ``top_laser_target`` at ``BANDWIDTH`` 7. The laser-induced
       phase noise must be lower with the correction.
   * - ``top_laser_reset``
     - Reset in a B shot with the correction applied, then a write and a
       ``LASER_STATUS`` read in the first clock after it. Laser registers
       read their reset values, and the frames after relock are checked.
   * - ``top_laser_frames``
     - Random back-pressure, late releases, write errors and aux bursts with
       the correction on, ``BANDWIDTH`` 2.
   * - ``top_laser_off``
     - The scene and seed of ``top_laser_acquire`` with ``LASER.ENABLE`` 0.
       Every frame equals the chain without the correction: no angle, the
       loop estimate as held frequency, trailers without ENABLED, APPLIED
       or DEGRADED, ``COUNT[13]`` 0. ``LASER_STATUS`` reads LOCKED and
       SETTLED after the lock.
   * - ``top_laser_b_without_a``
     - Correction applied, then a commit of ``GUARD`` 40 that makes the
       grid skip every A point for a few pairs, and a commit back. No frame
       of a pair with a lone B, ``COUNT[8]`` equal to the lone B launches,
       and the first frame after them holds the frequency, delay and
       APPLIED of its own A. ``COUNT[13]`` equals the degraded verdicts of
       the model.
   * - ``top_laser_settle``
     - Acquisition from reset at ``LASER_AVERAGE.SHIFT`` 9, correction
       enabled throughout, 16 bins and a grid period of 896 clocks. Pairs
       before lock are DEGRADED with LOCK_LOST, pairs from lock until the
       average has 512 updates are DEGRADED without APPLIED (146 in the
       latest run), all later ones APPLIED, and ``LASER_STATUS.SETTLED``
       read before seven A launches around the transition follows the
       model's count. Each further step of the shift doubles the run.
   * - ``top_laser_lock_edge``
     - Noiseless aux beat dark until a start clock, no laser noise, a grid
       period of 2,048. A first run finds the lock clock in the model, and
       three runs move the aux start and the modulator delay so that the
       lock falls one clock before an A launch, in its launch clock and one
       clock after it. A dropout of 300 chips then drops the lock at the A
       launch four pairs on, and the tracker locks again after the dwell at
       the A launch twelve pairs after that. The model must place the three edges as
       planned. APPLIED and the held frequency of each A at an edge and of
       the A before it follow ``o_locked`` of the clock before the launch
       clock, so only the edge one clock before the launch decides its pair,
       and every frame and trailer is compared with the model.
   * - ``top_laser_target``
     - Gauge-16 products of reflector pairs 16 chips apart in groups 96
       chips apart, a 5 kHz laser, 60 dB aux, ``BANDWIDTH`` 7 (the rule for
       a round trip of 240 chips). The correction is committed while the
       tracker acquires, and the pairs before its lock give the uncorrected
       figure. At least 20 dB lower laser-induced phase noise is required.
   * - ``top_laser_strain``
     - The scene of ``top_strain`` with a 45 Hz laser and ``BANDWIDTH`` 5,
       run twice from seed 5 with a commit of ``LASER`` while the tracker
       acquires, once with ``ENABLE`` 1 and once with ``ENABLE`` 0. Frames before the first
       applied pair must be equal in both runs. Both are measured over the
       170 pairs from the first applied pair against that pair, the
       uncorrected figure is printed and the corrected one must be under 20
       mrad rms. The bound is an rms over 16 seeds, which one seed cannot
       show, so the case holds its own corrected run to the bound as a
       regression check. ``make laser-strain`` measures the bound itself.

The reflector scenes have no noise other than the laser and the aux lane,
so their accumulated phases stay constant without laser, which the first
pairs of each run check. The laser is then switched on. The laser-induced
phase noise of a set of pairs is the rms over pairs and products of the
accumulated phase less its mean per product. The correction is committed
while the tracker acquires, the uncorrected set is taken before the lock and
the corrected one after it.

.. list-table::
   :header-rows: 1

   * - Case
     - Uncorrected
     - Corrected
     - Reduction
   * - ``top_laser_target`` (tau_a 8 samples)
     - 39.8 mrad
     - 10.6 mrad
     - 11.5 dB
   * - ``top_laser_tau_short`` (7.2 samples)
     - 39.7 mrad
     - 10.3 mrad
     - 11.7 dB
   * - ``top_laser_tau_long`` (8.8 samples)
     - 39.7 mrad
     - 9.8 mrad
     - 12.2 dB
   * - ``top_laser_strain`` (45 Hz, strain error, seed 5)
     - 39.4 mrad
     - 15.4 mrad
     - 8.2 dB

``top_laser_target`` is a known failure. Its frames and trailers are not
checked against the model, but those of every other laser case are, so the
shortfall belongs to the design and the scene, not to a mismatch with the
bit-true model. In ``top_laser_target`` the held frequency of the
uncorrected pairs wanders by 11.4 kHz rms about its mean, because the
carrier loop follows the laser at the reference tap, and that alone turns a
gauge-16 product by 19.2 mrad. The corrected pairs hold the
frequency average, which wanders by 508 Hz rms (0.85 mrad). The
double-precision model of the targets holds the frequency at 0.

``make laser-strain`` runs both runs of ``top_laser_strain`` for seeds 1 to
16, ``JOBS`` at a time, outside ``make test``. It prints the figures of
every seed, the rms over the 16 runs of each setting and the runs at or
above 20 mrad. It fails when the corrected rms is not under 20 mrad, when a
run gives no figures, or when a run reports an error other than its own
bound. The figures below are those of release 1.4, before the lock dwell,
and were not run again for this release (the run took 22 minutes with two
jobs).

.. list-table::
   :header-rows: 1

   * - Setting
     - Rms over 16 runs
     - Runs at or above 20 mrad
     - Runs from
   * - With the correction
     - 16.47 mrad
     - 2 (seeds 2, 10)
     - 7.92 to 37.30 mrad
   * - ``ENABLE`` 0
     - 17.72 mrad
     - 3 (seeds 3, 10, 11)
     - 8.64 to 32.50 mrad

Each figure carries the error of its reference pair in every output of the
run. Single runs scatter widely: seed 2 reads 37.30 mrad with the
correction and 17.33 mrad without it.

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
     - ``cover_eight_outstanding`` (mth_dma_channels),
       ``cover_producer_wrap`` (mth_dma)
   * - Every complete pair gives exactly one published frame, in pair order,
       or exactly one count of events 10 to 12.
     - ``top_random``, ``top_bad_burst``, ``top_ring_full``,
       ``top_fifo_overflow``, ``top_write_error``, ``top_reset``,
       ``top_s_random``, ``port_frames``
     - (checked by the cases)
   * - S output decimation against the bit-true model: M of 4 in increment
       mode with a discarded closing pair whose period carries into the
       next frame, a write error and a full ring at closing pairs, and
       back-pressure, then M of 7 in accumulate mode with the correction on a
       dark aux lane, committed while running, and a reset in mid-period
       with an access in the first clock after it. Every frame word, both
       trailer words, the flags of the span and every counter are checked,
       and every kept pair goes through the model.
     - ``top_s_decimate``
     - (checked by the case)
   * - A commit of ``DECIMATE_BINS`` above 1 in S is refused with cause 14
       while running, and the active bank, the epoch and the frames stay as
       they were.
     - ``top_s_decimate_bins_refused``
     - (checked by the case)
   * - D frames at M of 2 and K of 2 from the ports alone: the closing
       pairs, the boxcar of every output, both trailer words and the
       counters, against the bit-true model.
     - ``port_decimate``
     - (checked by the case)
   * - With M above 1, a frame for every kept pair that ends its period
       and for no other pair, at M of 3 and K of 4 and then at M of 5 and
       K of 2 in accumulate mode with the high-pass, under random AXI
       back-pressure and error responses. The host holds its frames until
       the ring is full, so emitting pairs are dropped and counted once,
       and a reset falls in the A window of a pair in mid-period with a
       write and a read in the first clock after it. Every frame the model
       expects is published or counted once in 10 to 12, and every lane
       bin, phase output, header, body word and trailer matches the model.
     - ``top_decimate_mixed``
     - (checked by the case)
   * - Both trailer words of decimated frames at M of 256 (design review
       E6). The emitting pair 255 loses its reference burst, so pair 511
       closes a span of 512 pairs, and pair 600 is discarded inside a
       period. ``LASER.ENABLE`` is committed at pair 396 on a dark aux lane,
       so the span sums carry ENABLED, LOCK_LOST, saturated skip counts and
       116 DEGRADED verdicts, against the model's span of the verdicts.
     - ``top_decimate_pairs_256``
     - (checked by the case)
   * - Decimated frames with the laser correction on a lit aux lane, at
       ``LASER_AVERAGE.SHIFT`` 8 and M of 4, then M of 3 committed while
       running. Spans before the average settles carry DEGRADED verdicts,
       later spans APPLIED ones, and a dropout of five aux chips in a
       corrected pair gives a span with both counts. In each M an emitting
       pair loses its reference burst, so its span carries. A PPS one clock
       late falls in a pair that does not close its span, and a missing
       10 MHz edge in the first period of the carried span of M 3, so flags
       1 and 2 come from an earlier pair of the span and are clear in the
       next frame. Every lane bin, phase output, header, body word, held
       frequency and both trailer words match the bit-true model with the
       laser model's angles and verdicts, and every counter matches the
       placed events and the laser model.
     - ``top_decimate_laser``
     - (checked by the case)
   * - The ring never overwrites a frame the host has not released.
     - ``dma_ring_full``, ``dma_random``, ``top_ring_full``,
       ``top_s_ring_full``, ``port_ring_full``
     - (checked at every burst address)
   * - Ring full, or the previous frame awaiting responses, at frame start.
     - ``dma_ring_full``, ``top_ring_full``, ``top_s_ring_full``,
       ``port_ring_full``
     - ``cover_ring_full_at_start``, ``cover_previous_frame_waiting``
       (mth_dma)
   * - DMA FIFO full in mid-frame, also in the middle of an S walk of
       2,048 sensors.
     - ``dma_overflow``, ``top_fifo_overflow``, ``top_s_full_load``
     - ``cover_overflow_mid_frame`` (mth_dma_frame)
   * - W channel stopped and released while beats are written, on the
       single-port FIFO.
     - ``dma_w_stall``
     - (measured by the case)
   * - Header-only frames (0 outputs) back to back.
     - ``dma_empty_frames``, ``top_s_empty``
     - (checked by both cases)
   * - A frame without outputs receives its verdict within the grid period,
       taken from the launch spacing of its pair (an assertion in
       mth_top).
     - ``top_s_empty``, and every other ``top_s_*`` case
     - (asserted in every clock)
   * - Write error response, frame not published.
     - ``dma_error``, ``top_write_error``
     - ``cover_write_error`` (mth_dma)
   * - Write channel order. The memory takes each address before the data
       of its burst, after the first beat, after the last beat, or one of
       the three at random per burst from the seed. Beats taken ahead of
       their address are bound to the addresses in AW order. No beat is
       presented before its burst's ``AWVALID``, ``WLAST`` is on the last
       beat, AW and W hold while waiting, ``BREADY`` is high after reset,
       and every burst, frame and record is compared word for word. A run
       under the mixed order must see all three.
     - ``dma_random_first_beat``, ``dma_random_last_beat``,
       ``dma_random_mixed``, ``dma_sizes_mixed``, ``dma_overflow_mixed``,
       ``dma_error_mixed``, ``dma_reset_mixed``, ``top_frames_order``,
       ``top_ring_full_order``, ``top_write_error_order``,
       ``top_fifo_overflow_order``, ``top_s_frames_order``,
       ``port_frames_order`` (also on the synthesized D netlist)
     - (checked at every beat)
   * - A memory that takes every address only after the last beat of its
       burst. Frames are published and match the model.
     - ``top_w3_last_beat``
     - (checked by the case)
   * - FIFO full in mid-frame while a raised burst waits for its address
       with none, some or all of its beats taken (design review W3), under
       each order, with either channel released first. The bursts already
       raised complete with their own beats, and the frames behind match
       word for word.
     - ``dma_raised_overflow``, ``dma_raised_overflow_first_beat``,
       ``dma_raised_overflow_last_beat``, ``dma_raised_overflow_mixed``
     - (checked by the cases)
   * - Ring restarted when ENABLE rises while a frame is in flight, a header
       in the meantime dropped.
     - ``dma_reset``
     - ``cover_restart_waits_for_frame`` (mth_dma)
   * - Trailer word after the last body word, or after the header without
       outputs, taken from the verdict whose shot number is the header's
       whether that came before the header, with a body word or after the
       body. Frames of 0, 1, 54, 55 and 56 outputs and others across a burst
       boundary, back pressure, and a FIFO overflow at the trailer or its
       padding. Frames without outputs whose verdict comes late while a
       verdict of the same pair number and an older shot is held, after a
       reset and after pair numbers restart.
     - ``dma_trailer``, every other ``dma_*`` case
     - ``cover_trailer_waits``, ``cover_trailer_high`` (mth_dma_frame)
   * - Two trailer words of a decimated frame (flag bit 6) from the
       verdicts since the previous close: verdicts of other pairs before the
       header, the frame's own verdict before its header, with it, with a
       body word or late, frames of one and of two trailer words mixed
       across the burst boundaries, headers dropped at their start and
       frames dropped in mid-frame closing their spans, skip sums
       saturating at 4,095 and counts at 1,023, a ring restart that keeps
       the sums and a reset that clears them. ``span_pairs`` random in every
       header of every ``dma_*`` case and absent from its beats.
     - ``dma_trailer_span``, every other ``dma_*`` case
     - ``cover_close_at_header``, ``cover_close_at_verdict``,
       ``cover_close_refused``, ``cover_skip_saturated``,
       ``cover_span_beat`` (mth_dma_frame)

Event triggers
--------------

The trigger model (``dv/model/mth_model_events.h``) holds the armed bits,
the admission and the event ring, written from the interface
specification. Its self-test ``model_events`` works the rows of the
hysteresis table, the limit, a fade followed by a clear pair, the zone
clamp and the burst split by hand. The D and S top benches feed it the
bit-true model's increments, fade flags and initialization of every kept
pair, emitting or not, and take the allowance of each pair from the groups,
responses and consumer writes around its first output.

.. list-table::
   :header-rows: 1

   * - Feature
     - Cases
     - Cover points (module)
   * - Hysteresis, zones and admission in mth_unwrap against the model, D
       (both fibers) and S (invalid sensors included), with the threshold
       RAM answering three clocks after each read and the room input
       random.
     - ``unwrap_trigger``, ``unwrap_s_trigger``, ``unwrap_trigger_room``,
       ``unwrap_s_trigger_room``
     - ``cover_trigger_admitted`` (mth_unwrap)
   * - More triggers in a pair than its allowance: the rest are counted and
       stay armed, MORE on the last record, later pairs report them (design
       review E3).
     - ``unwrap_trigger_limit``, ``unwrap_s_trigger_limit``,
       ``top_event_limit``, ``top_s_event_limit``
     - ``cover_trigger_limited`` (mth_unwrap)
   * - A fade followed by a clear pair gives no record, and an output
       re-arms only with 2 ``|d|`` below its threshold (design review E4).
     - ``unwrap_trigger_fade``, ``unwrap_s_trigger_fade``,
       ``top_event_fade``
     - ``cover_fade_disarm``, ``cover_rearm`` (mth_unwrap)
   * - Threshold writes under traffic: each output reads the old or the new
       value, and no pair is initialized (design review E5). Host accesses
       that wait for the datapath.
     - ``unwrap_trigger_threshold_write``,
       ``unwrap_s_trigger_threshold_write``, ``top_event_threshold_write``,
       ``regs_threshold``, ``regs_s_threshold``
     - ``cover_threshold_waits_for_datapath`` (mth_regs)
   * - Triggers of every kept pair with M above 1, emitting or not.
     - ``unwrap_trigger_decimate``, ``top_event_decimate``
     - (checked by the cases)
   * - Records, bursts of aligned blocks of 8 records, producer, room and
       events 14 and 15 of mth_dma, groups of up to 64 records.
     - ``dma_event_groups``, ``dma_event_full``, ``top_event_basic``,
       ``top_s_event``, ``port_event``
     - ``cover_full_group``, ``cover_group_at_end`` (mth_dma_events)
   * - An error response on one group followed at once by another pair's
       triggers: nothing published out of order or under another pair, the
       next group reuses the indexes (design review E2).
     - ``dma_event_error``, ``top_event_error``
     - ``cover_group_error`` (mth_dma_events)
   * - A full event ring: allowance 0, triggers counted, records resume
       once the host releases them.
     - ``dma_event_full``, ``top_event_ring_full``
     - ``cover_room_zero_at_body`` (mth_dma)
   * - A slow write channel with frame and record bursts interleaved, at
       most eight outstanding, each kind in its own order.
     - ``dma_event_interleave``, ``top_event_slow``
     - ``cover_kinds_interleaved`` (mth_dma)
   * - Groups alone and among frames, a frame dropped in mid-frame and an
       error response, with the memory taking addresses after the first or
       the last beat of their burst, or at random per burst.
     - ``dma_event_groups_first_beat``, ``dma_event_groups_last_beat``,
       ``dma_event_groups_mixed``, ``dma_event_interleave_first_beat``,
       ``dma_event_interleave_last_beat``, ``dma_event_interleave_mixed``,
       ``dma_event_overflow_mixed``, ``dma_event_error_mixed``,
       ``top_event_slow_order``
     - (checked by the cases)
   * - A frame dropped in mid-frame while records of its pair are pending.
     - ``dma_event_overflow``, ``top_event_frame_drop``
     - (checked by the cases)
   * - Reset in mid-traffic with a group in flight, an access in the first
       clock after it, and the ring restart when ENABLE rises.
     - ``dma_event_reset``, ``dma_event_enable``, ``top_event_reset``
     - ``cover_restart_waits`` (mth_dma_events)
   * - Event rings of 16 and of 64 records whose producer wraps its index
       space of 2R four times. The host reads the records as they are
       published and releases them in batches at its own pace, and is busy
       now and then until the ring is nearly full, so that pairs find less
       room than they have triggers. Groups that run past the end of the
       ring are split there.
     - ``top_event_wrap_16``, ``top_event_wrap_64``, and the same under the
       mixed slave order (``*_order``)
     - (checked by the cases)
   * - ``EVENT.ZONE`` of 5 and of 15 over 253 outputs a fiber, each zone of
       each fiber with a threshold of its own and records in every zone.
       The trigger model shows that every other zone size that groups the
       outputs differently, and the tables of the two fibers swapped, would
       change the records.
     - ``top_event_zone_5``, ``top_event_zone_15``, and the same under the
       mixed slave order
     - (checked by the cases)
   * - ``EVENT.ENABLE`` committed on, off and on again while pairs run. No
       new layout epoch, the pair before each boundary and the pair after it
       follow their own banks, and under ENABLE 0 no burst is written and
       counters 14 to 16 stay. The armed bits follow the hysteresis while
       disabled, and the trigger model shows that armed bits standing still
       under ENABLE 0, or all set at ENABLE 1, would change the records.
     - ``top_event_enable_commit``, and the same under the mixed slave
       order
     - (checked by the cases)
   * - The allowances that the interface leaves open. A group's last
       response is held until a chosen clock from 14 clocks before to 18
       after the next pair's first output, and a consumer write empties a
       full ring from 16 clocks before to 16 after a pair's first output.
       The prediction tries every allowance that the timing allows and the
       case counts how often the records had to decide, failing when they
       never did. Further out the allowance is fixed, and a pair whose
       held group or full ring was released more than 8 clocks after its
       first output has no group.
     - ``top_event_open_allowance``, and the same under the mixed slave
       order
     - (checked by the case)
   * - Triggers disabled: no event burst, counters 14 to 16 at 0, frames as
       in release 1.3.
     - ``top_event_off``, ``top_s_event_off``
     - (checked by the cases)
   * - Event ring registers, the ``EVENT`` bank word, commit check 15,
       counters and interrupt bits 14 to 16.
     - ``regs_event``, ``regs_s_event``, ``top_registers``
     - (checked by the cases)
   * - Event ring properties at the ports of mth_dma: records never
       overwrite unreleased ones, groups published in pair order and only
       after OKAY responses, nothing lost or duplicated, burst shape, room.
     - ``make formal`` (``dma_events.*``), and the same properties as
       concurrent assertions bound in the D and S top-level cases, apart
       from ``top_registers``
     - (proved to the stated depth)

Reset
-----

Each reset is tested alone, in mid-traffic, with an access in the first clock
after it: ``timebase_reset``, ``regs_reset``, ``regs_s_reset``,
``ddc_reset``, ``ddc_ref_reset``, ``ddc_fs4_reset``, ``derot_d_reset``,
``derot_s_reset``, ``golay_d_reset``, ``golay_s_reset``, ``laser_reset``,
``dma_reset``, ``top_reset``, ``top_s_reset``, ``top_s_decimate``,
``regs_decimate``, ``port_registers`` and ``port_s_registers``. ``phase_s_reset`` resets
mth_phase in mid-walk and walks the store again as it was.
``port_reset_states`` starts the whole design from 32 random power-up states
and checks that every control output stays quiet after reset. The reset checks are made by the cases and by the assertions,
and have no cover points.

A reset of one clock must leave the block as a longer one does. The cases
below hold ``i_rst_n`` low for exactly one clock with every assertion on, so
an assertion that compares across the reset fails them in the clock after it.
After each reset a write and a read are started in the first clock after the
release clock, and every register and counter is read back at its reset
value.

.. list-table::
   :header-rows: 1

   * - Feature
     - Cases
     - Cover points (module)
   * - One-clock reset 5 to 40 clocks after the first reset, with nothing
       written in between, then traffic from a new setup. Every frame is
       compared with the bit-true model and the counters account for every
       complete pair.
     - ``top_reset_one_idle``, ``top_s_reset_one_idle``
     - (checked by the cases)
   * - D: one-clock resets in an A code, with bursts awaiting their
       responses and with a W beat held, each followed by traffic from a new
       setup. Every frame that entered the DMA is compared with the
       bit-true model, a frame that a reset cut short is not, and every other
       frame before a reset was read by the host. The counters after the
       last reset account for every frame.
     - ``top_reset_one_code``, ``top_reset_one_bursts``,
       ``top_reset_one_w_data``, and ``top_reset_one_traffic`` with five
       such resets in a row
     - (checked by the cases)
   * - S: one-clock resets in a sensor walk, in an A code, with bursts
       awaiting their responses and with a W beat held. The frames of each
       round are compared with the bit-true model before its reset, and the
       last round is drained and accounted.
     - ``top_s_reset_one_walk``, and ``top_s_reset_one_traffic`` with the
       four points in a row
     - (checked by the cases)

Proofs
------

``make formal`` runs every task of ``FORMAL_RUNS`` in the Makefile with
SymbiYosys and fails on a failed or undecided proof. The properties of a
proof are written in its ``formal/*_props.sv`` twice, as one-expression
assertions for the proof and as concurrent assertions that the unit and
top-level testbenches bind into the RTL (``formal/*_bind.sv``). Both forms
assert the same terms. In simulation each term is registered before it is
asserted, for the reason given for the cover points, so a concurrent
assertion fails one clock after the clock it judges. The environment rules of
a proof are checked in simulation as well, and a testbench that breaks one
fails its case. The harness of a proof (``formal/*_formal.sv``) holds the
unit, the start in reset, the size of the proof and the invariants that an
induction proof needs, which are proved with it as the ``lemma_*``
assertions. An induction proof is unbounded, and its depth is the induction
length.

.. list-table::
   :header-rows: 1

   * - Run
     - Properties
     - Method
     - Size
   * - ``dma_ring.*``
     - Ring pointers, frame start, burst shape, AW fields and count,
       addresses, outcomes, progress (mth_dma). Write data only of a raised
       burst, WLAST on beat 32, all strobes, AW and W held while stalled
       (``dma_ring.data``).
     - Induction, depth 8
     - Four ring slots of one page
   * - ``dma_events.ring``, ``.order``, ``.room``, ``.progress``,
       ``.shared``
     - Event ring of mth_dma at its ports. The producer within R of the
       consumer, 0 after reset and after a restart, moving only at a
       publication. Every event burst inside the free part of the ring.
       Bursts of a group at the next index, the rest of their 8-record
       block, with the AW fields and at most eight outstanding. Write data
       only of a raised burst and in address order, WLAST on the last beat
       of every frame and event burst, all strobes, AW and W held while
       stalled, one chosen record of each group bit for bit at its index.
       Publication only after OKAY responses, by the group's size, never
       after an error. Room 0 while a group is held or the ring restarts,
       and equal to min(64, R - fill) 8 clocks after the last change. A
       group of n records in b bursts closes within 8 + n + 6b clocks of
       its end when the memory never stalls. ``.shared`` runs frames beside
       the records.
     - BMC, depths 24, 16, 24, 40 and 16
     - ``EVENT_RECORDS`` 8 or 16, two ring slots
   * - ``pair_rules.prove``, ``pair_rules.s_prove``
     - Headers only for a B whose A is the launch before it in the same
       origin, header fields and span, every count of the shot start table,
       one frame or one count per complete pair. The record marks exactly
       such a B with ``after_a``, and ``first`` may mark any launch. In S
       also the header's output count, the sum of ``SENSORS[f]`` over the
       fibers of the B record, and flag bit 5.
     - PDR
     - D and S builds
   * - ``pair_frame.frame``
     - Bins only of a kept pair, under its own shot record, first and last
       flags once per frame, every kept frame complete at its shot end,
       every shot end with its shot number (mth_pair, D).
     - Induction, depth 20
     - ``MAX_BINS`` = 8, ``BIN_OFFSET`` up to 2
   * - ``phase_walk.prove``
     - The S walk of mth_phase. One sensor request every second clock from
       the clock after ``i_walk``, fibers ascending and sensors in table
       order. FIRST and SECOND of a valid sensor read from the store in
       the two clocks after its entry, no read for an invalid one and no
       store write once the walk reads. One output per request 30 clocks
       later, with its index, ``o_first``, ``o_last`` and ``o_invalid``.
       ``o_shot_done`` 31 clocks after a shot end, or 32 after the last
       request of a walk (T + 31 + 2n), with every output out. A walk with
       no sensors gives no request and no output.
     - Induction, depth 4
     - Two walked fibers of up to two sensors each
   * - ``pair_marks.prove``
     - Mark counts and sums of S (mth_pair). Bitmap reads only of enabled
       fibers and window words, each chunk of 8 window bins read once and
       in order. Sums only in a kept B after its A, each fiber's in
       reflector order below M(f). ``o_shot_end`` 14 clocks after the
       window's last sample, with the shot number of its record. ``o_walk``
       exactly at the end of a kept B,
       after its last sum, with the sums and ``o_marks`` of every fiber
       equal to the marks of its A, to the marks of the bitmap words read
       and to the marked window bins.
     - Induction, depth 6
     - ``MAX_BINS`` = 4, ``BIN_OFFSET`` up to 1, eight fibers
   * - ``pair_marks.limit``
     - M(f) never above 512, with any window and any bitmap word (the mark
       harness with ``LIMIT`` set).
     - Induction, depth 2
     - ``MAX_BINS`` = 1,024
   * - ``*.cover``
     - Reachability of kept pairs, counts, walks over several fibers, empty
       walks, invalid outputs and dropped B shots.
     - Cover, depth 16 to 80 (``dma_events.cover`` 40, without the wrap of
       the event producer, which depth 60 did not reach). The DMA covers
       are sought from step 72 (``dma_ring.cover``) and step 32
       (``dma_events.cover``) on, one or two steps before the first step
       at which they were reached, because the steps before cost most of
       the run.
     -

The DMA proofs share one slave on the write channels. It may accept an
address before, with or after any beat of its burst, takes the beats of a
burst before its address if they come, answers a burst only once it has its
address and its last beat, in address order, with ID 0 and any response. It
never sees a beat of a burst not yet raised, because the properties forbid
one. The progress properties hold for a slave that takes every beat when it
is offered, takes an address at the latest in the clock after the last beat
of its burst and answers every burst with OKAY as soon as it may. Any other
choice of the slave counts as a stall, as do body words in consecutive
clocks in the frame ring proof, above the S peak of one word every two
clocks on the mth_dma page. With the write channel of release 1.4, which
showed a burst's data only after its address was accepted, the event group
progress fails at depth 23 against a slave that waits for the last beat.

The ring proof takes the verdict of mth_laser as part of its environment. The
header's shot number (``i_header_shot``) is on ``i_trailer_shot`` in the clock
of the last body word. In a frame without outputs it can come later, and once presented it
stays until the fourth clock after the header. The next header after a frame
without outputs waits for that verdict and comes at least five clocks after
the header. Frames whose verdict is late count as stalled in the progress
properties as well.

The environment of the walk proof is that of the mth_phase page: table data
exactly three clocks after each request and free in every other clock, no
sum and no shot end during a walk, walked sensor counts held, mark counts
up to 512. The frame and mark proofs share the correlator stream of the
mth_pair page: lanes ascending, one shot at a time with its record held, no
burst result during a B shot, and in D the first flag on lag 0 and no
samples in consecutive clocks. The mark proof also takes a sample in any
clock, one configuration and one bitmap per epoch, and the bitmap word three
clocks after its request. The walk proof also passed once with every fiber walked and up to
256 sensors each, which takes 7.5 minutes and is not in ``FORMAL_RUNS``.

The proof compares the mark counts of a walk with the bitmap of its harness
(``marks_counted``). A testbench has no such bitmap, so in simulation the
counts are compared with the bitmap words that the unit read
(``marks_read``), and ``marks_chunk`` requires every chunk of the window to
be read once and in order. The proof holds both.

Each property set runs in these simulation cases. The D pair builds and the D
top-level builds bind the pairing and frame properties
(``formal/mth_pair_bind.sv``). The S pair builds bind the pairing and mark
properties (``formal/mth_pair_s_bind.sv``), and the S top-level build binds
these and the walk properties. Both top-level variants bind the event ring
properties (``formal/mth_dma_events_bind.sv``), except that ``top_registers``
runs in a D build of its own without them, because it writes
``EVENT_CONSUMER`` values outside the host behaviour that the proofs assume.
In a top-level case the environment rules of a proof are met by the
neighbouring units, not by a testbench.

.. list-table::
   :header-rows: 1

   * - Properties
     - Proof runs
     - Simulation cases
   * - ``mth_dma_ring_props``
     - ``dma_ring.*``
     - ``dma_sizes``, ``dma_ring_full``, ``dma_overflow``, ``dma_error``,
       ``dma_random``, ``dma_reset``, ``dma_w_stall``, ``dma_empty_frames``,
       ``dma_trailer``
   * - ``mth_dma_events_props``
     - ``dma_events.*``
     - every D top-level case (``top_*``) but ``top_registers``, and every
       S top-level case (``top_s_*``). The DMA unit cases do not bind them,
       because they feed records outside the allowance on purpose.
   * - ``mth_pair_rules_props``, D
     - ``pair_rules.prove``, ``pair_rules.cover``
     - ``pair_cancel``, ``pair_random``, ``pair_rules``, ``pair_origin``,
       ``pair_flops_random``, ``pair_flops_rules``, ``pair_full_random``,
       and every D top-level case (``top_*``)
   * - ``mth_pair_rules_props``, S
     - ``pair_rules.s_prove``, ``pair_rules.s_cover``
     - ``pair_s_cancel``, ``pair_s_random``, ``pair_s_rules``,
       ``pair_s_edges``, ``pair_s_flops_random``, ``pair_s_full_random``,
       ``pair_s_full_overflow``, ``pair_s_origin``, and every S top-level case
       (``top_s_*``)
   * - ``mth_pair_frame_props``
     - ``pair_frame.frame``, ``pair_frame.cover``
     - ``pair_cancel``, ``pair_random``, ``pair_rules``, ``pair_origin``,
       ``pair_flops_random``, ``pair_flops_rules``, ``pair_full_random``,
       and every D top-level case (``top_*``)
   * - ``mth_pair_marks_props``
     - ``pair_marks.prove``, ``pair_marks.cover``, ``pair_marks.limit``
     - ``pair_s_cancel``, ``pair_s_random``, ``pair_s_rules``,
       ``pair_s_edges``, ``pair_s_flops_random``, ``pair_s_full_random``,
       ``pair_s_full_overflow``, ``pair_s_origin``, and every S top-level case
       (``top_s_*``)
   * - ``mth_phase_walk_props``
     - ``phase_walk.prove``, ``phase_walk.cover``
     - ``phase_s_random``, ``phase_s_reference``, ``phase_s_order``,
       ``phase_s_marks``, ``phase_s_counts``, ``phase_s_full``,
       ``phase_s_stream``, ``phase_s_reset``, and every S top-level case
       (``top_s_*``)

Open cover points
-----------------

Every cover point named on this page is hit by the cases listed with it, so
none is open. A cover point that cannot be hit yet is listed here, in a table
of the cover point and the reason, and ``make coverage`` then reports it as
open instead of failing.
