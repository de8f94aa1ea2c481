Interface specification
=======================

This is what the block shows at its ports and registers. A testbench built
from this page, the unit pages and the port list of
``mth_top`` must be able to predict every port value that the page fixes.
Numbers in ``UPPER_CASE`` are parameters or constants of ``mth_pkg``.

Ports
-----

Every port is synchronous to ``i_clk``. Inputs are sampled at the rising edge.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Converter sample clock, 480 MHz.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``i_lane``
     - in
     - 9 x 14
     - Converter samples, two's complement. ``i_lane[0]`` is the reference
       tap, ``i_lane[1..8]`` the sensing lanes (1 to 4 in D). The aux lane of
       the laser correction is ``i_lane[5]`` in D and ``i_lane[8]`` in S.
   * - ``i_ref_tick``
     - in
     - 1
     - 10 MHz reference from the timing card.
   * - ``i_pps``
     - in
     - 1
     - Pulse per second. Its rising edge marks the second.
   * - ``o_code_bit``
     - out
     - 1
     - Probe chip to the phase modulator. 0 is chip value +1, 1 is -1.
   * - ``o_ao_gate``
     - out
     - 1
     - Acousto-optic gate, high while a code is sent.
   * - ``*_csr_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit byte address, 32-bit data.
   * - ``*_mem_*``
     - 
     - 
     - AXI4 write master, 40-bit address, 64-bit data, AW, W and B channels
       only.
   * - ``o_irq``
     - out
     - 1
     - Interrupt, high while any enabled status bit is set.

Port timing
~~~~~~~~~~~

Every port apart from ``i_clk`` is signed off against one budget, in
picoseconds from the rising edge of ``i_clk`` at its pin (period 2,083 ps):

.. list-table::
   :header-rows: 1

   * - Ports
     - Latest change
     - Earliest change
   * - Inputs, ``i_rst_n`` included
     - 600 ps after the edge. The block takes the value at the next edge.
     - 50 ps after the edge. The block still takes the old value at this edge.
   * - Outputs
     - 1,433 ps after the edge, so 600 ps before the next edge, with 50 ps of
       clock uncertainty.
     - 50 ps after the edge, with a further 10 ps of clock uncertainty in
       the hold check.

Each side gives what the other assumes. A driver that holds its outputs for
50 ps after the edge meets the inputs, and the outputs meet a receiver of
the same convention, a second instance of the block included. In
``syn/mth.sdc`` these are input delays of 600 ps (maximum) and 50 ps
(minimum) and output delays of 600 ps (maximum) and -50 ps (minimum).

Reset
-----

While ``i_rst_n`` is low, and in the clock in which it returns high, the block
accepts no transfer: ``o_csr_awready``, ``o_csr_wready``, ``o_csr_arready``
and ``o_mem_bready`` are low, ``o_csr_bvalid``, ``o_csr_rvalid``,
``o_mem_awvalid`` and ``o_mem_wvalid`` are low, and ``o_code_bit``,
``o_ao_gate`` and ``o_irq`` are low. The first clock after the one in which
``i_rst_n`` is sampled high can accept a transfer. Every register returns to
its reset value, every counter to zero and every held loop value to its reset
value. A reset has no minimum length, and one clock with ``i_rst_n`` low
leaves the block in the same state as a longer reset. The block has one clock
domain, so reset of the block is the only reset. A write master cannot abandon
a burst, so the AXI interconnect and the memory must be reset with the block.

Timebase
--------

A PPS edge is a clock in which ``i_pps`` is 1 and was 0 in the clock before.
The block keeps a time of 32-bit seconds and a 32-bit tick count. Ticks count
from 0 to ``CLOCKS_PER_SECOND`` - 1 and wrap, and seconds increment at the
wrap. After reset both are 0 and count freely.

The origin is the first PPS edge after ``CONTROL.ENABLE`` rises, or the first
after a write of ``CONTROL.RESYNC`` while enabled. At the origin, ticks are
set to 0 in the PPS clock (so that clock reads 0) and seconds increment as at
a wrap. The grid registers are copied at the origin and used until the next.
``STATUS.RUNNING`` is high from the origin until enable is cleared, through any
resync.

After the origin each PPS edge must fall in a clock whose tick count is 0.
The check is made once per window, which runs from tick
``CLOCKS_PER_SECOND`` / 2 to tick ``CLOCKS_PER_SECOND`` / 2 - 1 of the next
second, so every wrap lies in the middle of its own window. A window fails
when it holds a PPS edge in any clock other than tick 0, or no PPS edge at
all. The failure is counted at the first offending edge, or at the last clock
of a window without an edge, and a window fails at most once. A PPS one clock
early or late, or a missing one, therefore fails exactly one check. Each
failed check increments the lost-lock counter and raises its event. The time
and the grid go on from the free count, and ticks are not realigned.
``STATUS.LOST_LOCK`` shows the result of the latest check. It is set by a
failure, cleared by an edge at tick 0 in a window that has not failed, and
cleared at the origin. An origin starts a new window. The PPS edge of an origin is not checked, and the
check runs from the origin until ``CONTROL.ENABLE`` is cleared.

A write of ``TIME_SECONDS_SET`` takes effect at the next wrap or origin: the
seconds become the written value in the clock in which ticks return to 0.

Rising edges of ``i_ref_tick`` must be exactly 48 clocks apart. An edge at any
other spacing, or 49 clocks without an edge, is a reference fault. Each
increments the reference-fault counter and raises its event, and after a
missing edge the check restarts at the next edge. After reset the first edge
starts the check. ``STATUS.REF_FAULT`` shows the latest check. An input that
is already high in the first clock after reset does not make an edge, for
``i_ref_tick`` and ``i_pps`` alike.

Launch grid
-----------

With P the clock of the origin and the copied grid fields, grid point k lies
at clock P + ``GRID_OFFSET`` + k * ``GRID_PERIOD`` for k = 0, 1, 2 and so
on. The grid is one continuous sequence and does not restart each second.
Even points launch an A code and odd points a B code. Pair p is made of the
points 2p and 2p+1.

A launch fires ``GRID_LAUNCH_DELAY`` clocks after its grid point: in that
clock ``o_code_bit`` carries the first clock of chip 0 and ``o_ao_gate``
rises. Each chip lasts 8 clocks, so a code of N chips holds ``o_ao_gate`` high
for exactly 8N clocks. Between codes both outputs are 0. Chip i of code A or
B is given by ``golay_bit()`` of ``mth_pkg``:

.. code-block:: text

   A(1) = B(1) = (+1)
   A(2n) = A(n) followed by B(n)
   B(2n) = A(n) followed by -B(n)

A grid point is skipped, and the skip is counted, when it lies fewer than
8 * (``ROUND_TRIP`` + N + ``GUARD``) clocks after the grid point of the
previous launch, with N and the fields of the active bank. The spacing comes
from ``ROUND_TRIP``, the configured round trip of the fiber, and not from the
bin window, because echoes from the far end must die out before the next
launch. A host that reads only the first bins of a long cable (8,000 bins of
a 55 km cable) therefore sets ``ROUND_TRIP`` to the round trip of the whole
cable. A grid point is also skipped, and counted, when the launch of an
earlier point has not fired yet, which happens only when
``GRID_LAUNCH_DELAY`` is not below ``GRID_PERIOD``. The first point after an
origin is skipped too when its launch would fire fewer than 8 x
(``ROUND_TRIP`` + N + ``GUARD``) clocks after the previous launch, of any
origin. Because ``GRID_LAUNCH_DELAY`` may differ between two origins, this
test compares launch clocks, and a launch that a resync or a cleared ENABLE
cancelled before it fired does not count as the previous launch. The
spacing of the previous launch, with N and the fields of the bank active at
its own grid point, applies as well, so a commit applied while the grid is
stopped cannot bring a launch into the code or the bin window of the
previous one. A skipped A
leaves its B to be discarded as a B without its A, also when the previous
launch, of an earlier origin, was an A with the same pair number.

A write of ``CONTROL.RESYNC``, or clearing ``CONTROL.ENABLE``, stops the grid
at once: no launch fires after the clock of that request, and the grid
restarts at the next origin. A code already being sent is finished. A
``GRID_PERIOD`` of 0 is taken as 2^32.

Every even grid point is a pair boundary, including a skipped one. A pending
commit is applied there, and the A launched from that point uses the newly
active bank.

Shot record
-----------

