mth_pair
========

mth_pair combines the two shots of a pair. The correlations of an A shot
inside the bin window are quantized to a 24-bit block floating-point format
and stored. The correlations of the following B shot are quantized the same
way after rotation by the phasor that mth_carrier measured, and each one is
added to the stored A sample of the same bin and lane. Only complete pairs
that pass the pairing rules leave the unit, and a kept pair that ends its
output period also gives a frame header for mth_dma. Every shot, kept or
not, is reported once on ``o_shot_end``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_valid``, ``i_first``
     - 1
     - One lane sample of the correlator, first on the lane samples of lag 0.
   * - ``i_lane``
     - 4
     - Lane position p of the sample, 0 to ``LANES`` - 1.
   * - ``i_a_i``, ``i_a_q``, ``i_b_i``, ``i_b_q``
     - 25 each
     - Correlation with code A and with code B, two's complement.
   * - ``i_ctx``
     - ``shot_t``
     - Shot record, stable from the first sample of a shot to the first
       sample of the next.
   * - ``i_burst_valid``, ``i_burst``
     - 1, ``burst_t``
     - Burst result of the reference path, tagged with its shot number.
   * - ``o_valid``, ``o_first``, ``o_last``
     - 1
     - One lane bin of a kept pair, first and last of its frame.
   * - ``o_lane``
     - 4
     - Lane position p within the bin, 0 to ``LANES`` - 1.
   * - ``o_i``, ``o_q``
     - 26 each
     - Sum of A and rotated B, two's complement.
   * - ``o_ctx``
     - ``frame_ctx_t``
     - Frame context of the B shot, valid from ``o_first`` to ``o_last``.
   * - ``o_header_valid``, ``o_header``
     - 1, ``header_t``
     - Frame header, one clock per closing pair.
   * - ``o_header_shot``
     - 32
     - Shot number of the B of the frame, valid with ``o_header_valid``.
   * - ``o_shot_end``, ``o_shot_end_num``
     - 1, 32
     - End of a shot and its shot number.
   * - ``o_events``
     - 13
     - Event pulses, bits 4 to 9 only.
   * - ``i_sensor_count``
     - 8 x 9
     - ``SENSORS[f]`` per fiber, S only.
   * - ``o_bitmap_read``, ``o_bitmap_addr``
     - 1, 10
     - Bitmap request to mth_regs, {fiber, word}, S only.
   * - ``i_bitmap_data``
     - 32
     - Bitmap word, ``TABLE_READ_LATENCY`` clocks after its request, S only.
   * - ``o_index``
     - 9
     - Reflector index of the sum on ``o_valid``, S only.
   * - ``o_walk``, ``o_marks``
     - 1, 8 x 10
     - Walk request after a kept B, with M(f) per fiber, S only.

Stream and bin window
---------------------

In D a valid sample arrives at most every second clock, and the lanes of one
chip arrive in ascending order. A shot starts with the sample of lane 0 that
has ``i_first`` set. From there the unit counts the lag in chips, which
increments after lane ``LANES`` - 1.

The bin window is lags ``BIN_OFFSET`` to ``BIN_OFFSET`` + ``BINS`` - 1 of the
shot's own record, all lane positions included. An A and its B share one
epoch and so one window. The correlation is taken with the shot's own code
(``i_a_*`` in an A shot, ``i_b_*`` in a B shot). Lane p carries fiber
p / 2, polarization X for even p and Y for odd p.

The next shot must not start before the current window has ended and the
last sample of the window has left the unit. The launch spacing guarantees
this by at least N chips, and an assertion checks it.

Quantization
------------

Every window sample passes the same three steps in both shots. All values
are integers and every rounding is half away from zero:

.. code-block:: text

   rnd(m, k)  = floor((floor(2m / 2^k) + 1) / 2)     for m >= 0, k >= 0
   bits(m)    = number of bits of m, 0 for m = 0

   normalize  v = (re, im), 25-bit correlation
     s        = max(0, bits(|re| OR |im|) - 14)
     n        = sign(v) * rnd(|v|, s)        per component, |n| <= 16384

   rotate     phasor (c, d), Q2.14
     P.re     = n.re * c - n.im * d
     P.im     = n.re * d + n.im * c                     exact

   requantize
     k        = max(14 - s, bits(|P.re| OR |P.im|) - 9)
     E        = k + s - 14
     if E > 15: E = 15, k = 29 - s
     m        = sign(P) * min(511, rnd(|P|, k))        per component

