mth_regs
========

mth_regs is the AXI4-Lite slave of the block. It holds the registers, the
staging and active configuration banks, the commit checks, the event counters
and the interrupt. The register map and its rules are those of the Registers,
Configuration bank, Commit, Events, Meeting requests and Reset sections of the
interface specification. Software sees the block through ``rtl/mth_regs.h``,
which gives every offset, field, reset value, commit cause and event index of
that map.

mth_regs decodes the addresses, holds the registers outside the banks and
forms the read data. The rest sits in submodules, and the register map, the
bank words and the functions that read and write a bank are in the package
``mth_regs_pkg``.

.. list-table::
   :header-rows: 1

   * - Submodule
     - Contents
   * - mth_regs_host
     - Holding registers of the host channels, the write and read handshakes
       and the responses.
   * - mth_regs_bank
     - Staging and active banks, commit, apply and drain. It holds
       mth_regs_check.
   * - mth_regs_check
     - Commit checks.
   * - mth_regs_irq
     - Event counters, ``IRQ_STATUS``, ``IRQ_ENABLE`` and the interrupt.
   * - mth_regs_tables
     - S table RAMs, built in S only.
   * - mth_regs_thresholds
     - Threshold RAM of the event triggers.

Host channels
-------------

AW, W and AR each have a one-entry holding register, and each ready is high
while its entry is empty, so address and data are accepted independently and
in any order. Write strobes, protection bits and address bits [1:0] are
ignored.

A write is handled in the first clock in which its address and data are both
held and no write response is waiting. ``o_csr_bvalid`` rises in the next
clock and holds, with its response, until ``i_csr_bready``. A read is handled
in the first clock in which its address is held, no read data are waiting and
no write is handled. ``o_csr_rvalid`` rises in the next clock. A write and a
read accepted in the same clock are therefore handled in consecutive clocks,
write first. With no back-pressure a transfer takes two clocks from its
handshake to its response, and the slave handles at most one write every two
clocks. Reads never return an error.

A read of ``BITMAP``, ``SENSOR`` or ``THRESHOLD`` goes through a RAM, so
``o_csr_rvalid`` rises three clocks after the read is handled instead of one.
No other read and no write is handled in the two clocks between, so the read
returns the RAM as it was in the clock it was handled. An access to a RAM is
handled only in a clock that the datapath leaves free (see S tables and
Thresholds).

Every ready and valid is forced low while ``i_rst_n`` is low. They come from
registers that leave reset one clock after ``i_rst_n`` returns high, so a
handshake is first possible in the clock after that.

Register outputs
----------------

A register written in clock W shows its new value on the unit's outputs from
clock W + 1. ``o_resync`` is a one-clock pulse in W + 1 when ``CONTROL`` is
written with ENABLE and RESYNC both 1. ``o_seconds_set`` is a one-clock pulse
in W + 1 for every accepted ``TIME_SECONDS_SET`` write. ``o_irq`` is
registered from the next values of ``IRQ_STATUS`` and ``IRQ_ENABLE``, so it is
high exactly in the clocks in which an enabled status bit is set. The ring
indices are ``$clog2(RING_SLOTS_MAX)`` + 1 bits wide, enough for 2S - 1 at
the largest S.

``VERSION`` is built from ``RELEASE_MAJOR`` and ``RELEASE_MINOR`` of
``mth_pkg`` and reads 0x00000105. ``LASER_STATUS`` and ``LASER_FREQ`` are
not stored in the unit. A read returns ``i_laser_status``
(``laser_status_t``) as it is in the clock in which the read is handled, so
LOCKED, STAGE, SETTLED, the magnitude and the frequency of one read all come
from the same clock. SETTLED ([3]) is the ``settled`` member, which
mth_timebase drives. There are
``EV_COUNT`` (17) events, each with its counter and its ``IRQ_STATUS`` and
``IRQ_ENABLE`` bit, and the counters lie at 0x0080 to 0x00C0. Events 13 to
16 arrive on ``i_events`` like the others.

The ``LASER`` bank word is packed into ``cfg_t`` as follows. Bits [3:1] are
not stored and read 0.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - ``cfg_t`` member
     - Reset
   * - [0]
     - ENABLE
     - ``laser_enable``
     - 0
   * - [7:4]
     - BANDWIDTH
     - ``laser_bandwidth``
     - 8
   * - [19:8]
     - GAIN
     - ``laser_gain``
     - 1024
   * - [31:20]
     - AUX_MIN
     - ``aux_min``
     - 64