Each launch makes a shot record (``shot_t``). The shot number counts launches
from reset. The pair number is k / 2 for grid point k since the last origin.
The launch time is the time in the launch clock. The held delay and held
frequency are copied from the loops at an A launch and repeated for its B.
A B whose previous launch was not the A of its pair in the same origin (a B
without its A) copies them from the loops in its own launch clock instead, so
it never carries the values of another pair. The record also carries APPLIED, which
says whether the laser correction is applied to the pair. It is formed once,
from the values of the clock before the launch clock of the A, as
``LASER.ENABLE`` of the A's bank and ``LASER_STATUS.LOCKED`` and the
frequency average settled and no change of ``LASER`` at the A (see "Laser
correction"), and it is repeated for the B. A B without its A has APPLIED
0. For a pair with APPLIED set, the held frequency is the frequency average
in place of the latest estimate. Both choices take the same bit, so a pair
is never derotated by the average without being corrected, or the reverse.
Two failed-check bits tell whether a lost-lock or a reference-fault event was
raised from the latest pair boundary up to the clock before the launch
clock. Two bits mark the first launch after an origin and a B launched
right after the A of its pair (a B with its A). The record also carries the
whole active bank.

The record of a B carries the period fields of its pair (see "Output
decimation"): the period index p mod M and PERIOD_END, set when p mod M is
M - 1, with p the pair number and M the ``DECIMATE_PAIRS`` of the bank
active at the pair boundary. They are formed during the A shot, so the
record of an A carries both as 0. With M of 1 every B has PERIOD_END set.

Registers
---------

Addresses are byte offsets, all registers are 32 bits wide and word aligned.
A read of an unmapped address returns 0 with OKAY and a write to one is
ignored with OKAY. Write strobes are ignored: every write writes the whole
word. Reserved bits read 0.

Access types are RO (read only, writes ignored with OKAY), RW, W1C (write 1
to clear), W1S (write 1 to start, reads as described).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D544844
     - Block identifier.
   * - 0x0004
     - ``CAPS``
     - RO
     - parameter
     - [0] variant (0 D, 1 S), [7:4] ``MAX_CODE_LOG2``, [31:16]
       ``MAX_BINS`` (65535 when it is 65536 or more).
   * - 0x0008
     - ``CONTROL``
     - RW
     - 0
     - [0] ENABLE. [1] RESYNC, write 1 to take a new origin at the next PPS
       edge, reads 0.
   * - 0x000C
     - ``COMMIT``
     - W1S
     - 0
     - [0] PENDING, write 1 to commit the staging bank, reads 1 until the
       commit has completed. [1] ERROR, RO, set when the latest commit was
       refused. [15:8] CAUSE, RO, the first failed check of the latest
       refused commit.
   * - 0x0010
     - ``STATUS``
     - RO
     - 0x10
     - [0] RUNNING, [1] LOST_LOCK, [2] REF_FAULT, [3] TIMING_LOCKED,
       [4] DMA_IDLE, no frame and no event group in flight.
   * - 0x0014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit e is set by event e (see Events).
   * - 0x0018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Bit e enables ``IRQ_STATUS`` bit e onto ``o_irq``.
   * - 0x001C
     - ``TIME_SECONDS_SET``
     - RW
     - 0
     - Seconds to load at the next wrap. A write arms the load.
   * - 0x0020
     - ``TIME_TICKS``
     - RO
     - 0
     - Tick count. Reading it latches the seconds into ``TIME_SECONDS``.
   * - 0x0024
     - ``TIME_SECONDS``
     - RO
     - 0
     - Seconds latched by the latest read of ``TIME_TICKS``.
   * - 0x0028
     - ``LOOP_FREQ``
     - RO
     - 0
     - Current frequency estimate, NCO increment per chip, sign-extended.
   * - 0x002C
     - ``LOOP_DELAY``
     - RO
     - 0
     - [15:0] current held-value candidate of the code delay, in samples.
   * - 0x0030
     - ``VERSION``
     - RO
     - 0x00000105
     - Release of the block, 1.5: [15:8] major, [7:0] minor.
   * - 0x0034
     - ``LASER_STATUS``
     - RO
     - 0
     - [0] LOCKED, [2:1] STAGE of the tracker (0 aid, 1 wide, 2 narrow),
       [3] SETTLED, the frequency average has taken at least 2^k updates,
       k = ``LASER_AVERAGE.SHIFT`` of the active bank (see "Frequency
       average"), [31:16] magnitude of
       the latest aux chip.
   * - 0x0038
     - ``LASER_FREQ``
     - RO
     - 0
     - Tracker frequency, turns per chip times 2^32, two's complement. The
       beat offset is ``LASER_FREQ`` * 60 MHz / 2^32.
   * - 0x0040
     - ``GRID_PERIOD``
     - RW
     - 0
     - Clocks between grid points. Taken at the origin.
   * - 0x0044
     - ``GRID_OFFSET``
     - RW
     - 0
     - Clocks from the origin PPS to grid point 0. Taken at the origin.
   * - 0x0048
     - ``GRID_LAUNCH_DELAY``
     - RW
     - 8
     - [15:0] clocks from a grid point to its launch. A write with [15:0]
       below ``LAUNCH_DELAY_MIN`` is refused with SLVERR.
   * - 0x0050
     - ``RING_BASE_LO``
     - RW
     - 0
     - [31:12] bits 31:12 of the ring base. Bits 11:0 read 0.
   * - 0x0054
     - ``RING_BASE_HI``
     - RW
     - 0
     - [7:0] bits 39:32 of the ring base.
   * - 0x0058
     - ``RING_SLOTS``
     - RW
     - 1
     - Number of slots S, 1 to ``RING_SLOTS_MAX``.
   * - 0x005C
     - ``RING_SLOT_PAGES``
     - RW
     - 1
     - [15:0] slot size in 4 KB pages, at least 1.
   * - 0x0060
     - ``RING_PRODUCER``
     - RO
     - 0
     - Producer index P, 0 to 2S - 1.
   * - 0x0064
     - ``RING_CONSUMER``
     - RW
     - 0
     - Consumer index C, 0 to 2S - 1, written by the host.
   * - 0x0068
     - ``EVENT_BASE_LO``
     - RW
     - 0
     - [31:12] bits 31:12 of the event ring base. Bits 11:0 read 0.
   * - 0x006C
     - ``EVENT_BASE_HI``
     - RW
     - 0
     - [7:0] bits 39:32 of the event ring base.
   * - 0x0070
     - ``EVENT_RECORDS``
     - RW
     - 8
     - [16:0] number of records R of the event ring, a power of two from
       ``EVENT_RECORDS_MIN`` (8) to ``EVENT_RECORDS_MAX`` (65,536).
   * - 0x0074
     - ``EVENT_PRODUCER``
     - RO
     - 0
     - [16:0] event producer index, 0 to 2R - 1.
   * - 0x0078
     - ``EVENT_CONSUMER``
     - RW
     - 0
     - [16:0] event consumer index, 0 to 2R - 1, written by the host.
   * - 0x0080 + 4e
     - ``COUNT[e]``, e = 0 to 16
     - RO
     - 0
     - Counter of event e, wraps at 2^32.
   * - 0x0100 to 0x013C, 0x0180 to 0x018C
     - staging bank
     - RW
     - see below
     - Configuration to commit.
   * - 0x0200 to 0x023C, 0x0280 to 0x028C
     - active bank
     - RO
     - see below
     - Configuration in use, same layout as the staging bank.
   * - 0x0240
     - ``EPOCH``
     - RO
     - 0
     - [7:0] active epoch, [15:8] layout epoch.
   * - 0x0300 + 4f
     - ``SENSORS[f]``
     - RW, S only
     - 0
     - [8:0] sensor count of fiber f, 0 to 256. A write whose [8:0] is
       above 256 is refused with SLVERR.
   * - 0x0400 + 256f + 4z
     - ``THRESHOLD[f][z]``
     - RW
     - none
     - [13:0] trigger threshold of zone z of fiber f, z = 0 to 63, f over
       the fibers of the variant. Other bits are ignored and read 0. See
       "Event triggers".
   * - 0x4000 + 512f + 4w
     - ``BITMAP[f][w]``
     - RW, S only
     - none
     - Reflector marks of fiber f. Bit j marks bin 32w + j of the window,
       w = 0 to ``MAX_BINS`` / 32 - 1.
   * - 0x8000 + 1024f + 4s
     - ``SENSOR[f][s]``
     - RW, S only
     - none
     - Sensor s of fiber f, s = 0 to 255. [8:0] FIRST and [24:16] SECOND,
       reflector indices 0 to 511. Other bits are ignored and read 0.

In D the S table addresses and the thresholds of fibers 2 to 7 (0x0600 to
0x0BFC) are unmapped. The S tables are described in their own section
below.

Writes of the four ring registers other than ``RING_CONSUMER``, and of
``EVENT_BASE_LO``, ``EVENT_BASE_HI`` and ``EVENT_RECORDS``, are refused
with SLVERR while ENABLE is 1 or ``STATUS.DMA_IDLE`` is 0. Writes of values
out of range (``RING_SLOTS`` of 0 or above ``RING_SLOTS_MAX``,
``RING_SLOT_PAGES`` of 0, ``RING_CONSUMER`` of 2S or more, an
``EVENT_RECORDS`` that is not a power of two from 8 to 65,536, an
``EVENT_CONSUMER`` of 2R or more) are refused with SLVERR. A refused write
changes nothing. The range checks of ``RING_SLOT_PAGES`` take the field
[15:0] alone, and those of ``EVENT_RECORDS`` and ``EVENT_CONSUMER`` the field
[16:0], and the bits above are ignored and read 0.

Configuration bank
~~~~~~~~~~~~~~~~~~

The staging bank is written by the host. A commit copies it into the active
bank. Offsets are given within the bank (0x0100 + offset for staging, 0x0200 +
offset for active). The bank holds the words at offsets 0x00 to 0x3C and
0x80 to 0x8C. Offsets 0x40 to 0x7C and 0x90 to 0xFC of the staging bank are
unmapped, and so are those of the active bank apart from ``EPOCH`` at
0x0240.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields and range
   * - 0x00
     - ``CODE``
     - 6
     - [3:0] log2 of the code length, 6 to ``MAX_CODE_LOG2``.
   * - 0x04
     - ``BINS``
     - 64
     - [15:0] bins per fiber, 1 to ``MAX_BINS``.
   * - 0x08
     - ``BIN_OFFSET``
     - 0
     - [15:0] lag of bin 0 in chips after the code start.
   * - 0x0C
     - ``ROUND_TRIP``
     - 64
     - [15:0] fiber round trip in chips, at least ``BIN_OFFSET`` + ``BINS``.
   * - 0x10
     - ``GUARD``
     - 16
     - [7:0] extra chips between launches.
   * - 0x14
     - ``GAUGE``
     - 1
     - [4:0] gauge g in bins, 1 to 16.
   * - 0x18
     - ``FIBERS``
     - D 0x03, S 0x00
     - [7:0] fiber enable, one bit per fiber of the variant.
   * - 0x1C
     - ``FADE``
     - 0
     - [15:0] magnitude below which an output is flagged as faded.
   * - 0x20
     - ``UNWRAP``
     - 0
     - [0] ACCUMULATE (0 emits increments, 1 the accumulated phase),
       [1] HIGHPASS, [7:4] SHIFT K, 1 to 15 when HIGHPASS is set.
   * - 0x24
     - ``MOD_DELAY``
     - 64
     - [15:0] nominal delay from launch to code start at the reference tap,
       in samples.
   * - 0x28
     - ``SEARCH``
     - 0x0402_0810
     - [7:0] search half-width while unlocked, chips. [15:8] half-width while
       locked, chips. The half-width used is at most 63 and at most
       N - 56. [23:16] jump tolerance, samples. [27:24] miss limit,
       consecutive bursts with energy and no peak before timing unlocks.
   * - 0x2C
     - ``BURST_ENERGY``
     - 0x0100
     - [15:0] minimum burst energy.
   * - 0x30
     - ``BURST_PEAK``
     - 0x0100
     - [15:0] minimum correlation peak.
   * - 0x34
     - ``CLIP``
     - 16
     - [9:0] most lane-0 samples at full scale in one burst.
   * - 0x38
     - ``LOOP``
     - 0x2644
     - [3:0] carrier proportional shift, [7:4] carrier integral shift,
       [11:8] timing gain shift, [14:12] timing hysteresis, samples.
   * - 0x3C
     - ``LASER``
     - 0x0404_0080
     - [0] ENABLE of the laser correction. [7:4] BANDWIDTH b, 2 to 14, the
       tracker loop shift s = 8 + b. [19:8] GAIN G, unsigned, 1024 is 1.0.
       [31:20] AUX_MIN, an aux chip whose magnitude is below 16 * AUX_MIN
       is skipped.
   * - 0x80
     - ``LASER_AVERAGE``
     - 6
     - [3:0] SHIFT k, 0 to 15, of the frequency average held for corrected
       pairs (see "Laser correction").
   * - 0x84
     - ``DECIMATE_PAIRS``
     - 1
     - [8:0] M, 1 to 256, grid pairs per output period (see "Output
       decimation").
   * - 0x88
     - ``DECIMATE_BINS``
     - 1
     - [4:0] K, 1, 2, 4, 8 or 16, gauge products summed into one output.
       S takes 1 only.
   * - 0x8C
     - ``EVENT``
     - 0x4000
     - [0] ENABLE of the event triggers. [7:4] ZONE Z, 0 to 15, the zone
       size is 2^Z outputs. [14:8] LIMIT, 1 to 64, most records of one pair
       (see "Event triggers").

The meaning of the loop fields is fixed in the pages of mth_carrier and
mth_timing, and that of ``LASER`` in the page of mth_laser and in "Laser
correction" below.

Commit
~~~~~~

A write of 1 to ``COMMIT.PENDING`` while it reads 0 checks the staging bank.
If a check fails, nothing is applied, ``ERROR`` is set, ``CAUSE`` names the
first failed check and ``PENDING`` stays 0. Otherwise ``ERROR`` is cleared
and ``PENDING`` is set, and ``CAUSE`` keeps the cause of the latest refused
commit. A write of 1 while ``PENDING`` reads 1 has no effect.

.. list-table::
   :header-rows: 1

   * - Cause
     - Check
   * - 1
     - ``CODE`` in range.
   * - 2
     - ``BINS`` in range.
   * - 3
     - ``GAUGE`` in range and, in D, ``BINS`` above ``GAUGE``.
   * - 4
     - ``ROUND_TRIP`` at least ``BIN_OFFSET`` + ``BINS``.
   * - 5
     - 8 * (``ROUND_TRIP`` + N + ``GUARD``) at most ``GRID_PERIOD``.
   * - 6
     - ``FIBERS`` nonzero and within the variant's fibers.
   * - 7
     - ``UNWRAP.SHIFT`` in range when HIGHPASS is set.
   * - 8
     - The frame fits one slot: 32 + 4 * outputs + 4 * T at most
       4096 * ``RING_SLOT_PAGES`` bytes, where T is the number of trailer
       words (1, or 2 when M is above 1). In D the outputs are
       fibers * floor((``BINS`` - ``GAUGE``) / K). In S they are the sum of
       ``SENSORS[f]`` over the fibers that the staging bank enables. The
       check takes the written K as it is, any value from 1 to 31, and
       counts no outputs for K of 0, so that check 14 names a bad K.
   * - 9
     - ``MOD_DELAY`` + 8 * W + ``BURST_LATENCY`` (96) at most
       8 * (``ROUND_TRIP`` + ``GUARD``), where W is the larger of the two
       search half-widths of ``SEARCH``. The reference burst, its search
       and its estimate then end before the next launch.
   * - 10
     - In S, ``GRID_PERIOD`` at least ``WALK_CLOCKS`` (4,224).
   * - 11
     - In S, not ``LASER.ENABLE`` together with fiber 7 in ``FIBERS``,
       because fiber 7's lane is the aux lane.
   * - 12
     - ``LASER.BANDWIDTH`` from 2 to 14.
   * - 13
     - ``DECIMATE_PAIRS`` from 1 to 256.
   * - 14
     - ``DECIMATE_BINS`` one of 1, 2, 4, 8 and 16, and in D ``BINS`` -
       ``GAUGE`` at least K. In S, ``DECIMATE_BINS`` of 1.
   * - 15
     - ``EVENT.LIMIT`` from 1 to 64, whether or not ENABLE is set.

Checks 5 and 10 take ``GRID_PERIOD`` as written, so a ``GRID_PERIOD`` of 0
fails them.

A pending commit is applied at the next pair boundary, or at once while
``STATUS.RUNNING`` is 0. No shot is launched while RUNNING is 0 (ENABLE is 0,
or the block waits for its first origin after ENABLE rises), so a stopped block applies a commit
at once and clears ``PENDING`` as soon as nothing of the previous epoch is in
flight. Applying copies the staging bank into the active bank
and increments the epoch. It also increments the layout epoch when ``BINS``,
``BIN_OFFSET``, ``GAUGE``, ``FIBERS``, ``DECIMATE_PAIRS`` or
``DECIMATE_BINS`` differ from the previous active value, or when
``UNWRAP.ACCUMULATE`` differs while the new ``DECIMATE_PAIRS`` is above 1.
``PENDING`` then reads 1 until the last shot launched under the previous epoch
has left mth_phase (in S, until the sensor walk of its pair has ended), or
until a later shot has left it, and reads 0 from the clock after that, at the earliest
in the clock after the one in which the new bank is first active. If no shot
of the previous epoch is in flight it clears in that clock.

While ``PENDING`` reads 1, a write to the staging bank is refused with SLVERR
and changes nothing. The layout epoch also increments when ENABLE rises, and
by one only when that write meets an apply.

Events
------

Each event increments its counter and sets its ``IRQ_STATUS`` bit.

.. list-table::
   :header-rows: 1

   * - e
     - Event
     - Outcome
   * - 0
     - Frame published.
     - Producer index advanced.
   * - 1
     - Reference fault.
     - ``STATUS.REF_FAULT`` set.
   * - 2
     - PPS check failed.
     - ``STATUS.LOST_LOCK`` set, grid kept.
   * - 3
     - Grid point skipped.
     - No launch.
   * - 4
     - Missing reference burst, which includes every burst whose code start
       lies outside its search window (mth_timing page, "Coarse
       correlator").
     - Pair discarded, loops hold.
   * - 5
     - Clipped reference burst.
     - Pair discarded, loops hold.
   * - 6
     - Timing jump, or a good burst found off its predicted chip while
       timing is locked (mth_timing page, "Loop rules").
     - Pair discarded, timing re-acquires or moves to the start found.
   * - 7
     - A launched while timing unlocked.
     - Pair discarded.
   * - 8
     - B without its A.
     - B discarded.
   * - 9
     - A not followed by its B.
     - A abandoned.
   * - 10
     - Ring full or previous frame awaiting responses at frame start.
     - Frame dropped.
   * - 11
     - DMA FIFO full in mid-frame.
     - Frame dropped, slot not published.
   * - 12
     - Write error response.
     - Frame not published.
   * - 13
     - Laser correction degraded (see "Laser correction").
     - Pair kept, trailer bit DEGRADED set.
   * - 14
     - Event group published (see "Event triggers").
     - ``EVENT_PRODUCER`` advanced.
   * - 15
     - Write error response to an event group.
     - Group not published.
   * - 16
     - Trigger beyond the allowance of its pair, one per trigger.
     - No record, the output stays armed.

Event 13 is not a drop. It is raised at the end of the B window of a pair
whose correction is enabled and degraded, whether or not the pair is
discarded for another cause. A discarded pair is counted exactly once. Where several causes hold, the one
with the lowest event number among 4 to 9 is counted. Every complete pair that
is not discarded and ends its output period (see "Output decimation") yields
exactly one published frame, in pair order, or increments exactly one of the
counters 10 to 12. Other pairs give no frame. With ``DECIMATE_PAIRS`` of 1
every pair ends its period. An A is counted as abandoned
(event 9) when the next shot is not its B, and a B launched after an origin
is never the B of an A launched before it. An A after which ENABLE is
cleared is counted when the next shot is launched, after ENABLE is set again,
and is not counted while no shot follows it.

Frame ring
----------

The ring is S slots of ``RING_SLOT_PAGES`` pages of 4 KB from the ring base,
which is 4 KB aligned. The producer index P and consumer index C run from 0
to 2S - 1 and wrap to 0. Slot P mod S is the next one written. The ring holds
(P - C) mod 2S frames and is full when that is S. When ENABLE rises, P
returns to 0 and the next frame goes to the first slot, so the host writes
``RING_CONSUMER`` to 0 before it sets ENABLE. A frame still in flight when
ENABLE rises completes and is published first, and P returns to 0 after it,
so the host should clear ENABLE and wait for ``STATUS.DMA_IDLE`` before it
sets ENABLE again.

A frame starts when its header arrives from the datapath. It is dropped at its
start, and counted as event 10, when the ring is full or the previous frame
still awaits write responses. Otherwise it is written to slot P mod S. A frame
whose body does not fit the DMA FIFO in time is dropped in mid-frame and
counted as event 11: its remaining bursts are not issued, the bursts already
issued complete, and nothing of it reaches the next frame. When every
response of a frame has returned OKAY, P advances by one (the frame is
published) and event 0 is raised. A frame with any response other than OKAY
is not published and raises event 12. ``o_irq`` can follow from any event.

A host write of C in the same clock as a publication takes effect together
with it.

Frame format
~~~~~~~~~~~~

A frame is a 32-byte header, a body of one 32-bit word per output and one
32-bit trailer word, padded with zero words to a multiple of 256 bytes. The
header's output count does not include the trailer. Beats are 64 bits, little-endian,
the lower word of a beat first.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [31:0]
     - Pair number.
   * - 0
     - [47:32]
     - Body words (outputs).
   * - 0
     - [63:48]
     - Flags: [0] initialization pair, [1] a PPS check failed, [2] a
       reference fault, [3] ACCUMULATE, [4] HIGHPASS, [6] two trailer words
       (``DECIMATE_PAIRS`` above 1). Bits 1 and 2 cover the clocks from the
       pair boundary of the pair up to its B launch. With two trailer words
       bits 0, 1, 2 and 5 are set when they hold for any kept pair of the
       frame's span (see "Output decimation").
   * - 1
     - [31:0]
     - Tick count of the A launch.
   * - 1
     - [63:32]
     - Seconds of the A launch.
   * - 2
     - [31:0]
     - Frequency held for the pair and used to derotate it, NCO increment
       per chip, sign-extended. The estimate after the B burst is in
       ``LOOP_FREQ``.
   * - 2
     - [47:32]
     - Held delay of the pair, samples.
   * - 2
     - [55:48]
     - Epoch.
   * - 2
     - [63:56]
     - Layout epoch.
   * - 3
     - [15:0]
     - Launch phase of A, turns * 2^16.
   * - 3
     - [31:16]
     - Launch phase of B.
   * - 3
     - [47:32]
     - Phasor exp(j(phi_A - phi_B)), real part, Q2.14.
   * - 3
     - [63:48]
     - Imaginary part.

In D the body holds fibers * floor((``BINS`` - ``GAUGE``) / K) words,
output-major: for each output j from 0, one word per enabled fiber in
ascending order. Output j sums the gauge products of bins jK to jK + K - 1
(K of ``DECIMATE_BINS``, so with K of 1 output j is bin j). A body word is:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [23:0]
     - Increment sign-extended from 14 bits, or the 24-bit accumulator.
   * - [24]
     - Fade flag.
   * - [27:25]
     - Three magnitude bits below the leading one.
   * - [31:28]
     - Position of the leading one of the 16-bit magnitude (0 for 0 and 1).

Flag bit [5] of the header is set in S when a fiber of the pair has more
than ``REFLECTOR_MAX`` (512) marks in the window. In D it is 0.

In S the body holds one word per sensor, fibers ascending over the fibers
that the pair's bank enables, sensors 0 to ``SENSORS[f]`` - 1 of each, so
the header's output count is the sum of those ``SENSORS[f]``. A pair with
no sensors gives a frame of its header alone, padded to 256 bytes. A sensor
word has the layout of a D body word. A sensor whose FIRST or SECOND index is
not below the fiber's mark count (see S tables) has the word ``0x0100_0000``
whatever the unwrap mode.

The trailer word follows the last body word (the header, in a frame
without outputs). It belongs to the frame's own pair and is written once
that pair's verdict is known at the end of its B window, so a frame without
outputs waits for it. With ``DECIMATE_PAIRS`` above 1 the trailer is two
words, described in "Output decimation". The single trailer word carries
the laser correction's verdict of the pair:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - ENABLED, ``LASER.ENABLE`` of the pair's bank.
   * - [1]
     - APPLIED, the shot record's APPLIED of the pair: the correction was
       applied to A and B.
   * - [2]
     - DEGRADED, ENABLED and any of: not APPLIED, LOCK_LOST, a skipped aux
       chip in the window of A or B.
   * - [3]
     - LOCK_LOST, the tracker was unlocked in a chip of either window.
   * - [15:4]
     - Skipped aux chips in the window of A, saturating at 4,095.
   * - [27:16]
     - Skipped aux chips in the window of B, saturating at 4,095.
   * - [31:28]
     - 0.

The skip counts and LOCK_LOST are reported whether or not the correction is
enabled. The window of a shot and the skip rule are defined in the page of
mth_laser.

Each burst is 256 bytes: 32 beats, INCR, size 8 bytes, ID 0, all strobes
set, ``AWCACHE`` 0011, ``AWPROT`` 000, ``AWLOCK`` 0, ``AWQOS`` 0. At most
eight bursts are outstanding, frame and event bursts together. A frame
burst's address is raised only once all its data are in the FIFO. One
address is raised at a time and held until it is accepted. The data of a
burst can be presented from the clock in which its address is raised, but
never before, so the data of a later burst never pass an earlier address.
The slave may accept an address before, with or after any or all of the
burst's data beats. Responses must return in address order, which the
single ID gives, and ``BREADY`` is high in every clock after reset.

Output decimation
-----------------

Output decimation cuts the frame rate (temporal, both variants) and the
frame size (spatial, D only). It adds no per-output state. With
``DECIMATE_PAIRS`` and ``DECIMATE_BINS`` both 1 every frame is as in
release 1.2.

Periods
~~~~~~~

Pairs are grouped into output periods of M consecutive grid pairs, M being
``DECIMATE_PAIRS`` of the pair's bank. Pair p (its pair number, counted from
the origin) has the period index p mod M and ends its period when p mod M is
M - 1. The pair that ends a period is its emitting pair. Periods are counted
from the origin, so blocks that take the same origin decimate in step, and
every origin (ENABLE rising, a resync) starts a new count.

A kept pair is a complete pair that is not discarded, one for which mth_pair
forms a frame header. Every kept pair updates the unwrap state, as without
decimation, because the previous phase of an output must follow every pair.
Only a kept emitting pair gives a frame. It is the closing pair of its span,
and the span of its frame is the grid pairs after the previous closing pair
up to the frame's own pair. After reset, and at every origin, the span
starts at pair 0.

Temporal decimation
~~~~~~~~~~~~~~~~~~~

With M above 1 the 24-bit accumulator a of each output works as follows, d
being the increment of the unwrap arithmetic (unit page of mth_unwrap):

.. list-table::
   :header-rows: 1

   * - Mode
     - Pair that does not end its period
     - Emitting pair
   * - Increment (``ACCUMULATE`` 0)
     - a' = (a + d) mod 2^24, no leak.
     - Word [23:0] is (a + d) mod 2^24, and a' = 0.
   * - Accumulate (``ACCUMULATE`` 1)
     - a' as with M of 1, with the leak when ``HIGHPASS`` is set.
     - Word [23:0] is a', as with M of 1.

In increment mode a is therefore the sum of the increments over the span,
the period's boxcar, and ``HIGHPASS`` has no effect. At M of 256 the boxcar
stays within 2^21. The frame counter f of the high-pass dither counts every
kept pair. An initialization pair stores p' = x and a' = 0, and gives the
word [23:0] of 0 when it emits. A frame whose span holds an initialization
pair has flag bit 0 set.

A discarded pair adds nothing, and the next kept pair's increment spans it,
so no phase is lost. When the emitting pair is not kept (a discarded pair, a
B without its A, a skipped grid point), the period gives no frame. Its sums
carry on, and the next closing pair's frame covers both periods. A kept
emitting pair whose frame is dropped (events 10 and 11) or not published
(event 12) still closes its span and clears the boxcar, so that period is
lost and counted once.

Trailer of a decimated frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With M above 1 the frame ends with two trailer words, the second after the
first. The laser verdict of a pair is issued at the end of its B window,
for every B launched after its own A (unit page of mth_laser), whether or
not the pair is kept. The verdicts of a span are those issued after the
verdict of the previous closing pair, up to and including the verdict of the
frame's own pair. Verdicts issued before an origin and after the last
closing pair are counted in the first span after the origin.

The first word has the layout of the single trailer word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - ENABLED of the frame's own pair.
   * - [1]
     - APPLIED of the frame's own pair.
   * - [2]
     - DEGRADED of any verdict of the span.
   * - [3]
     - LOCK_LOST of any verdict of the span.
   * - [15:4]
     - Skipped aux chips in the A windows of the span's verdicts, summed,
       saturating at 4,095.
   * - [27:16]
     - The same for the B windows.
   * - [31:28]
     - 0.

The second word counts the span:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [11:0]
     - PAIRS, the grid pairs of the span (the frame's pair number plus one,
       minus the number of the span's first pair), saturating at 4,095.
   * - [21:12]
     - Verdicts of the span with APPLIED set, saturating at 1,023.
   * - [31:22]
     - Verdicts of the span with DEGRADED set, saturating at 1,023.

Spatial decimation
~~~~~~~~~~~~~~~~~~

In D, output j of a fiber sums the gauge products of bins jK to jK + K - 1
of that fiber, K being ``DECIMATE_BINS``. A fiber gives
floor((``BINS`` - ``GAUGE``) / K) outputs, and the products left over at
the end are dropped. The sum is taken after the X and Y sum z and before the
vectoring CORDIC, with the arithmetic of the mth_phase page. The running
sum w of a group starts as z of its first bin, with exponent E0. Each later
z of the group is added to w at the larger exponent, the operand with the
smaller exponent rounded to it as in the X and Y sum (nothing is rounded
when the exponents are equal, and w counts as X). w has 36 bits, which hold
16 sums of z without overflow. w is then normalized in place of z, and the
phase, magnitude and fade flag are those of the sum. With K of 1, w is z.
The unwrap state, the body words and the fade flag follow the decimated
outputs, whose index counts them in stream order.

The accuracy bound of "Invariants and accuracy" applies to decimated outputs
against the double-precision model of the same sum. A decimated output is
selected when both bins of each of its K products pass, and for the extra
measurement by the modulus of that model's sum. S sensors are distinct, so
S has no spatial decimation.

Error cases
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Emitting pair discarded or skipped, or a B without its A at it.
     - No frame. The sums and the span carry into the next period's frame.
   * - Ring full or previous frame awaiting responses at an emitting pair.
     - Frame dropped and counted (event 10). The boxcar was cleared, so the
       period is lost and counted once.
   * - Commit that changes M, K, or ``ACCUMULATE`` while M is above 1.
     - New layout epoch. The first kept pair under it initializes.
   * - Resync or ENABLE in mid-period.
     - Periods restart with the origin. The boxcar carries into the first
       frame after it, unless ENABLE rising re-initializes.
   * - Reset in mid-period.
     - Everything restarts as after any reset.

Event triggers
--------------

An event trigger tells the host which outputs changed by more than a set
amount, without reading frames. Triggers are evaluated for every kept pair
(see "Output decimation"), whether or not the pair emits a frame, and their
records go to an event ring of their own. With ``EVENT.ENABLE`` at 0 no
record is written and every frame is as in release 1.3.

Statistic and thresholds
~~~~~~~~~~~~~~~~~~~~~~~~

The statistic of an output is ``|d|``, the magnitude of its 14-bit increment d
in the unwrap arithmetic (unit page of mth_unwrap), from 0 to 8,192. It is
the increment of the pair itself, whatever the temporal decimation and the
unwrap mode.

Output j of fiber f is the output's index within its fiber: in D the index
of the decimated output within the fiber's body order (the bin with K of 1),
in S the sensor number. It lies in zone z = min(floor(j / 2^Z), 63), with Z
= ``EVENT.ZONE`` of the pair's bank, and its threshold is T =
``THRESHOLD[f][z]``, 14 bits unsigned. The threshold RAM is not reset, so
the host writes the zones of every enabled fiber before it sets
``EVENT.ENABLE``. A threshold write is accepted at any time and takes effect
for the outputs that read the RAM after it. It is not part of the bank and
changes no layout, so it never initializes a pair. The outputs of the pair
in progress may read the old or the new value (see "Meeting requests").

Hysteresis
~~~~~~~~~~

Every output index has one armed bit, kept with its unwrap state. An
initialization pair sets every armed bit and triggers nothing. Outputs of
other kept pairs follow this table, with F the output's fade flag, A its
armed bit before the pair and E = ``EVENT.ENABLE`` of the pair's bank:

.. list-table::
   :header-rows: 1

   * - F
     - A
     - Condition
     - Outcome
   * - 1
     - any
     - 
     - Disarmed, no trigger.
   * - 0
     - 1
     - E is 1 and ``|d|`` >= T.
     - A trigger.
   * - 0
     - 1
     - Otherwise.
     - Stays armed.
   * - 0
     - 0
     - 2 ``|d|`` < T.
     - Re-armed, no trigger.
   * - 0
     - 0
     - 2 ``|d|`` >= T.
     - Stays disarmed.

So a faded output disarms without a record, and the first increment after a
fade, which starts from a faded phase, cannot trigger. The armed bit follows
the table whether or not E is set, so enabling the triggers at a pair
boundary starts from the fades of the pairs before. An S sensor with the
invalid word has no state and never triggers.

Admission
~~~~~~~~~

At the first output of a kept pair the block takes the pair's allowance L:

- 0 when ``EVENT.ENABLE`` of the pair's bank is 0;
- 0 while an earlier group is held, from the first record of that group up
  to its last write response;
- otherwise the smaller of ``EVENT.LIMIT`` and the room of the event ring,
  R - ((P - C) mod 2R), with R, P and C those of the event ring.

The triggers of the pair are taken in output order (body order in D, walk
order in S). The first L of them each make a record and disarm their
output. Every later trigger is counted as event 16 and leaves its output
armed, so a later pair reports it when it still holds. The records admitted
always fit the ring, because its room can only grow until they are written,
so nothing is dropped after admission.

Records
~~~~~~~

A record is one 64-bit beat:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [30:0]
     - Pair number of the pair, its low 31 bits.
   * - [31]
     - MORE, set in the last record of a group when a trigger of the same
       pair was counted as event 16. 0 in the other records.
   * - [45:32]
     - Increment d, 14-bit two's complement.
   * - [48:46]
     - Fiber f.
   * - [63:49]
     - Output j within the fiber.

The records of one pair form its group, in output order. A pair without an
admitted trigger has no group, and its counted triggers appear only in
``COUNT[16]``.

Event ring
~~~~~~~~~~

The event ring is R records of 8 bytes from the event ring base, which is
4 KB aligned. The producer index P and the consumer index C count records
from 0 to 2R - 1 and wrap to 0. Record index i is written at base + 8 (i mod
R). The ring holds (P - C) mod 2R records. When ENABLE rises, P returns to
0 and the next record goes to the base, so the host writes
``EVENT_CONSUMER`` to 0 before it sets ENABLE. A group still in flight when
ENABLE rises completes and is published first, and P returns to 0 after
it.

A group of n records is written, once the pair's last output has been
evaluated, to the indexes P to P + n - 1. It is written in bursts, each of
the records of one aligned block of 8 indexes (64 bytes), so a burst has 1
to 8 beats and never crosses a 4 KB boundary or the end of the ring. The
bursts of a group are issued in index order. Event bursts are INCR, size 8
bytes, ID 0, with all strobes set and the other AW fields of frame bursts.
A group is written only when no earlier group awaits responses, which the
allowance rule above guarantees. When every response of the group has
returned OKAY, P advances by n (the group is published) and event 14 is
raised. A group with any response other than OKAY is not published and
raises event 15 once. Its records may be in memory beyond P, and the next
group is written to the same indexes.

Event bursts and frame bursts share the write channels and the eight
outstanding bursts. The kinds are interleaved at burst boundaries, each
kind in its own order, and the data of every burst follow the address
order. A full DMA FIFO, a frame dropped in mid-frame or a ring without a
free slot does not delay or change the records, and a held group does not
delay frames.

Error cases
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - More triggers in a pair than its allowance.
     - The rest are counted (event 16) and stay armed. The last record has
       MORE set.
   * - Event ring full, or an earlier group still held, at the first output
       of a pair.
     - Allowance 0. Every trigger of the pair is counted and stays armed.
   * - Error response to an event burst.
     - The group is not published (event 15) and the next group reuses its
       indexes. Pairs that took allowance 0 while it was held report their
       triggers later.
   * - Fade at an armed output.
     - Disarmed without a record. It re-arms on a clear pair with 2 ``|d|`` < T.
   * - Commit of ``EVENT`` alone.
     - Takes effect at the next pair boundary. No new layout epoch.
   * - Reset in mid-group.
     - Everything restarts as after any reset. The records in memory beyond
       P are not published.

S tables
--------

Variant S has eight single-lane fibers, lane k + 1 carrying fiber k. Each
fiber has a reflector bitmap, a sensor table and a sensor count
(``SENSORS[f]``). The bitmap and the sensor table are RAM and are not
reset, so the host writes every bitmap word of a fiber's window and every
sensor entry below its count before it enables the fiber. ``SENSORS[f]``
resets to 0.

Reflector r of a fiber is its r-th marked bin of the window, counted from
0 at bin 0 of the window. Marks beyond the window are ignored, in the
window's last word too. The
A shot of a pair counts the marks of each enabled fiber up to
``REFLECTOR_MAX`` (512). Marks past the 512th are ignored and set flag bit 5
of the frame. That count M(f) is the mark count of the pair. A sensor with
FIRST < M(f) and SECOND < M(f) gives the phase of
conj(x(FIRST)) * x(SECOND), where x(r) is the sum of A and rotated B at
reflector r. Any two reflectors may form a sensor, in either order, a
reflector may serve any number of sensors, and FIRST may equal SECOND. A
sensor with an index not below M(f) gives the invalid word of the frame
format, and never reads the sum of another fiber or of another pair.

The sensor outputs of a pair are formed after the B shot's bin window ends
(the walk), fibers ascending and sensors in table order, at one sensor
every two clocks at most. The walk of a pair ends within ``WALK_CLOCKS``
(4,224) clocks of the end of its B window, which is why a commit in S
refuses a ``GRID_PERIOD`` below ``WALK_CLOCKS`` (check 10).

A write to ``BITMAP[f]``, ``SENSOR[f]`` or ``SENSORS[f]`` is refused with
SLVERR, and changes nothing, when fiber f is enabled in the active bank, or
when ``COMMIT.PENDING`` reads 1 and fiber f is enabled in the staging bank
or in the bank that was active when the commit was written. The last
condition matters after the new bank is applied: the walk of the old epoch
can still read the tables of a fiber that the new bank disables. So a host changes the tables of a fiber in three steps: commit a bank that
disables the fiber and wait until ``PENDING`` reads 0, write the tables, and
commit a bank that enables it again. Both commits change ``FIBERS`` and so
the layout epoch, and the first pair after the second one is an
initialization pair. Reads of the tables are always accepted. A read
returns what the latest accepted write left, and undefined data for a word
never written since reset.

Laser correction
----------------

The local oscillator and the probe come from one laser, so every sensing
sample carries the laser phase at its receive time, which the reference tap
does not see. The block can remove it with an auxiliary interferometer on
the aux lane (``i_lane[5]`` in D, ``i_lane[8]`` in S). mth_laser tracks the
aux beat and sums the laser phase change of every chip from the code start
of each shot, and mth_derot adds that sum to the NCO angle of every sensing
lane of the same chip. With ``LASER.ENABLE`` at 0 every body word and header
field is the same as without the unit, and only the trailer word reports on
the aux lane.

The aux lane must carry the beat of the laser against itself delayed by
tau_a, with a frequency shift of fs/4 (120 MHz) plus a small offset in the
undelayed arm. The aux lane has an mth_ddc of its own with an fs/4 mixer,
whose chip gain is that of the sensing lanes, so ``AUX_MIN`` keeps its
scale:

.. list-table::
   :header-rows: 1

   * - Item
     - Assumption
   * - Beat
     - cos(2 pi t fs / 4 + phi_L(t) - phi_L(t - tau_a) + theta(t) + omega_a t)
       at the converter, with phi_L the laser phase of the sensing lanes.
   * - Beat offset omega_a
     - Within +-100 kHz.
   * - Delay tau_a
     - One chip (8 samples), within about +-10 %. ``LASER.GAIN`` is set to
       1024 * 8 samples / tau_a. The targets below hold at one chip.
   * - Bias theta
     - Drifts slowly against the loop bandwidth.
   * - Level
     - Aux chips above 16 * ``AUX_MIN`` and no sample at full scale. The
       targets assume 60 dB of chip power over noise variance per chip at the
       aux mth_ddc output.
   * - Converter offset
     - Within +-2,047 LSB. The aux mth_ddc removes it ahead of its mixer with a
       time constant of 16,384 samples (34 us).

In S the aux lane is fiber 7's lane. Its aux mth_ddc sits beside fiber 7's
own fs/6 mth_ddc, so fiber 7 works as before while the correction is
disabled, but it cannot be enabled with the correction (commit check 11),
and a corrected S block serves at most seven fibers and 1,792 sensors. The
aux chips come from an mth_ddc that is realigned at every launch like the
sensing lanes, with the same launch and held delay, so aux chip m and
sensing chip m cover the same samples.

The tracker starts from reset at the first launch. A frequency aid averages
the phase step of 16,384 consecutive aux chips, a wide loop then runs for
2^(s+1) chips, and the narrow loop follows. ``LASER_STATUS.LOCKED`` is set
only after the narrow loop has run for a dwell of three of its time
constants (3 * 2^(s+1) chips) with its residual below the lock limit
throughout, about 2^(s+3) + 16,400 chips after the first launch (9.0 ms at
s = 16, 560 ms at s = 22). A pair is corrected only when the tracker was
locked at its A launch, and A and B of a pair are always corrected alike.

A change of the active ``LASER.BANDWIDTH``, and a commit that sets
``LASER.ENABLE`` in the active bank, clear ``LASER_STATUS.LOCKED`` and
restart the dwell at the new setting. The A launched under such a change is
not corrected either, although the tracker may not have seen the change by
then. An A has a change of ``LASER`` unless its ``LASER.BANDWIDTH`` equals
that of the previous launch since reset and its ``LASER.ENABLE`` is 0 or
that of the previous launch was 1. Before the first launch after reset the
previous values count as ``LASER.ENABLE`` 0.

Frequency average
~~~~~~~~~~~~~~~~~

The frequency that the reference tap measures in a burst follows the laser
frequency noise, which the correction removes from the sensing chips. A
corrected pair is therefore derotated by a first-order average of the burst
frequencies, and an uncorrected pair by the latest estimate as before. The
average A is a signed value of 24 + 15 bits in turns per chip * 2^39, and n
counts its updates, saturating at 65,535. Both are 0 after reset and change
only in the clock in which the burst frequency f of a burst that updates the
loops (neither missing, clipped nor jumped, and aligned) is taken as the
held estimate, and n also at a restart (below). With k = ``LASER_AVERAGE.SHIFT`` of that burst's bank:

.. code-block:: text

   n = min(n + 1, 65535)
   s = min(k, floor(log2 n))
   A = A + rsym(f * 2^15 - A, s)
   held average = rsym(A, 15)

where rsym(v, s) is v / 2^s rounded to the nearest integer with ties away
from zero (v itself for s = 0), and the difference is formed exactly. The
first update sets A = f * 2^15, and up to n = 2^k the average is close to
the mean of all bursts so far.

A launch whose ``LASER_AVERAGE.SHIFT`` differs from that of the previous
launch since reset (0 before the first) restarts the count. In its launch
clock n becomes min(n, 2^min(k_old, k_new)), taken after the update of a
burst in the same clock, which keeps its own k. A is kept, and a count
already below the limit is not raised. A raised k is therefore settled
again after 2^k_new - min(n, 2^k_old) further updates, and a lowered k as
soon as n reaches 2^k_new.

The average is *settled* while n >= 2^k, with k of the active bank, and k
is not above the ``LASER_AVERAGE.SHIFT`` of the latest launch before the
current clock. ``LASER_STATUS.SETTLED`` shows it. The second term covers the
clocks from a commit that raises k to the launch that restarts n. A pair is
corrected (APPLIED) only when ``LASER.ENABLE`` is set, the tracker is
locked, the average is settled and the A has no change of ``LASER``, all in
the clock before the launch clock of its A. The recommended k and the error
that the average leaves are given under "Targets" below.

Loop bandwidth
~~~~~~~~~~~~~~

The tracker cannot tell laser frequency noise below its bandwidth from a
drift of theta, so that part of the laser is left in every bin whose round
trip is longer than about 1 / (2 Bn). The narrow loop's noise bandwidth is
Bn = 2.25e7 * 2^-s Hz with s = 8 + ``LASER.BANDWIDTH``. With the aux beat
at fs/4, the S sensors keep the 20 dB of "Targets" over every span when Bn
is at most 0.0025 / round trip, so s must be at least
log2(150 * ``ROUND_TRIP``):

.. list-table::
   :header-rows: 1

   * - ``ROUND_TRIP`` up to, chips
     - ``LASER.BANDWIDTH``
     - Bn
   * - 436
     - 8
     - 343 Hz
   * - 873
     - 9
     - 172 Hz
   * - 1,747
     - 10
     - 86 Hz
   * - 3,495
     - 11
     - 43 Hz
   * - 6,990
     - 12
     - 21 Hz
   * - 13,981
     - 13
     - 11 Hz
   * - 27,962
     - 14
     - 5.4 Hz

The rule was derived from the double-precision model over round trips of
260 to 4,020 chips (Architecture, "Laser phase-noise cancellation: model
study"), where every setting at or above it held 20 dB. It cannot be met
beyond 27,962 chips, so D at its full range of 32,768 chips is one step
short with ``LASER.BANDWIDTH`` 14. In S the rule is met at every round trip.

The rule is not checked at commit. A wider loop acquires faster and corrects
less at long range. The narrow loop's time constant is 2^(s+1) chips, and
the dwell before ``LASER_STATUS.LOCKED`` lets it settle for three of them,
so that its start transient has fallen below e^-3 of its size when the
first pair is corrected.

Error cases
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Aux chip below 16 * ``AUX_MIN``, or a sample of its window at full
       scale.
     - The chip adds nothing to the sum and the loop coasts on its
       frequency. It is counted in the trailer, and the pair is DEGRADED
       when the correction is enabled.
   * - Tracker unlocked at the A launch (after reset, a loss of lock or a
       change of ``LASER``, until the dwell ends), or a change of ``LASER``
       at the A itself.
     - Both shots uncorrected, as with the correction disabled. DEGRADED,
       event 13.
   * - Frequency average not settled at the A launch (fewer than 2^k
       updates since reset, or n not yet back at 2^k after a launch that
       raised k).
     - Both shots uncorrected and derotated by the latest estimate, as
       with the correction disabled. DEGRADED, event 13.
   * - Lock lost during a pair.
     - Corrected as decided at the A launch. LOCK_LOST, DEGRADED, event 13.
   * - Mean residual of 1/16 turn or more over 1,024 chips in the narrow
       stage.
     - The tracker reads unlocked and restarts its dwell.
   * - Mean residual of 1/8 turn or more over 1,024 chips (an aux lane
       without light, more than half the chips skipped, or a beat the loop
       cannot follow).
     - The tracker restarts from the frequency aid and reads unlocked.
   * - B without its A.
     - No correction and no verdict. The B holds the loop values of its
       own launch clock. The pair is discarded as event 8.
   * - ``LASER.ENABLE`` in S with fiber 7 enabled.
     - Commit refused, cause 11.
   * - ``LASER.BANDWIDTH`` outside 2 to 14.
     - Commit refused, cause 12.
   * - A commit that changes ``LASER``.
     - Takes effect at the next pair boundary like every bank field. The
       tracker keeps running. A change of BANDWIDTH or a set ENABLE clears
       the lock and restarts the dwell, and the next A launched is not
       corrected.
   * - A commit that changes ``LASER_AVERAGE.SHIFT``.
     - The average is kept and its count restarts at the next launch. A
       raised k leaves the average unsettled until n reaches 2^k again.

Targets
~~~~~~~

The correction cannot remove the laser's wander within the code's own
launch window (the transmit-time part). On continuous scatter that wander
breaks the A and B complementarity and leaves a floor. On reflectors spaced
more than N chips apart it cancels in the products. The figures below come
from the double-precision model of the chain with the correction (the
architecture's "Laser phase-noise cancellation: model study"), at 64-chip
codes, tau_a of one chip, 60 dB aux SNR per chip, a 5 kHz Lorentzian
linewidth and the bandwidth rule above. The reflector rows use the aux beat
at fs/4 with a settled tracker. The Rayleigh rows are figures of the aux
beat at fs/6 and were not run again at fs/4. Laser-induced phase noise is
the difference between runs with and without laser noise on the same
scatterers. The block must come within 1 dB of the double-precision model
driven by the block's own control values (held delay, held frequency,
launch phases and APPLIED of every pair), measured over the corrected pairs
after the frequency average has settled.

.. list-table::
   :header-rows: 1

   * - Scene
     - Target
     - Double-precision model
   * - Reflectors more than N chips apart, D gauge-16 products.
     - At least 20 dB lower with the correction.
     - 8.7 to 13.0 dB, depending on the pairs sampled, and within 0.3 dB
       of an ideal aux lane. The two reflectors of a gauge-16 product lie
       16 chips apart, inside the code, so the transmit-time wander stays.
   * - Reflectors more than N chips apart, S sensor products.
     - At least 20 dB lower with the correction.
     - 26.6 dB over 80 chips, 22.9 dB over 160 to 560 chips (660 bins,
       ``LASER.BANDWIDTH`` 9). With the aux beat at fs/6 the same scene
       gave 19.0 and 18.2 dB.
   * - Rayleigh scatter, D gauge 16, 400 bins.
     - The bit-true chain within 1 dB of the model's reduction.
     - 6.2 dB (305 to 149 mrad rms). Transmit-time floor 136 mrad
       (ideal aux), integrated sidelobes of an isolated reflector -23.1 dB.
   * - Rayleigh scatter, D gauge 16, 32,768 bins.
     - Stated.
     - 11.1 dB (1,122 to 313 mrad rms). Floor 128 mrad (ideal aux). The
       correction's own noise at 60 dB per chip is 132 mrad, 40 mrad at 70
       dB and 13 mrad at 80 dB.

The frequency average adds its own error to every corrected pair. The
burst frequency at a 64-sample tap is 12.8 kHz rms off at 5 kHz with 64-chip
codes (4.2, 1.5 and 0.5 kHz at 128, 256 and 512 chips), independent from
burst to burst, and the average leaves about that error times
sqrt(2^-k / 2). A frequency error e turns a product over 160 chips by
16.8 urad per Hz. For 64-chip codes k = 13 keeps the average below a third
of the corrected residual over 160 chips (100 Hz, 1.7 mrad against about
7 mrad) in S at 20 kHz and in D at 1.8 kHz, and settles after 2^13 bursts,
0.41 s in S at 20 kHz and 4.6 s in D at 1.8 kHz. Longer codes need k of 9,
6 and 4 at 128, 256 and 512 chips. The reset value of 6 triples the
corrected residual over 160 chips at 64 chips.

Without the correction the strain bound of "Invariants and accuracy" is
first exceeded at a linewidth of about 45 Hz in D and about 100 Hz in S
(rms over 16 runs of the strain scene). With the correction the bound must
hold at those linewidths as the rms over the runs of seeds 1 to 16 of the
strain scene. Each seed is run with the correction and again with the same
commit at ``LASER.ENABLE`` 0, and both runs of a seed are measured over the
same pairs against the same reference pair. The model holds the bound up to
about 65 Hz in D and 550 Hz in S.

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Commit write in the clock of a pair boundary.
     - Applied at the next boundary. A commit is applied only if
       ``PENDING`` was already 1 in the boundary clock.
   * - Staging write while ``PENDING`` reads 1.
     - SLVERR, no change.
   * - Counter read in the clock of its increment.
     - Returns the value before the increment.
   * - ``IRQ_STATUS`` write 1 in the clock of the same event.
     - The bit stays set.
   * - ``RING_CONSUMER`` write in the clock of a publication.
     - Both take effect.
   * - AXI4-Lite read and write in the same clock.
     - The write is handled first, the read sees its result.
   * - ``TIME_TICKS`` read in the clock of a wrap.
     - Returns the ticks and latches the seconds of one and the same clock.
   * - Host and datapath on an S table RAM.
     - The datapath has priority. The host access waits for a free clock.
   * - S table write to a fiber enabled in the active bank, or, while
       ``PENDING`` reads 1, in the staging bank or the bank active at the
       commit write.
     - SLVERR, no change.
   * - ``BITMAP`` or ``SENSORS`` write in the clock in which a commit
       completes.
     - Judged against the banks as they are before that clock's change.
   * - Event 13 in the clock of another event of the same pair.
     - Both are counted.
   * - ``THRESHOLD`` write while the outputs of a pair are evaluated.
     - The outputs of that pair read the old or the new value, and which
       outputs read which is free. The write is accepted at once and
       changes no layout, so no pair is initialized by it.
   * - Host and datapath on the threshold RAM.
     - The datapath has priority. The host access waits for a free clock.
   * - ``EVENT_CONSUMER`` write in the clock of a group publication.
     - Both take effect.
   * - Last response of an event group, or an ``EVENT_CONSUMER`` write,
       within 8 clocks of the first output of the next pair.
     - The allowance of that pair may count the group as held or not, and
       the consumer write as made or not. Which is free.
   * - Frame burst and event burst ready in the same clock.
     - Either is issued first. Each kind keeps its own order.

Invariants and accuracy
-----------------------

These figures are measured at the ports with the testbench's optics model.

.. list-table::
   :header-rows: 1

   * - Property
     - Conditions
     - Bound
   * - An isolated reflector gives exactly one nonzero bin per lane after A
       plus B (in S, one nonzero reflector sum per fiber over its marked
       bins).
     - No noise, IF exactly fs/6, modulator delay and reflector lag whole
       numbers of chips, equal launch phases of A and B, converter samples
       quantized with rounding symmetric about zero and no clipping.
     - Exactly one nonzero bin, at the reflector's lag.
   * - The same with the laser correction on.
     - As above, with any ``GRID_PERIOD`` modulo 8, the aux lane carrying
       a beat without noise or laser phase noise at an offset within
       +-100 kHz, and the tracker locked at the A launch. The tracker's
       residual then holds only the rounding of the aux phase, whose sum
       turns the chips by a fraction of a milliradian.
     - The bins other than the reflector's hold together less than 1e-5 of
       its power.
   * - Datapath phase error against a double-precision model of the same
       chain, driven with the held delay, held frequency and phasor that the
       frame header reports.
     - Outputs whose bins are all above one tenth of the shot's mean
       amplitude, taken as the mean amplitude of that fiber's bins in the
       frame. The amplitude of a bin is the magnitude of the
       double-precision pair sum, X and Y polarizations added in power. An
       output of K gauge products is kept only when both bins of each of
       its products pass.
     - Under 2 mrad rms.
   * - In S, datapath phase error against the double-precision model.
     - Valid sensors whose two reflector sums both have an amplitude above
       one tenth of the mean amplitude of the M(f) reflector sums of that
       fiber in the frame.
     - Under 2 mrad rms.
   * - Unwrapped phase tracks an injected sinusoidal strain.
     - Rayleigh scatterers at whole-chip lags, gauge 4, accumulated output,
       strain slope up to 4,000 rad/s, 40 dB reference SNR, outputs above
       one tenth of the frame's mean magnitude.
     - Under 20 mrad rms.

The amplitudes that select the outputs are taken from the double-precision
model, because that model is the reference of the measurement. The selected
outputs then do not depend on the design under test, and a wrong value in
the design can neither remove an output from the measurement nor add one.

The selection by bin amplitudes keeps outputs whose gauge products nearly
cancel, either the X and Y products of one output or the K products of a
decimated output. The phase error of such an output is the bin error divided
by the ratio of its magnitude to the sum of the magnitudes of its products
(Architecture, "Error budget"). The bin error is set by the 10-bit mantissas
of the pair store, which the D state budget fixes.

The testbenches also report the phase error over the outputs whose magnitude
is above one tenth of the mean magnitude of that fiber's outputs in the frame.
The magnitude of a D output is the modulus of the double-precision sum of its
gauge products, and that of an S sensor the modulus of conj(x(FIRST)) *
x(SECOND). This is an extra measurement and has no bound. It keeps fewer of
the outputs whose products nearly cancel, because their magnitude is small.

Scatterers between chip boundaries pass part of the fs/3 image of the
converter lane, which the strain bound above does not cover. The unit page of
mth_ddc gives the figures.

Reference SNR
-------------

The reference SNR is measured per converter sample at the converter input:
the power of the reference beat in ``i_lane[0]`` before quantization, over
the variance of the additive noise in the same samples across the whole band
of fs/2.
