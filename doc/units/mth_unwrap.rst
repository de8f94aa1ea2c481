mth_unwrap
==========

mth_unwrap turns the wrapped phase of each output into a phase increment or
an accumulated phase, and packs it with the fade flag and a short magnitude
code into the 32-bit body word of the frame. Every output index keeps its
previous phase, an accumulator and the armed bit of its event trigger from
one pair to the next. Every frame that reaches the unit updates the state
and evaluates the triggers, and only the frames of emitting pairs (see
"Output decimation" in the interface) give body words. The trigger records
of a frame, and the end of its group, go to mth_dma.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_valid``, ``i_first``, ``i_last``
     - 1
     - One output of mth_phase, first and last of its frame.
   * - ``i_phase``
     - 14
     - Phase, turns * 2^14.
   * - ``i_mag``
     - 16
     - Magnitude.
   * - ``i_fade``
     - 1
     - Fade flag.
   * - ``i_ctx``
     - ``frame_ctx_t``
     - Frame context, read with the first output of a frame. The unit uses
       ``layout_epoch``, ``accumulate``, ``highpass``, ``highpass_shift``,
       ``emit``, ``decimate_pairs``, ``pair``, ``event_enable``,
       ``event_zone``, ``event_limit`` and, in D, ``fiber_enable``.
   * - ``i_index``
     - 11
     - S: sensor index, fiber * 256 + sensor. Ignored in D.
   * - ``i_invalid``
     - 1
     - S: the sensor has an index not below its fiber's mark count. Low in D.
   * - ``o_valid``, ``o_first``, ``o_last``
     - 1
     - Body word and its frame flags, for frames with ``emit`` set only.
   * - ``o_word``
     - 32
     - Body word.
   * - ``o_threshold_read``
     - 1
     - Read of the threshold RAM in mth_regs, one per output with a state.
   * - ``o_threshold_addr``
     - 9
     - Threshold address, fiber * 64 + zone.
   * - ``i_threshold``
     - 14
     - Threshold T, 3 clocks after ``o_threshold_read``.
   * - ``i_event_room``
     - 7
     - Room of the event ring and record buffer, 0 to 64, from mth_dma.
   * - ``o_event_valid``
     - 1
     - An admitted trigger.
   * - ``o_event``
     - ``event_t``
     - Its output j, fiber f and increment d, the upper word of the record.
   * - ``o_event_limited``
     - 1
     - A trigger beyond the allowance (event 16).
   * - ``o_group_end``
     - 1
     - End of the triggers of a frame, one per frame.
   * - ``o_group_more``
     - 1
     - With ``o_group_end``, a trigger of the frame was beyond the allowance.
   * - ``o_group_pair``
     - 32
     - With ``o_group_end``, the pair number of the frame (``i_ctx.pair``).

The outputs of an emitting frame leave exactly 5 clocks after they enter, in
the same order and with the same flags. A frame whose ``emit`` is 0 updates
the state of its outputs in the same way but gives no word, and ``o_first``
and ``o_last`` stay low with ``o_valid``. Nothing else is dropped or added.

Output index and state
----------------------

In D the output index n counts the outputs of a frame from 0 at
``i_first``, so it is the fiber bin in stream order (bin-major, enabled
fibers ascending). In S it is ``i_index``, so a sensor keeps its state when
other fibers or sensors are missing from the frame. Index n holds a 39-bit
state word {armed, p[n], a[n]}: the armed bit of its trigger, the phase p[n]
of its latest output (14 bits) and an accumulator a[n] (24 bits, two's
complement). The state sits in one single-port RAM, read when the output
arrives and written back 5 clocks later (6 when a read takes the RAM in that
clock). D keeps 2 * ``MAX_BINS`` words, S keeps 2,048 words in one 2048x39
macro, whose spare bit holds the armed bit.

An output with ``i_invalid`` gives the word ``INVALID_SENSOR_WORD``
(0x0100_0000) whatever the mode and the initialization, and its state is
neither read nor written. Like any other word, it leaves only in an emitting
frame. The mark counts and sensor tables can change only with ``FIBERS``, so a
sensor keeps its validity for as long as the layout epoch stays. A sensor that
is invalid in an initialization frame therefore stays invalid until the next
one.

Arithmetic
----------

All values are integers. For an output with phase x at index n, with the
stored p = p[n] and a = a[n]:

.. code-block:: text

   d     = (x - p) mod 2^14, read as two's complement in [-8192, 8191]
   s     = (a + d) mod 2^24
   leak  = floor((a + r) / 2^K)        if HIGHPASS and not the boxcar, else 0
   u     = (s - leak) mod 2^24
   p'    = x