The first three bank words from offset 0x80 hold one field each, stored as
written. The bits above the field are not stored and read 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Word
     - Bits
     - ``cfg_t`` member
     - Reset
   * - 0x80
     - ``LASER_AVERAGE``
     - [3:0]
     - ``laser_average``
     - 6
   * - 0x84
     - ``DECIMATE_PAIRS``
     - [8:0]
     - ``decimate_pairs``
     - 1
   * - 0x88
     - ``DECIMATE_BINS``
     - [4:0]
     - ``decimate_bins``
     - 1

The ``EVENT`` word at offset 0x8C holds three fields. Bits [3:1] and [31:15]
are not stored and read 0, so the word resets to 0x4000.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - ``cfg_t`` member
     - Reset
   * - [0]
     - ENABLE
     - ``event_enable``
     - 0
   * - [7:4]
     - ZONE
     - ``event_zone``
     - 0
   * - [14:8]
     - LIMIT
     - ``event_limit``
     - 64

No commit check reads ``LASER_AVERAGE``, so every shift from 0 to 15 is
accepted. ``DECIMATE_PAIRS``, ``DECIMATE_BINS`` and ``EVENT.LIMIT`` take any
value in a write and are range-checked at the commit (checks 13, 14 and 15).
``EVENT`` is not a layout field, so a commit that changes only ``EVENT``
keeps the layout epoch.

The sixteen bank words at offsets 0x00 to 0x3C are decoded as one range and
the four at offsets 0x80 to 0x8C (0x0180 to 0x018C and 0x0280 to 0x028C) as
a second one. The other offsets of the two 256-byte bank spaces, 0x40 to 0x7C
and 0x90 to 0xFC, are unmapped: they read 0, and a write to one is ignored
with OKAY even while ``PENDING`` reads 1, because only the bank words are
guarded. ``EPOCH`` at 0x0240 lies in the active space but is a register of
its own.

.. list-table::
   :header-rows: 1

   * - Request in clock C
     - Outcome
   * - Read of ``COUNT[e]`` with event e in C
     - Returns the count before C.
   * - ``IRQ_STATUS`` write with event e in C
     - Bit e is set in C + 1.
   * - Read of ``TIME_TICKS``
     - Returns the ticks of ``i_time`` in C, and ``TIME_SECONDS`` then reads
       the seconds of C.
   * - Staging write with ``PENDING`` 1 in C
     - SLVERR, nothing changes.

Event ring registers
--------------------

The event ring registers drive mth_dma directly. ``o_event_base`` is
``EVENT_BASE_HI`` and ``EVENT_BASE_LO`` with 12 zero bits below, and
``o_event_records`` and ``o_event_consumer`` are the 17-bit registers.
``EVENT_PRODUCER`` is not stored and returns ``i_event_producer`` as it is in
the clock in which the read is handled.

.. list-table::
   :header-rows: 1

   * - Register
     - Stored
     - Reset
     - Refused with SLVERR
   * - ``EVENT_BASE_LO``
     - [31:12]
     - 0
     - ENABLE is 1 or ``i_dma_idle`` is 0
   * - ``EVENT_BASE_HI``
     - [7:0]
     - 0
     - ENABLE is 1 or ``i_dma_idle`` is 0
   * - ``EVENT_RECORDS``
     - [16:0]
     - 8
     - ENABLE is 1, ``i_dma_idle`` is 0, or [16:0] is not one of 8, 16,
       ..., 65,536
   * - ``EVENT_CONSUMER``
     - [16:0]
     - 0
     - [16:0] is 2R or more, R being ``EVENT_RECORDS`` before the write

Unlike the frame ring registers, the range rules of the event ring take the
stored field alone, and the bits above it are ignored.

S tables
--------

The bitmap and the sensor table are single-port RAMs behind ``mth_ram_sp``,
without reset. Each serves two requesters, the datapath and the host.

.. list-table::
   :header-rows: 1

   * - Table
     - Words
     - Content
     - At ``MAX_BINS`` = 4096
   * - Bitmap
     - 8 x ``MAX_BINS`` / 32, address {fiber, word}
     - 32 marks
     - 1,024 x 32, four 256x32 macros
   * - Sensor table
     - 2,048, address {fiber, sensor}
     - ``sensor_t`` (FIRST, SECOND), 18 bits
     - 2,048 x 18, eight 256x32 macros

