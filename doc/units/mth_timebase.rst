mth_timebase
============

mth_timebase keeps the PPS time, checks the reference tick and the PPS,
schedules launches on the grid and sends the Golay code to the modulator. It
hands a shot record to the rest of the block at every launch. The rules seen
at the ports are those of the Timebase, Launch grid and Shot record sections
of the interface specification. This page adds the internal timing that a
unit testbench needs.

A clock is the time between two rising edges. An input is sampled at the
edge that ends its clock, and a registered output changes at the edge that
starts its clock.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_ref_tick``, ``i_pps``
     - 1
     - Reference tick and PPS from the timing card.
   * - ``i_enable``, ``i_resync``
     - 1
     - ``CONTROL.ENABLE`` and a one-clock pulse for a RESYNC write.
   * - ``i_grid``
     - ``grid_t``
     - Grid registers, copied at the origin.
   * - ``i_cfg``
     - ``cfg_t``
     - Active bank.
   * - ``i_seconds_set``, ``i_seconds_value``
     - 1, 32
     - One-clock pulse for a ``TIME_SECONDS_SET`` write, and its value.
   * - ``i_track_delay``, ``i_track_freq``, ``i_timing_locked``
     - 16, 24, 1
     - Loop values, copied into the record at an A launch.
   * - ``i_freq_average``, ``i_average_count``
     - 24, 16
     - ``o_freq_average`` and ``o_average_count`` of mth_carrier. The
       average is the held frequency of a corrected pair.
   * - ``i_laser_locked``
     - 1
     - ``o_locked`` of mth_laser.
   * - ``o_code_bit``, ``o_ao_gate``
     - 1
     - Modulator chip and AO gate.
   * - ``o_launch``, ``o_shot``
     - 1, ``shot_t``
     - Launch pulse and the record of the latest launch.
   * - ``o_pair_boundary``
     - 1
     - High in the clock of every even grid point.
   * - ``o_running``
     - 1
     - ``STATUS.RUNNING``.
   * - ``o_time``
     - ``time_t``
     - Time of the current clock.
   * - ``o_lost_lock``, ``o_ref_fault``
     - 1
     - ``STATUS.LOST_LOCK`` and ``STATUS.REF_FAULT``.
   * - ``o_events``
     - 13
     - ``EV_REF_FAULT``, ``EV_LOST_LOCK`` and ``EV_LAUNCH_SKIP``. The other
       bits are 0.
   * - ``o_laser_settled``
     - 1
     - ``LASER_STATUS.SETTLED``: ``i_average_count`` >= 2^k, with k the
       ``LASER_AVERAGE.SHIFT`` of ``i_cfg``, in the same clock, and k not
       above the shift of the latest launch before that clock.

Time and checks
---------------

Ticks and seconds run in two registers with a precomputed seconds + 1, so a
wrap needs no adder. The origin clock itself must read tick 0, so
``o_time``, ``o_running`` and, for a ``GRID_OFFSET`` of 0, ``o_pair_boundary``
are muxed from ``i_pps`` after the registers. ``o_laser_settled`` is a
compare of two inputs and a register. Everything else is registered, ``o_shot`` included.
The origin is armed in the clock after ``i_enable`` is first seen high or
after a RESYNC pulse while enabled, so a PPS edge in the clock of the enable
write itself is not an origin.

The PPS window of the interface specification is tracked with two flags, an
edge seen and a failure counted, both cleared at tick
``CLOCKS_PER_SECOND`` / 2. The reference check counts clocks since the latest
rising edge up to 49 and is idle until the first edge after reset or after a
missing edge.

Launch pipeline
---------------

A down counter marks the grid points. The skip decision is made two clocks
after the point, so that a bank applied at the boundary (in the clock after
``o_pair_boundary``) is used for that point's spacing and code. The spacing
limit 8 * (``ROUND_TRIP`` + N + ``GUARD``) is registered from ``i_cfg`` every
clock. Every point is tested, the first after an origin included. A point is
skipped when a launch decided earlier has not fired yet, or when its own
launch clock would lie fewer than the limit after the launch clock of the
latest launch that fired, of this origin or an earlier one. The limit of
that launch's own decision is kept when it fires and applies too, because a
commit applied while the grid is stopped can shorten the limit below the
code and window still in flight. A launch cancelled by a resync or a low
``i_enable`` never fired and does not count, and after reset there is no
previous launch.

