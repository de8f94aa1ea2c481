mth_regs
========

mth_regs is the AXI4-Lite slave of the block. It holds the registers, the
staging and active configuration banks, the commit checks, the event counters
and the interrupt. The register map and its rules are those of the Registers,
Configuration bank, Commit, Events, Meeting requests and Reset sections of the
interface specification. Software sees the block through ``rtl/mth_regs.h``,
which gives every offset, field, reset value, commit cause and event index of
that map. The commit checks sit in their own module, ``mth_regs_check``. This
page covers the variant D scope. The S tables are not built yet.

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

Commit
------

The nine checks of the interface specification are computed all the time
from the staging bank, ``GRID_PERIOD`` and ``RING_SLOT_PAGES`` in three
registered stages, one add or compare per stage. After a write of any of
these, a commit write is held, without a response, until three clocks have
passed, so a commit always sees the latest staging bank. For check 8 the
largest output count is the number of enabled fibers times (``BINS`` -
``GAUGE``) in D, and times 256 in S.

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
     - ``i_shot_done`` with the drain shot number, or D = A + 1 when that
       shot had already left (or no shot was ever launched).
   * - D + 1
     - ``PENDING`` reads 0.

Only the numbers of the latest launch and the latest done shot are kept.
Shots leave mth_phase in launch order, so the drain ends when the done
number equals the drain shot. An enable rise in clock A raises the layout
epoch once, like a layout change.

Verification
------------

The unit testbench (``dv/unit/regs``) drives the slave with random delays on
AW, W and AR and a ready of 50 % on B and R, and checks that B and R hold
until accepted. A clock-by-clock model of the register map, written from the
interface specification and this page, predicts every read and every write
response, and every clock it compares ``o_cfg``, ``o_grid``, the ring
outputs, the pulses and ``o_irq``. Expected reset values and field masks come
from ``rtl/mth_regs.h``.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Measured with the seed of the case
   * - ``regs_access``
     - every reset value, six rounds of random data to every register,
       ring registers, 200 unmapped addresses
     - 744 writes, 849 reads, 88 SLVERR, no mismatch
   * - ``regs_slverr``
     - launch delay, ring registers while enabled or DMA busy, out-of-range
       values, staging while pending
     - every refused write unchanged
   * - ``regs_commit``
     - each check alone with its cause, the frame check, the spacing case
       of a long cable, 300 random banks
     - 141 commits applied, 83 refused, each cause as the model names it
   * - ``regs_boundary``
     - 24 commits handled in the boundary clock or just before, pending
       polled back to back until drained, enable rise meeting an apply,
       commits while stopped
     - bank changed in the clock after the right boundary, ``PENDING`` 0 at
       the first read after a stopped commit
   * - ``regs_meet``
     - counter reads and W1C writes in the clock of their event, time reads
       around every wrap, write and read in one clock
     - 40 counter and 40 W1C meetings, read sees the write
   * - ``regs_reset``
     - reset with transfers open, transfers held through the end of reset
     - first write handled two clocks after the clock in which reset ends