The stored or summed value of a component is m * 2^E. The phasor is
(16384, 0) in an A shot and the phasor of the B burst in a B shot. The
saturation to 511 covers both a rounding carry into bit 9 and values above
511 * 2^15. Because every step is odd in v, an A sidelobe v and the B
sidelobe -v quantize to exactly opposite values when the phasor is
(16384, 0), and their sum is 0.

The rotation uses one complex multiplier made of two real multipliers with
registered inputs and outputs. Each real multiplier is used twice per
sample, for the real part in the first clock and for the imaginary part in
the second, which the rate of one sample every second clock allows.

A quantized sample is a 24-bit word: [9:0] the real mantissa, [19:10] the
imaginary mantissa (both two's complement, -511 to 511), [23:20] the
exponent E.

A store
-------

The A store is a sequence store. The running count c of a window sample is
(lag - ``BIN_OFFSET``) * ``LANES`` + p, and the sample is slot c mod 13 of
row c div 13. An A shot gathers the first 12 slots of a row in flops and
writes the whole row of 312 bits (slot j in bits 24j + 23 to 24j) together
with slot 12. The last row of a window is written with the window's last
sample, and its unused slots hold stale data that are never read. A B shot
reads row 0 in the clock after the shot starts and row r + 1 in the clock in
which it takes slot 12 of row r. The RAM output holds a row until the next
read, and a sample arrives at most every second clock, so no row buffer is
needed for reading. The slot and row are counted one stage ahead of the
quantized sample, so the RAM controls come straight from registers.

The store has ``MAX_BINS`` * ``LANES`` / 13 rows, rounded up, in
``mth_ram_sp``. At 32,768 bins in D this is 40 macros of 2048x39, or
48.75 macro bits per fiber bin.

Sum
---

In a B shot each quantized B sample is added to the A sample of the same
count:

.. code-block:: text

   o_i = mA.re * 2^EA + mB.re * 2^EB
   o_q = mA.im * 2^EA + mB.im * 2^EB

The sum is exact in 26 bits.

Pairing rules
-------------

The unit holds at most one A. A B shot forms a pair with the held A when its
record marks it as a B with its A (``after_a``) and their epochs are equal.
The unit takes this bit of the record and compares no shot or pair numbers,
because the first B of a new origin can follow the A of the origin before
with the next shot number and the same pair number. A burst result belongs
to a shot when its shot number equals the shot's. The latest burst result is
kept, and at the start of a shot it is looked up. A shot whose burst result
has not arrived by then counts as missing.

A pair is kept when it is formed, neither burst is missing, clipped or shows
a jump, and the A's record shows timing locked (``unlocked`` = 0). Otherwise
the shots are discarded and counted, once per pair number, under the lowest
event number that applies:

.. list-table::
   :header-rows: 1

   * - e
     - Applies when
   * - 4
     - The burst of the A or of the B is missing.
   * - 5
     - The burst of the A or of the B is clipped.
   * - 6
     - The burst of the A or of the B shows a timing jump.
   * - 7
     - The A was launched while timing was unlocked.
   * - 8
     - A B shot arrives and no pair is formed.
   * - 9
     - A held A is not followed by its B.

Only the shots present are looked at. A held A followed by its B with
another epoch (a commit between A and B) is counted once together with that
B, under the lowest of the causes of both shots and 8. Otherwise the two are
counted separately.

.. list-table::
   :header-rows: 1

   * - Shot start
     - Held A
     - Counted
   * - A
     - none
     - Nothing. The A is held.
   * - A
     - one
     - The old A under the lowest of its own causes 4 to 7, else 9. The new
       A is held.
   * - B
     - none
     - The B under the lowest of its own causes 4 to 6, else 8.
   * - B with its A
     - one, same epoch
     - Nothing when kept, else once under the lowest cause of the pair. The
       held A is released.
   * - B with its A
     - one, other epoch
     - Once, under the lowest of the causes of both shots and 8. The held A
       is released.
   * - B without its A
     - one
     - The A under the lowest of its own causes, else 9. Then the B under
       the lowest of its own causes, else 8. The held A is released.

An A that is never followed by another shot is not counted. The count of an
old A is raised in the clock after the first sample of the new shot, and the
count of a B or of a pair in the clock after that. After reset no A is held
and no burst result is kept.

Header and context
------------------

A kept pair closes its span when its B record has PERIOD_END set. Every kept
pair streams its bins, and only a closing pair gives a header.
``o_header_valid`` is high for one clock, the clock after the first sample of
the closing B, which is at least 12 clocks ahead of its first bin.
``o_header`` is valid in that clock.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``pair``
     - Pair number of the B record.
   * - ``flags``
     - [0] initialization pair, [1] and [2] the failed-check bits of the B
       record, [3] ``ACCUMULATE``, [4] ``HIGHPASS``, [5] mark overflow (S),
       [6] ``DECIMATE_PAIRS`` above 1. With bit 6 set, bits 0, 1, 2 and 5
       are ORed over the kept pairs of the span.
   * - ``outputs``
     - In D (number of enabled fibers) * ((``BINS`` - ``GAUGE``) >> log2 K),
       K being ``DECIMATE_BINS``. In S the sum of ``SENSORS[f]`` over the
       enabled fibers.
   * - ``launch_time``
     - Launch time of the A.
   * - ``epoch``, ``layout_epoch``
     - From the B record.
   * - ``held_delay``
     - From the B record.
   * - ``freq``
     - Held frequency of the B record (the frequency the pair was derotated
       with), sign-extended to 32 bits.
   * - ``phase_a``, ``phase_b``
     - Launch phases of the A and B bursts.
   * - ``phasor_re``, ``phasor_im``
     - Phasor of the B burst.
   * - ``span_pairs``
     - Pair number + 1 - span start, saturating at 4,095.

A pair is an initialization pair when it is the first kept pair after reset
or when its layout epoch differs from that of the previous kept pair.

The span start is 0 after reset and is set to 0 at the start of the first
launch of an origin, which its record marks (``first``). That launch can be
an A or a B of any pair, since the points before it may have been skipped.
After each closing pair the span start is that pair's number + 1. The flags
of the kept pairs that do not close are ORed into a 4-bit register, which is
cleared at a closing pair and at the first launch of an origin. The output
count and the span length are taken at the start of the B, a clock ahead of
the header.

``o_ctx`` is built from the B record: shot number, epoch, layout epoch,
``BINS``, ``GAUGE``, ``FIBERS`` (limited to the fibers of the variant),
``FADE``, the ``UNWRAP`` fields, ``DECIMATE_BINS``, whether
``DECIMATE_PAIRS`` is above 1, and PERIOD_END as ``emit``. It follows ``i_ctx`` and holds from
``o_first`` to ``o_last``.

Timing
------

A window sample of a kept B is on ``o_valid`` exactly 13 clocks after the
clock in which it was on ``i_valid``. ``o_shot_end`` is high for one clock,
the clock after the last window sample of the shot would be on ``o_valid``,
whether or not the shot is output. ``o_shot_end_num`` is the shot number of
the current record.

The latest burst result must not change while a B shot is being processed.
A burst result arrives at least N chips after the end of the previous
window, and an assertion checks this.

Blocks
------

mth_pair holds the body of its variant, mth_pair_d in D and mth_pair_s in
S. Both bodies are built from the blocks below, and each adds only its own
A store sequence, and in S the bitmap lookup and the mark counts.

.. list-table::
   :header-rows: 1

   * - Block
     - Contents
   * - mth_pair_window
     - Shot start, lag count and bin window with its first and last sample.
       The input stage registers the correlation of the shot's own code, and
       the block keeps the latest burst result and holds the shot's phasor.
       It raises the shot end in the clock after the last window sample has
       left the sum, and checks that no shot starts before that.
   * - mth_pair_quant
     - Normalization in mth_pair_norm, rotation and requantization.
   * - mth_pair_store
     - The A store RAM, the flops that gather a row and the slot select of
       the row read. Its RAM controls come from registers.
   * - mth_pair_sum
     - Expansion of the A and B samples and their sum.
   * - mth_pair_rules
     - Pairing rules, spans, header and drop counts.

The window block gives the current sample's shot start, window test, lane
position and window bin (lag minus ``BIN_OFFSET``) in the clock of
``i_valid``, and the input stage one clock later. mth_pair_norm and the
requantization of mth_pair_quant take the bit length, the shift and the
rounding half away from zero from the block floating-point functions of
mth_pkg, which mth_phase also reaches through mth_pair_norm.

Tests
-----

The testbench in dv/unit/pair holds a model of this page and checks every
bin, header field, frame context, shot end and event count against it, and
every bin's latency. It sets ``first`` and ``after_a`` in every record as
the timebase does, and its model decides a B with its A from the shots it
has sent. The rules and origin cases also check the counts against values
written out for each case.

.. list-table::
   :header-rows: 1

   * - Case
     - Contents
   * - ``pair_cancel``
     - Six pairs, each with one reflector correlated with a 64-chip Golay
       pair on every lane, phasor (16384, 0). Exactly one nonzero bin per
       lane, at the reflector.
   * - ``pair_random``
     - 400 pairs with random windows, data of every magnitude, random unit
       phasors, phasors of -1 and j, a non-unit phasor that saturates and
       full-scale correlations.
   * - ``pair_rules``
     - A B after reset, every drop cause on A and on B, two causes in one
       pair, a burst that never arrives or carries another tag, A followed
       by A, skipped grid points, an epoch change between A and B, a new
       layout, and a reset between A and B.
   * - ``pair_origin``
     - The first launch of an origin as the B of pair 0 right after the A
       of pair 0 of the origin before (9 then 8, no frame), the same with
       causes of their own on both shots, as a B after an A of another pair
       number, as a B with no A held, as the A of pair 1, and as the A of
       pair 0 after an A of pair 0. With two pairs a period, an origin whose
       first launch is the A of pair 1 drops the span flags of the kept
       pair before it. The span of every header is checked against values
       written out in the case.
   * - ``pair_flops_random``, ``pair_flops_rules``
     - The same at ``MAX_BINS`` = 8, with the store in flops.
   * - ``pair_full_random``
     - 12 pairs at ``MAX_BINS`` = 32,768, the store in 2048x39 macros.

Variant S
---------

In S a lane sample arrives in every clock, lanes 0 to 7 in ascending order
within a chip period, and lane position p carries fiber p. The bin window,
the quantization, the rotation, the sum and the pairing rules are those of
D. Window bin b of a sample is its lag minus ``BIN_OFFSET``. The S ports
are tied to 0 in D, and ``o_first`` and ``o_last`` are tied to 0 in S.

A window sample of fiber f is marked when fiber f is enabled in the shot's
record and bit b mod 32 of bitmap word b / 32 of fiber f is 1. Only marked
samples go on. In the A shot the unit counts the marks of each fiber. The
first 512 marked samples of a fiber are its reflectors 0 to 511 and enter
the A store. Later marks of that fiber are ignored in both shots and set flag
bit 5 of the pair's header. The count reached, M(f), is 0 for a fiber that
the record does not enable.

In a kept B shot the marked samples are quantized and rotated exactly as in
D, and each sum is put on ``o_valid`` with the fiber on ``o_lane``, its
reflector index on ``o_index`` and the 26-bit sum on ``o_i`` and ``o_q``.
``o_first`` and ``o_last`` stay low in S. ``o_walk`` is high with the
``o_shot_end`` of a kept B, and ``o_ctx`` and ``o_marks`` hold the B's
frame context and M(f) in that clock. The header's output count is the sum
of ``SENSORS[f]`` over the fibers that the B record enables.

Bitmap lookup
~~~~~~~~~~~~~

A fiber's marks are read eight bins at a time. At every window bin b with
b mod 8 = 0 of an enabled fiber, the unit asks mth_regs for bitmap word
b / 32 of that fiber, in the clock after the sample arrived. The word comes
back three clocks later and meets the sample four stages into the pipeline,
where bit b mod 32 is its mark. Bits b + 1 to b + 7 of the word are kept in
a 7-bit register of the fiber and shifted out at the fiber's next seven
bins. Eight fibers thus need 56 bits of mark state and one request every
eight clocks, which leaves seven clocks in eight to host accesses of the
tables. Fetching whole words would save three requests in four for 200 more
bits, and a request in every clock would keep mth_regs from serving the
host for a whole window. Disabled fibers are never read, so their words may
hold anything. The first request of a window needs no lead, because the
mark is joined to the sample only after the word is back.

Marks and A store
~~~~~~~~~~~~~~~~~

Eight clocks after a sample has entered, its mark is decided against the
fiber's count. A marked sample whose fiber has fewer than 512 reflectors
is taken. It gets the count as its reflector index and the next place c of
the store sequence, and both counts increment. A marked sample of a full
fiber is dropped and, in an A shot, sets the overflow flag that becomes
header flag bit 5 of the pair. The counts restart at every shot. The B
shot meets the same bitmap and window as its A, because the tables of an
enabled fiber cannot change within an epoch, so its counts repeat M(f) and
``o_marks`` shows them at the walk. An assertion checks that a B takes
exactly as many samples as its A.

The store holds place c in slot c mod 4 of row c div 4, 24 bits per slot
as in D, so a row is 96 bits wide. An A shot gathers slots 0 to 2 in flops
and writes the row with slot 3, or with the window's last sample when the
row is partly filled. A B shot reads a row when the sample of its slot 0 is
decided, three clocks ahead of its use. The read data of the wrapper hold
until the next read, and every sample of the row before has been used by
then, so the B path takes one sample per clock without a row buffer.

The store has 8 * min(``MAX_BINS``, 512) / 4 rows in ``mth_ram_sp``, 1,024
rows at full size. The wrapper places them in twelve 256x32 macros
(4,213 um2), 98,304 bits with none unused. Eight samples in a 192-bit row
reach the same area in six 256x64 macros, but double the gather and read
registers, though the twelve narrow macros take more placement halo than
six. Other geometries cost more area:

.. list-table::
   :header-rows: 1

   * - Samples per row
     - Macros
     - Area (um2)
     - Gather and read flops
   * - 1
     - 16 x 256x32
     - 5,616
     - 24
   * - 4
     - 12 x 256x32
     - 4,213
     - 168
   * - 8
     - 6 x 256x64
     - 4,213
     - 360
   * - 10
     - 2 x 256x256
     - 5,586
     - 456

Rotation at one sample per clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In S the phasor (c, d) turns a normalized sample (a, b) on three
multipliers, each with registered inputs and output:

.. code-block:: text

   k1   = (a + b) * c
   k2   = a * (d - c)
   k3   = b * (c + d)
   P.re = k1 - k3
   P.im = k1 + k2

The sums c + d and d - c are formed once, since the phasor holds for a
shot. Every product stays within 2^30. The rotation takes three clocks as
in D, and its results are the same.

S timing
~~~~~~~~

A taken sample of a kept B is on ``o_valid`` exactly 13 clocks after the
clock in which it was on ``i_valid``. ``o_valid`` can be high in every
clock while every enabled fiber has adjacent marks. ``o_shot_end``, and
``o_walk`` for a kept B, come as in D, in the clock after the window's last
sample would be on ``o_valid``. The header comes in the clock after the
first sample of a closing B, as in D, with its output count summed at the shot
start.

S tests
~~~~~~~

The testbench models the bitmap RAM of mth_regs. It answers every request
exactly three clocks later, drives junk in every other clock, and fails a
request of a disabled fiber or of a word beyond the window. Every sum is
checked against the model for its fiber, index, value and latency, and
every walk for its marks and frame context.

.. list-table::
   :header-rows: 1

   * - Case
     - Contents
   * - ``pair_s_cancel``
     - Eight pairs, a reflector on every fiber, phasor (16384, 0), all bins
       or a random half marked. Exactly one nonzero sum per fiber, at the
       index of the reflector's bin.
   * - ``pair_s_random``
     - 300 pairs at ``MAX_BINS`` = 128 with random bitmaps, enables, sensor
       counts, phasors and data, as in ``pair_random``.
   * - ``pair_s_rules``, ``pair_s_origin``
     - The rules and origin cases in S.
   * - ``pair_s_edges``
     - Every bin of every fiber marked (one sum in every clock), no bin
       marked (walk with M = 0), disabled fibers with junk, partly filled
       last rows, a window from lag 0, a one-bin window, one fiber alone.
   * - ``pair_s_flops_random``
     - 300 pairs at ``MAX_BINS`` = 8, with the store in flops.
   * - ``pair_s_full_random``
     - 12 pairs at ``MAX_BINS`` = 4,096.
   * - ``pair_s_full_overflow``
     - At 4,096 bins: every bin of every fiber marked (the whole store),
       exactly 512 and 513 marks, one dense fiber beside sparse ones, and a
       following pair without overflow. The number of headers with flag
       bit 5 is checked against a value written out in the case.