a is read as two's complement in [-2^23, 2^23) and a + r is formed without
overflow. A step of exactly half a turn gives d = -8192. The boxcar is
increment mode (``ACCUMULATE`` 0) while ``decimate_pairs`` of the context is
set, which it is when ``DECIMATE_PAIRS`` (M) of the pair's bank is above 1.
The new accumulator a' and bits [23:0] of the body word follow the table.

.. list-table::
   :header-rows: 1

   * - Mode
     - Frame
     - a'
     - Word [23:0]
   * - Increment, M of 1
     - Every frame
     - u
     - d sign-extended to 24 bits.
   * - Accumulate, any M
     - Every frame
     - u
     - a', emitting frames only.
   * - Increment, M above 1 (boxcar)
     - Not emitting
     - s
     - None.
   * - Increment, M above 1 (boxcar)
     - Emitting
     - 0
     - s.

With M of 1 every frame emits and the words are those of release 1.2. The
accumulator is updated in both modes, so switching ``ACCUMULATE`` by a
commit that keeps the layout does not restart it. In the boxcar, a holds
the sum of the increments since the last emitting or initialization frame,
and ``HIGHPASS`` has no effect. A commit that changes M, or ``ACCUMULATE``
while M is above 1, gives a new layout epoch, so neither the boxcar nor the
running accumulator ever starts from the other's value.

High-pass dither
~~~~~~~~~~~~~~~~

A plain ``a >>> K`` leaks nothing for 0 <= a < 2^K and leaks toward minus
infinity for negative a, which leaves a positive offset of up to 2^K LSB. To
avoid it, r is added before the shift. r is the low K bits of a frame counter
f in bit-reversed order:

.. code-block:: text

   r = sum over i = 0 .. K-1 of bit(f, i) * 2^(K-1-i)

f is 0 in an initialization frame and increases by one with every later frame
that reaches the unit, modulo 2^15. Frames that do not emit are counted too,
so f counts every kept pair. All outputs of a frame use the same r. Over 2^K
consecutive frames r takes every value from 0 to 2^K - 1 once, so the mean
leak is a / 2^K for either sign, and with d = 0 every accumulator decays to
exactly 0 and stays there. K is ``UNWRAP.SHIFT`` (1 to 15).

Initialization
--------------

A frame is an initialization frame when it is the first after reset or when
the layout epoch of its context differs from that of the previous frame. The
layout epoch changes when ``ENABLE`` rises and at every commit that changes
``BINS``, ``BIN_OFFSET``, ``GAUGE``, ``FIBERS``, ``DECIMATE_PAIRS`` or
``DECIMATE_BINS``, or ``ACCUMULATE`` while M is above 1, so a change of
``BIN_OFFSET`` alone re-initializes too. In an initialization frame every
output stores p' = x and a' = 0, and bits [23:0] of its word are 0 in both
modes. The rule holds whether or not the frame emits. An initialization frame
that does not emit gives no word, and the boxcar then starts from 0 at the
next frame. The header of the frame that closes the span carries flag bit 0,
set upstream. The epoch is 8 bits, so exactly 256 layout changes between two
frames go unseen.

Body word
---------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [23:0]
     - The field of the arithmetic table (0 in an initialization frame).
   * - [24]
     - ``i_fade``.
   * - [27:25]
     - m = floor(8 * mag / 2^e) mod 8, the three bits below the leading one.
   * - [31:28]
     - e, the position of the leading one of ``i_mag`` (0 for 0 and 1).

For a magnitude below 8 the bits below bit 0 are taken as 0, so mag = 3 gives
e = 1 and m = 4.

Event triggers
--------------

The trigger of an output compares ``|d|``, the magnitude of its increment in
the arithmetic above (0 to 8,192), with the threshold of its zone. The
increment is that of the pair itself in every mode, so the boxcar and the
accumulator have no effect on it.

Position and threshold
~~~~~~~~~~~~~~~~~~~~~~

Every output has a fiber f and an index j within its fiber. In D they come
from the output count n of the frame and the fiber enable of its context.
With both fibers enabled the outputs alternate, so f = n mod 2 and j =
floor(n / 2). With one fiber enabled f is that fiber and j = n. In S, f is
``i_index[10:8]`` and j is ``i_index[7:0]``. The zone is z = min(floor(j /
2^Z), 63), with Z of ``event_zone``.

The threshold read is issued in the clock of the output, together with the
state read, at address f * 64 + z. ``i_threshold`` is taken 3 clocks later.
An invalid S sensor issues no read.

Hysteresis
~~~~~~~~~~

The armed bit written back follows the hysteresis table of the interface
("Event triggers") in every frame, whatever ``event_enable``. An
initialization frame writes the armed bit as 1 for every output, faded or
not, and triggers nothing. An invalid S sensor neither triggers nor changes
its armed bit, because its state is not written. An armed output that
triggers stays armed when its trigger is beyond the allowance, and is
disarmed when it is admitted.

Admission
~~~~~~~~~