The wrapper picks the macros with the fewest bits, and eight 256x32 macros
take less area than one 2048x39 macro. A build with fewer than 4,096 bits in
a table keeps it in flops.

A datapath request (``i_bitmap_read`` or ``i_sensor_read``) is registered and
reaches the RAM in the next clock, and its word is on ``o_bitmap_data`` or
``o_sensor_data`` exactly ``TABLE_READ_LATENCY`` (3) clocks after the request.
Every request is served. A host access to a table RAM waits while the
datapath's registered request holds that RAM, and is handled in the first
clock it leaves free, so a request in clock t blocks the host in t + 1 only.
A datapath read in clock t returns every host write handled up to clock t.

A write to ``BITMAP[f]``, ``SENSOR[f]`` or ``SENSORS[f]`` is refused with
SLVERR when bit f of ``FIBERS`` is set in the active bank, or when
``PENDING`` is 1 and bit f is set in the staging bank or in the bank that
was active when the commit was accepted. That last mask is kept in eight
flops at the commit write, because the walk of the replaced bank can still
read the tables after the new bank is applied. The guard reads the
registered banks and ``PENDING`` of the clock in which the write is handled,
so a write in the clock of an apply, or in the clock in which ``PENDING``
clears, is judged against the banks before that clock's change. A
``SENSORS`` write whose [8:0] is above 256 is refused too. A
refused table write does not reach the RAM. ``o_sensor_count`` carries the
nine-bit ``SENSORS`` registers, which reset to 0. ``FIBERS`` resets to 0x00
in both banks in S and to 0x03 in D. In D the table addresses and
``SENSORS`` are unmapped, no table RAM is built and the datapath ports read 0.

Thresholds
----------

The thresholds sit in one single-port RAM behind ``mth_ram_sp`` in
``mth_regs_thresholds``, without reset. The RAM holds 64 words of 14 bits
for every fiber of the variant, at address {fiber, zone}.

.. list-table::
   :header-rows: 1

   * - Variant
     - Words
     - Host addresses
     - Storage
   * - D
     - 128
     - 0x0400 to 0x05FC
     - flops (1,792 bits)
   * - S
     - 512
     - 0x0400 to 0x0BFC
     - two 256x32 macros

In D, 0x0600 to 0x0BFC are unmapped. A host write stores [13:0] and a host
read returns them with the other bits 0. Host reads and writes of
``THRESHOLD`` are never refused, whatever ENABLE, ``PENDING`` and the banks
hold.

The datapath port serves mth_unwrap. ``i_threshold_addr`` is {fiber (3
bits), zone (6 bits)}, and in D the fiber must be 0 or 1. A request on
``i_threshold_read`` is registered and reaches the RAM in the next clock, and
its word is on ``o_threshold`` exactly ``TABLE_READ_LATENCY`` (3) clocks after
the request. ``o_threshold`` also carries the data of host reads in other
clocks, so it is valid only in the clock given. Every datapath request is
served. A host access waits while the registered request holds the RAM and
is handled in the first clock that it leaves free, so a datapath that reads
in every clock holds the host off for as long as it does. A datapath read in
clock t returns every host write handled up to clock t.

Commit
------

The fifteen checks of the interface specification are computed all the
time from the staging bank, ``GRID_PERIOD``, ``RING_SLOT_PAGES`` and, in S,
the ``SENSORS`` registers in three registered stages, one add, compare or
short product per stage. After a write of any of these, a commit write is
held, without a response, until three clocks have passed, so a commit always
sees the latest values.

Check 8 compares 32 + 4 * outputs + 4 * T bytes, the header, the body and
the T trailer words, with the slot size. T is 2 when ``DECIMATE_PAIRS`` is
above 1 and 1 otherwise. In S the output count is the sum of ``SENSORS[f]``
over the fibers that the staging bank enables, added as two sums of four in
the first stage and one add in the second. In D the check is arranged so
that it needs no division. With x = ``BINS`` - ``GAUGE``, F enabled fibers
(1 or 2) and Q = floor((1024 * ``RING_SLOT_PAGES`` - 8 - T) / F) the body
words that one fiber may have, the frame fits when floor(x / K) is at most
Q, that is when x is below K * (Q + 1). The first stage forms Q + 1,
saturated at 65,536, and the second compares x with the product. The product
gives the result of the division for every K from 1 to 31, including values
that check 14 refuses, so such a K cannot make check 8 fail where the
formula of the interface would pass. A K of 0 counts no outputs, so a bank
whose ``DECIMATE_BINS`` is 0 is refused by check 14 unless an earlier check
fails. With no fiber enabled (check 6) the body is empty.