The distance is taken from a saturating count of clocks since the clock
before the latest launch, plus the copied ``GRID_LAUNCH_DELAY`` less 3. The
sum is registered from the count of the next clock, so it is one clock
ahead of the decision that reads it. The launch delay changes only in the
clock after an origin, and no decision falls in that clock, so the sum is
exact. Within one origin the test gives the same skips as a comparison of
grid points, and across origins it compares launch clocks, because the two
origins may have different launch delays. A launch counter is then loaded
with the remaining delay, so the launch falls exactly ``GRID_LAUNCH_DELAY``
clocks after its point.

.. list-table::
   :header-rows: 1

   * - Clock
     - What happens
   * - G
     - Grid point k. ``o_pair_boundary`` is high when k is even.
   * - G + 1
     - The bank used for point k is the one in ``i_cfg`` in this clock.
   * - G + 2
     - Skip decision.
   * - G + 3
     - ``EV_LAUNCH_SKIP`` for a skipped point.
   * - G + D - 1
     - The record takes its inputs (see below).
   * - G + D
     - Launch (D is the copied ``GRID_LAUNCH_DELAY``). ``o_launch`` is high,
       ``o_shot`` changes, ``o_ao_gate`` rises and ``o_code_bit`` carries
       chip 0.
   * - G + D + 8N - 1
     - Last clock of the code. ``o_ao_gate`` falls in the next clock.

The record is loaded at the edge that starts the launch clock, so every
input that it takes is sampled in the clock before ``o_launch`` is high
(G + D - 1): ``i_cfg``, ``i_track_delay``, ``i_track_freq``,
``i_freq_average``, ``i_timing_locked``, ``i_laser_locked`` and
``i_average_count``. Only the period fields are taken earlier, at the
launch decision (see "Period of the pair"). An A sets APPLIED
(``laser_apply``) when, in clock G + D - 1, ``LASER.ENABLE`` of ``i_cfg``
is set, ``i_laser_locked`` is 1, the average is settled (the value of
``o_laser_settled``) and ``i_cfg`` has no change of ``LASER`` against the
previous launch. Two registers hold the ``LASER.BANDWIDTH`` and
``LASER.ENABLE`` of the latest record, loaded with it and reset to 0, and a
third holds its ``LASER_AVERAGE.SHIFT``, loaded in the launch clock and
reset to 0, so that it changes in the clock in which mth_carrier restarts
its count. The change term makes APPLIED 0 for the A of a commit that
changes ``LASER.BANDWIDTH`` or sets ``LASER.ENABLE``, however late mth_laser
clears ``i_laser_locked``. Its held frequency is ``i_freq_average`` when APPLIED
is set and ``i_track_freq`` otherwise, chosen in front of the record
register from the same bit. A lock or settled change first seen in clock
G + D - 1 therefore decides the pair, and one first seen in the launch clock
G + D does not. mth_laser takes APPLIED from the record in the launch clock.

A B whose previous launch was the A of the same pair number in the same
origin repeats the held delay, held frequency, unlocked bit and APPLIED of
that A, and its record has ``after_a`` set. Any other B (a B without its A)
takes the held delay, ``i_track_freq`` and the unlocked bit from the clock
before its own launch, and APPLIED 0. This happens after a skipped A point,
also when the first point of an origin is skipped and the latest launch of
the earlier origin was an A with the same pair number. A register set at
every origin and cleared at every launch tells the two origins apart, and
its value at the launch is the record's ``first`` bit. ``after_a`` is 0 in
the record of every A. The shot number of the first launch after reset is
0. The launch time is the time of the launch clock.

Period of the pair
------------------