The allowance of a frame is

.. code-block:: text

   L = min(event_limit, i_event_room)   if event_enable, else 0

taken once, from ``i_event_room`` in the clock 3 clocks after ``i_valid``
with ``i_first``. mth_dma holds the room at 0 while an earlier group is
held. The triggers of the frame are taken in output order. The first L make
a record and the later ones pulse ``o_event_limited``, one clock per
trigger.

Records and group end
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Clock
     - Content
   * - ``o_event_valid``, ``o_event``
     - 5 clocks after the output, with its body word.
     - j, f and d (14 bits) of an admitted trigger.
   * - ``o_event_limited``
     - 5 clocks after the output.
     - A trigger beyond the allowance.
   * - ``o_group_end``
     - 5 clocks after the last output of the frame, in the clock of its
       record if it has one.
     - ``o_group_more`` and ``o_group_pair``.

``o_group_end`` is raised for every frame, emitting or not and with or
without records. The next frame's first record comes at least 5 clocks
later. A frame that has no outputs never reaches the unit and gives no
group end.

Pipeline
~~~~~~~~

The trigger decision sits in the read-modify-write of the state, so the
body word latency and the write-back stay as before. The increment is
formed in the clock in which the state read data arrive, its magnitude in
the next one, in parallel with the sum, and the compares with T and the
admission in the clock after that, in parallel with the new accumulator.
The allowance left is kept as a down counter, so admission needs only a
test for zero.

Timing and limits
-----------------

The frame settings (``ACCUMULATE``, ``HIGHPASS``, ``SHIFT``, ``emit``,
``decimate_pairs``, the trigger fields and pair number of the context, the
initialization decision and r) are taken at
``i_first`` and hold for the frame, so at least 4 clocks without output must
separate the last output of a frame from the first of the next. Consecutive
outputs must be at least 2 clocks apart, which the stream rates of both
variants give. An index must not arrive again before its state is written
back. Frames of more than one output, or frames more than 5 clocks apart,
always meet this rule. A frame with ``decimate_pairs`` 0 must have ``emit``
set, because with M of 1 every pair ends its period. ``i_event_room`` must
not exceed 64 when it is sampled in a frame with ``event_enable`` set. Each
rule carries an assertion, the index rule in S only. Further assertions
check that every output of an emitting frame, and no other, gives a word 5
clocks later.

The trigger assertions work from the ports and check that:

- no record exceeds the allowance of its frame, and a trigger is counted
  beyond it only once the allowance is used up
- no output both makes a record and is counted
- a trigger comes from an output that was valid, not faded and (in S) not
  invalid 5 clocks before, in a frame that is not an initialization frame
  and has ``event_enable`` set
- the ``|d|`` of a trigger is at least the threshold returned for its output
- ``o_group_end`` follows the last output of a frame by 5 clocks, once per
  frame and before the next frame's first record, and ``o_group_more`` comes
  only with it

Cover points record an admitted trigger, a trigger beyond the allowance, a
re-arm and a disarm by fade.

Verification
------------

The testbench (dv/unit/unwrap) holds a model of the arithmetic above and
checks every body word, its flags and its latency. It runs D with
``MAX_BINS`` of 64 and outputs 2 to 6 clocks apart, and S at full size with
outputs 2 to 4 clocks apart, so that write-backs meet reads. The S layouts
take random fibers with 0 to 256 sensors each, so indices skip, and mark a
share of the sensors invalid, fixed for the layout epoch. These cases leave
``event_enable`` at 0, so no trigger is made, and they do not check the
armed bit.

.. list-table::
   :header-rows: 1

   * - Case
     - Content
   * - ``unwrap_random``
     - 400 frames of random modes, shifts and phase steps, including steps of
       exactly half a turn, and layout changes with new output counts.
   * - ``unwrap_pi``
     - Steps of exactly half a turn read as -8192, in both modes.
   * - ``unwrap_highpass``
     - Accumulators of both signs, up to +-1,024 at K = 10 and +-5,000 at
       K = 3, decay to 0 and stay there.
   * - ``unwrap_layout``
     - A layout epoch change alone (as from ``BIN_OFFSET``) re-initializes.
   * - ``unwrap_s_random``
     - The random case in S with a new layout at every layout change, 146,916
       outputs of which 15,721 invalid.
   * - ``unwrap_s_pi``, ``unwrap_s_highpass``, ``unwrap_s_layout``
     - The D cases on sparse sensor indices (3, 260, 261, 700, 1030, 1535,
       1800, 2047), and a new layout with invalid sensors each round.
   * - ``unwrap_s_invalid``
     - Sensors valid in the initialization frame and invalid in one frame of
       three at random, so a valid output follows an invalid one 3,913 times.
   * - ``unwrap_s_rate``
     - All 2,048 sensors, one output every two clocks, 12 frames.