Check 13 accepts ``DECIMATE_PAIRS`` from 1 to 256. Check 14 accepts a
``DECIMATE_BINS`` with exactly one bit set and, in D, ``BINS`` at least
``GAUGE`` + K, and in S a ``DECIMATE_BINS`` of 1 only. Check 10 compares
``GRID_PERIOD`` with ``WALK_CLOCKS`` in S and always passes in D. Check 11
refuses ``LASER.ENABLE`` together with bit 7 of ``FIBERS`` in S, because
fiber 7's lane is the aux lane, and always passes in D. Check 12 refuses a
``LASER.BANDWIDTH`` outside 2 to 14. Check 15 accepts an ``EVENT.LIMIT``
from 1 to 64 whatever ``EVENT.ENABLE`` holds, and sits in the first stage
with the other range checks. Every check has its own flag, and
``CAUSE`` takes the lowest-numbered check that fails, so a bank that fails
checks 6 and 12 is refused with cause 6.

A passing commit sets ``PENDING`` in the clock after it is handled. The apply
follows the Meeting requests rule, so it takes a pair boundary only when
``PENDING`` was already 1 in the boundary clock.

.. list-table::
   :header-rows: 1

   * - Clock
     - What happens
   * - A
     - ``PENDING`` is 1 and ``i_pair_boundary`` is high, or ``i_running`` is
       low. The last launched shot, counting a launch in A, is taken as the
       drain shot.
   * - A + 1
     - ``o_cfg`` carries the new bank and the new epochs. The drain starts.
   * - D
     - ``i_shot_done`` with the drain shot number or a later one, or
       D = A + 1 when that shot had already left (or no shot was ever
       launched).
   * - D + 1
     - ``PENDING`` reads 0.

The layout fields are compared between the staging and the active bank in
clock A. The layout epoch increments when ``BINS``, ``BIN_OFFSET``,
``GAUGE``, ``FIBERS``, ``DECIMATE_PAIRS`` or ``DECIMATE_BINS`` differ, or when
``UNWRAP.ACCUMULATE`` differs and the staged ``DECIMATE_PAIRS`` is above 1,
because the accumulator of an output then holds the boxcar of increment
mode. A change of ``ACCUMULATE`` alone under an M of 1 keeps the layout
epoch.

Only the numbers of the latest launch and the latest done shot are kept.
Shots leave mth_phase in launch order, so the drain ends at the first done
number that is not below the drain shot. The two numbers are compared as
serial numbers: the done number minus the drain shot, modulo 2^32, must have
its top bit clear. An enable rise in clock A raises the layout epoch once,
like a layout change. In S, mth_phase reports a B shot done only after the
last output of its sensor walk, so the same drain covers the walk.

Verification
------------

The unit testbench (``dv/unit/regs``) drives the slave with random delays on
AW, W and AR and a ready of 50 % on B and R, and checks that B and R hold
until accepted. A clock-by-clock model of the register map, written from the
interface specification and this page, predicts every read and every write
response, and every clock it compares ``o_cfg``, ``o_grid``, the ring
outputs, the pulses, ``o_irq`` and ``o_sensor_count``. Expected reset values
and field masks come from ``rtl/mth_regs.h``. The model keeps the tables with
a written flag per word, checks every datapath read three clocks after its
request and every host table read, and checks that no host table access is
handled in a clock the datapath holds. Words not written since reset are not
compared. D runs at full size, S at ``MAX_BINS`` = 256 (tables in flops) and
4,096 (tables on macros).