The period fields of a B record come from a serial remainder that restarts
at every pair boundary, skipped or not. In the boundary clock G it takes the
pair number p = k / 2, and in G + 1 it takes M (``DECIMATE_PAIRS``) from
``i_cfg``, which is then the bank applied at that boundary. From G + 2 it
shifts p in from its top bit, one bit per clock, and subtracts M from the
partial remainder whenever the difference is not negative. After 31 steps
the remainder is p mod M, and it is ready from G + 34 until the next
boundary. PERIOD_END compares it with M - 1 when the launch decision copies
it.

.. list-table::
   :header-rows: 1

   * - Clock
     - What happens
   * - G
     - Pair boundary, p taken and the result cleared.
   * - G + 1
     - M taken from ``i_cfg``.
   * - G + 2 to G + 32
     - One bit of p per clock, most significant first.
   * - G + 33
     - Last step done.
   * - G + 34
     - Result ready.

The launch decision of the B point copies the result next to the launch
counter, and the record takes it at the launch. An A takes 0 in both fields.
Because the copy is made at the decision, a ``GRID_LAUNCH_DELAY`` above the
grid period still gives a B the fields of its own pair. A B that follows its
A is decided at least 8 * (``ROUND_TRIP`` + N + ``GUARD``) clocks after its
boundary, far beyond G + 34, and an assertion checks that the result is
ready at every such launch. Only a ``GRID_PERIOD`` below 32 lets a B without
its A be decided earlier. It then carries a partial remainder with
PERIOD_END 0, and mth_pair discards it in any case.

A RESYNC pulse or a low ``i_enable`` cancels the armed launch and the
decisions in flight. Points from two clocks before that clock on are neither
launched nor counted. The skip rule keeps every launch at least the span of
the previous launch after it, so every code is sent whole and its bin window
ends before the next launch.

Code generator
--------------

The chip index and the clock within the chip are counters started at the
launch. The bit of the next chip is computed with ``golay_bit()`` one chip
ahead and registered, so the Golay chain has eight clocks. N and A or B are
taken at the launch. ``o_code_bit`` and ``o_ao_gate`` are forced low while
``i_rst_n`` is low.

Verification
------------

The unit testbench (``dv/unit/timebase``) runs at a ``CLOCKS_PER_SECOND`` of
20,000 and holds a clock-by-clock model of this page and the interface
specification. Every clock it compares ``o_launch``, ``o_code_bit``,
``o_ao_gate``, ``o_pair_boundary``, ``o_running``, ``o_time``, the status
bits, ``o_laser_settled`` and ``o_events``, and every record field at each
launch. The Golay chips
come from a recursive concatenation in the testbench. Launch clocks are also
compared with grid points computed from the observed PPS clock alone. The
origin cases place every PPS edge themselves, at a spacing of 1,672 clocks
on a period of 2,034, and compare every launch clock, the skip count and the
``first`` and ``after_a`` bits at the ports with a plan that the testbench
works out from the spacing rule alone.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Measured with seed of the case
   * - ``timebase_grid``
     - 4 s each at N = 64, 128 and 512 with periods of 1,235, 1,667 and
       4,739 clocks (3 modulo 8)
     - 129 launches at their grid points, no skip, every chip checked
   * - ``timebase_pps``
     - PPS one clock early, one late, one missing
     - exactly one lost-lock event each, grid unchanged
   * - ``timebase_ref``
     - tick spacings of 47 and 49, a missing tick, restart
     - one reference fault each
   * - ``timebase_skip``
     - period 696 at spacings of 1,152, 696 and 704, a resync that puts the
       first new point 144 clocks after the latest launch, then banks changed
       at every boundary
     - alternate skips, none at equal spacing, the first point after the
       origin skipped and the first launch 1,536 clocks after the latest one
   * - ``timebase_resync``
     - seconds set, resync to a new PPS phase and grid, disable and enable
     - launches on the new grid from the new origin
   * - ``timebase_reset``
     - reset during a 512-chip code, four times
     - outputs low in reset and in its first clock, no stale launch
   * - ``timebase_held_average``
     - ``LASER.ENABLE``, ``i_laser_locked`` and ``i_average_count`` around
       2^k changed every few clocks, k of 0, 3, 6 and 15, 162 launches
     - every record as modelled, A launches seen for each of the eight
       combinations of enable, lock and settled (3 to 16 each), and 6 of
       81 B launches whose own values would decide otherwise
   * - ``timebase_apply_clock``
     - ``i_laser_locked`` or the settled average changed for one clock at
       G + D - 2, G + D - 1, G + D and G + D + 1 of an A launch, from a
       level of 0 and of 1, 8 A launches each way
     - APPLIED and the held frequency followed clock G + D - 1 in all 128
   * - ``timebase_b_without_a``
     - A bank change at a pair boundary to a spacing of 1,152 at a period of
       696, then a resync to a spacing of 1,840, which launches every third
       point
     - 29 and 15 B launches without their A, each with APPLIED 0 and the
       loop values of the clock before its own launch, none of the launch
       before it
   * - ``timebase_period``
     - ``DECIMATE_PAIRS`` of 7, 256, 3 and 1 changed at pair boundaries on a
       period of 110 that launches every fifth point, then a period of 600,
       then a launch delay of 1,300
     - period fields of 1,096 B records as modelled, pair numbers up to
       3,402, the largest index M - 1 and PERIOD_END seen for every M
   * - ``timebase_laser_change``
     - ``LASER.BANDWIDTH``, ``LASER.ENABLE`` or ``LASER_AVERAGE.SHIFT``
       (2 to 10) changed in the clock after most pair boundaries, 49 times
       in the clock before an A launch or in its launch clock, lock held
       and 1,024 updates, 400 launches
     - APPLIED only for the 48 A launches with no change of ``LASER`` and
       no raised shift (11 of them after a lowered shift), none of the 40
       after a bandwidth change, 14 after ENABLE set and 13 after a raised
       shift. SETTLED low in 19,690 clocks for the shift of the latest
       launch alone, and back in the clock after 12 of the 13 launches that
       raised it
   * - ``timebase_origin_in_a``
     - N = 64, resyncs and origins whose first point would launch 86 and 300
       clocks after an A launch, and 88 clocks after its code
     - all three first points skipped, 9 launches and 3 skips as the rule
       gives them, every launch clock, ``first`` and ``after_a`` checked
   * - ``timebase_origin_in_b``
     - as above, after a B launch, 10 and 300 clocks after it and in the
       last clock of its code (grid offset 17)
     - 3 first points skipped, 10 launches, each first launch a B without its
       A
   * - ``timebase_origin_after_code``
     - first points 920 clocks after a B, and 1,671, 1,672 and 1,673 clocks
       after an A or a B
     - skipped at 920 and 1,671, launched at 1,672 and 1,673, 17 launches and
       3 skips
   * - ``timebase_enable_again``
     - ENABLE cleared and set again after a launch, first points 700 and
       1,671 clocks later, then ENABLE cleared between the decision and the
       launch at a launch delay of 600, the next first point 1,800 clocks
       after the launch that fired
     - 2 first points skipped, the cancelled launch not counted, so the last
       first point launched, 14 launches
   * - ``timebase_two_origins``
     - two origins within one A code and two within one B code, their first
       points 100 and 400 clocks after the launch
     - all 4 first points skipped, both codes sent whole, 8 launches
   * - ``timebase_origin_delay``
     - launch delays of 8 and 700 in turn, first points 1,671, 1,672, 1,700
       and 1,000 clocks after the latest launch
     - skipped below 1,672 and launched from it, whichever way the delay
       changed, 17 launches and 3 skips
   * - ``timebase_origin_shrink``
     - ``ROUND_TRIP`` and ``GUARD`` changed while ``i_enable`` is low, so the
       limit goes from 1,672 to 832 clocks and back, first points 900 to
       1,672 clocks after the latest launch
     - skipped while closer than the larger of the two limits, 20 launches
       and 4 skips