The figures of the table below were measured on release 1.3. The testbench
does not yet cover the event ring registers, the ``EVENT`` bank word, check
15, counters 14 to 16 or the threshold RAM. For the threshold RAM the unit
carries its own assertions: every datapath read is compared, three clocks
later, with a copy of the host writes kept beside the RAM (words not written
since reset are skipped), no host access may meet a datapath clock, and a
waiting ``THRESHOLD`` access must be handled in the first clock that leaves
the RAM free. A cover point counts host threshold accesses that waited for
the datapath.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Measured with the seed of the case
   * - ``regs_access``
     - every reset value, the release in ``VERSION`` and a write to it,
       six rounds of random data to every register, ring registers, 200
       unmapped addresses
     - 793 writes, 913 reads, 87 SLVERR, no mismatch
   * - ``regs_slverr``
     - launch delay, ring registers while enabled or DMA busy, out-of-range
       values, staging while pending
     - every refused write unchanged
   * - ``regs_commit``
     - each check alone with its cause, the frame check, the spacing case
       of a long cable, 300 random banks
     - 91 commits applied, 155 refused, each cause as the model names it
   * - ``regs_boundary``
     - 24 commits handled in the boundary clock or just before, pending
       polled back to back until drained, enable rise meeting an apply,
       commits while stopped
     - bank changed in the clock after the right boundary, ``PENDING`` 0 at
       the first read after a stopped commit
   * - ``regs_drain_lost``
     - 8 commits, each applied with the done of its drain shot taken out
       of the testbench's launches
     - ``PENDING`` 0 only after the done of the next shot
   * - ``regs_meet``
     - counter reads and W1C writes in the clock of their event, time reads
       around every wrap, write and read in one clock
     - 40 counter and 40 W1C meetings, read sees the write
   * - ``regs_reset``
     - reset with transfers open, transfers held through the end of reset,
       laser registers including ``LASER_AVERAGE`` read first after reset
     - first write handled two clocks after the clock in which reset ends
   * - ``regs_d_tables``
     - D: 300 writes and reads of the S table space, datapath requests
     - every access OKAY with read data 0, datapath ports 0
   * - ``regs_s_access``, ``regs_s_full_access``
     - S reset values (``FIBERS`` 0x00, ``SENSORS`` 0), every register and
       random table words with random data, datapath reads on 30 % of
       clocks, unmapped bitmap words and gaps
     - 2,951 writes, 959 reads, 8,199 datapath reads, no mismatch (256 bins)
   * - ``regs_s_tables``, ``regs_s_full_tables``
     - tables filled, idle latency, 3,000 host accesses against datapath
       reads on 40 % of clocks per table, runs of 5,000 clocks with datapath
       reads in every clock on one table or both
     - host waits to the end of each run and then completes, 42,809 datapath
       reads checked (256 bins)
   * - ``regs_s_guard``
     - table writes with fibers in the active bank, a pending commit over
       the staging bank, after the apply, ``SENSORS`` values around 256
     - 30 writes refused and unchanged, 18 accepted
   * - ``regs_s_commit``
     - checks 2, 3, 6, 8 and 10 at their limits, a ``SENSORS`` or
       ``GRID_PERIOD`` write right before the commit, 300 random rounds
     - each cause as the model names it, 90 applied and 114 refused at random
   * - ``regs_s_meet``
     - table writes back to back through 40 commits that toggle a fiber
     - 10 writes in the clock of an apply (all refused), 13 in the clock in
       which ``PENDING`` clears
   * - ``regs_s_reset``
     - reset with a table read in the RAM or a table write waiting for the
       datapath, a table write and read held through the end of reset
     - first table write handled two clocks after the clock in which reset
       ends, and read back
   * - ``regs_laser``, ``regs_s_laser``
     - ``LASER`` reset value and reserved bits, the status registers with
       ``i_laser_status`` changing every clock, every bandwidth with the
       correction on and off, fiber 7 with the correction, banks that fail
       several checks, 1,014 to 1,017 outputs in one page, event 13 alone
       and with another event, 300 random rounds, in S the table guard with
       the correction on
     - D: 194 applied and 106 refused at random, 30 by cause 12 and none by
       cause 11. S: 19 applied and 281 refused, 7 by cause 11 and 14 by
       cause 12
   * - ``regs_average``, ``regs_s_average``
     - ``LASER_AVERAGE`` written or read in the first clock after reset
       (eight resets), shifts 0 to 15 with random upper bits committed, a
       write to the active word, a staging write while ``PENDING`` reads
       1, SETTLED with the other status fields and with ``i_laser_status``
       changing every clock
     - first access handled two clocks after reset ends and the reset value
       6 read, every shift on ``o_cfg`` after its commit without a layout
       epoch change, SETTLED in 92 of 200 random reads (D)
   * - ``regs_bank_map``, ``regs_s_bank_map``
     - the 93 unmapped offsets of both bank spaces written with random data
       and read, stopped, while ``PENDING`` reads 1 and after the apply
     - every write OKAY and every read 0, no bank word changed, staging
       words refused while pending
