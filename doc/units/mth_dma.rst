mth_dma
=======

mth_dma writes one frame per pair into the host ring over the AXI4 write
channels. It latches the header from mth_pair, packs the body words from
mth_unwrap two to a beat behind the header, adds the trailer word with the
verdict of mth_laser (two words in a decimated frame), pads the frame with
zero beats to whole bursts and writes it to slot P mod S in 256-byte bursts. One frame is in
flight at a time. The frame is published, and P advances, once every response
of the frame has returned OKAY.

The unit also writes the event ring. The records that mth_unwrap admits for a
pair are collected in a buffer of 64 records, and the group is written to the
event ring once the pair ends. Event bursts and frame bursts share the AW, W
and B channels and the eight outstanding bursts.

The unit is built from three submodules. mth_dma_frame takes the header,
body and trailer, keeps the verdict sums and holds the FIFO with its
prefetch. mth_dma_channels raises the burst addresses of both kinds and
drives the W and B channels through the kind queue. mth_dma_events holds the
event path. mth_dma itself keeps the ring position and the start, close and
events of each frame.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_enable``
     - 1
     - ``CONTROL.ENABLE``. A rising edge restarts the ring position.
   * - ``i_ring_base``
     - 40
     - Ring base, 4 KB aligned (bits 11:0 are ignored).
   * - ``i_ring_slots``
     - log2(``RING_SLOTS_MAX``) + 1
     - S, 1 to ``RING_SLOTS_MAX``.
   * - ``i_slot_pages``
     - 16
     - Slot size in 4 KB pages.
   * - ``i_consumer``
     - log2(``RING_SLOTS_MAX``) + 1
     - C, 0 to 2S - 1.
   * - ``o_producer``
     - log2(``RING_SLOTS_MAX``) + 1
     - P, 0 to 2S - 1.
   * - ``o_idle``
     - 1
     - No frame in flight, no event group held and no burst outstanding
       (``STATUS.DMA_IDLE``).
   * - ``i_header_valid``, ``i_header``, ``i_header_shot``
     - 1, ``header_t``, ``SHOT_W``
     - Header of the next frame and the shot number of its B, one clock.
       Flag ``FLAG_TWO_TRAILERS`` selects two trailer words, and
       ``span_pairs`` goes to the second of them, not to the header beats.
   * - ``i_valid``, ``i_first``, ``i_last``, ``i_word``
     - 1, 1, 1, 32
     - Body words in stream order.
   * - ``i_trailer_valid``
     - 1
     - High for one clock when mth_laser presents a new verdict
       (``o_verdict_valid``).
   * - ``i_trailer_shot``, ``i_trailer``
     - ``SHOT_W``, ``trailer_t``
     - Shot number of the B and trailer word of the latest verdict of
       mth_laser, changed only with ``i_trailer_valid`` and held until the
       next verdict.
   * - ``i_event_base``
     - 40
     - Event ring base, 4 KB aligned (bits 11:0 are ignored).
   * - ``i_event_records``
     - ``EVENT_INDEX_W``
     - R, a power of two from 8 to 65,536.
   * - ``i_event_consumer``
     - ``EVENT_INDEX_W``
     - Event consumer index C, 0 to 2R - 1.
   * - ``o_event_producer``
     - ``EVENT_INDEX_W``
     - Event producer index P, 0 to 2R - 1.
   * - ``i_event_valid``, ``i_event``
     - 1, ``event_t``
     - One admitted record, at most one every two clocks.
   * - ``i_group_end``, ``i_group_more``, ``i_group_pair``
     - 1, 1, ``SHOT_W``
     - End of the records of a pair, once per frame, with MORE and the pair
       number.
   * - ``o_event_room``
     - ``EVENT_LIMIT_W``
     - Room for records, 0 to 64, registered.
   * - ``*_mem_*``
     - 
     - AXI4 write master, AW, W and B.
   * - ``o_events``
     - ``EV_COUNT``
     - Bits ``EV_FRAME``, ``EV_RING_FULL``, ``EV_OVERFLOW``,
       ``EV_WRITE_ERROR``, ``EV_EVENT_GROUP`` and ``EV_EVENT_ERROR``, one
       clock each. ``EV_EVENT_LIMIT`` is driven by mth_top.

Frame start
-----------

A header is taken in the clock of ``i_header_valid`` when all of these hold:

* no frame is in flight, which means the previous frame has received all its
  responses and has been closed,
* the ring is not full, (P - C) mod 2S below S with P and C of that clock,
* no ring restart is waiting (see Ring position).

Otherwise the frame is dropped at its start, ``EV_RING_FULL`` is raised and
its body words are ignored. A frame closes in the clock of its last response,
so a header in that same clock is dropped and a header in the next clock can
start. A header with ``outputs`` of 0 gives a frame of the header, one beat
that holds the trailer word (or both trailer words) and 27 zero beats.

The whole header is written as it arrives, in the beat layout of the
interface specification. The datapath must leave at least 4 clocks between
the header and the first body word, which the latency of mth_phase and
mth_unwrap gives. Body word 2k goes to the lower half of a beat and word
2k + 1 to the upper half. The trailer word follows as word ``outputs`` of the
body, in the upper half of the last body beat when ``outputs`` is odd and in
the lower half of a beat of its own when it is even. The second trailer word
of a decimated frame is word ``outputs`` + 1. It shares the beat of the first
when ``outputs`` is even and takes the lower half of one more beat when it is
odd. The frame is then padded with zero words and zero beats to a multiple of
32 beats, so both trailer words count towards the padding.

Trailer
-------

A header with flag ``FLAG_TWO_TRAILERS`` clear gives one trailer word, the
verdict of the frame's own pair, as in release 1.2. A header with the flag
set gives the two words of "Span sums" below. The beat that holds the first
of them is written in the same clock and under the same condition as a
single word.

mth_laser holds
each verdict with the shot number of the pair's B, and the unit takes the
same shot number from ``i_header_shot`` with the header. It registers
``i_trailer_shot`` and ``i_trailer`` together in every clock and writes the
trailer in the first clock after the last body word, or after the last
header beat in a frame without outputs, in which the registered shot number
equals that of the header. The trailer word is the registered ``i_trailer`` of that clock, so
it is the verdict held one clock before the trailer enters the FIFO.

Shot numbers count launches from reset and do not restart at an origin, and
shot 0 is an A. A held verdict of an earlier pair, including the reset value
(shot 0, word 0), therefore never matches a later frame.

The trailer relies on this order of events for every frame that is taken:

* The verdict can come before or after the header. With a small ``BINS``
  the B window ends before the header is presented, and the held verdict
  then matches as soon as the trailer is due.
* A frame with outputs has its verdict on the inputs by the clock of its
  last body word, because the B window ends before the last output of the
  pair leaves mth_unwrap. An assertion fails if the registered shot number
  does not match in the trailer clock of such a frame.
* A frame without outputs reaches its trailer five clocks after its header,
  in general before the verdict, and the trailer waits for it. The frame
  stays in flight while it waits, and a header that arrives meanwhile is
  dropped as ``EV_RING_FULL``.
* The verdict stays on the inputs until the trailer is written, which the
  spacing of the grid gives. This is not checked. A frame without outputs
  whose verdict was replaced before its trailer would wait until reset,
  because no later verdict carries its shot number.

Span sums
---------

The unit sums the verdicts of the span itself, for every header and whatever
the flag, so the sums are ready when a decimated frame needs them. Each
``i_trailer_valid`` adds ``i_trailer`` to the sums:

.. list-table::
   :header-rows: 1

   * - Sum
     - Width
     - Update
   * - DEGRADED
     - 1
     - OR of DEGRADED.
   * - LOCK_LOST
     - 1
     - OR of LOCK_LOST.
   * - Skipped in A
     - 12
     - Sum of the A skip counts, saturating at 4,095.
   * - Skipped in B
     - 12
     - Sum of the B skip counts, saturating at 4,095.
   * - Applied pairs
     - 10
     - Count of verdicts with APPLIED, saturating at 1,023.
   * - Degraded pairs
     - 10
     - Count of verdicts with DEGRADED, saturating at 1,023.

Every header that arrives closes the span, whether its frame is taken,
dropped at its start or later dropped in mid-frame. The close is taken once
the verdict of the header's B has been added, which is in the clock of the
header when ``i_trailer_shot`` already equals ``i_header_shot`` (the S order,
or a verdict in the same clock) and otherwise in the clock of the
``i_trailer_valid`` whose shot number matches the one kept from the header
(the D order). The sums then restart, so the next span begins with the next
verdict. The restart is carried out by that verdict, which replaces the sums
instead of adding to them, and the closed sums stay in place for the trailer
until then.

This relies on the spacing of the grid. The next verdict is at least a grid
period after the close, and after the trailer of the frame, so one set of
sums serves the frame and the following span. Assertions fail when a verdict
of another shot arrives while a close waits, when a header arrives while the
previous close still waits, when a trailer of two words is due before its
span has closed, and when ``i_trailer_shot`` or ``i_trailer`` change without
``i_trailer_valid``.

The two trailer words are formed in the trailer clock:

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - First
     - ``trailer_t`` with ENABLED and APPLIED of the registered verdict (the
       frame's own, as for a single word) and the DEGRADED, LOCK_LOST and skip
       sums of the span, bits [31:28] 0.
   * - Second
     - ``span_t`` with ``pairs`` = ``span_pairs`` of the header, and the
       counts of applied and degraded pairs of the span.

Reset clears the sums, and a header in the first clocks after reset closes a
span that starts at reset. A rising ``ENABLE`` leaves them as they are. The
PAIRS field restarts at the origin through ``span_pairs``, which mth_pair
forms, and the verdicts issued before the origin and after the last close are
counted in the first span after it.

FIFO and bursts
---------------

The FIFO holds 128 beats of 64 bits (four bursts) in the single-port RAM
``mth_ram_sp``. A header, body or trailer beat always takes the port, and
reads towards the W channel use the clocks without a write. A zero beat of the
padding is written only in a clock in which no read is due. After a stall of
the W channel the FIFO can still hold most of its four bursts when the body
ends, and padding written at one beat per clock would then fill it. A 3-beat
flop prefetch sits in front of the W channel, so that ``wvalid`` can be held
through the RAM's two-clock read. A read is started when the prefetch, less
the beat that leaves in that clock, and the reads in flight hold fewer than
three beats, which keeps the W channel at one beat per clock while no beat is
written. Three pointers run over the FIFO, all counted in beats:

.. list-table::
   :header-rows: 1

   * - Pointer
     - Advances
   * - write
     - One per beat written. Rewinds on an overflow.
   * - issue
     - 32 when a burst address is raised.
   * - read
     - One per beat read towards the W channel, never past issue.

A burst address is raised once 32 beats lie between issue and write, fewer
than eight bursts of either kind are outstanding (address raised and response
not yet received) and no other address is raised and waiting. Its address is the slot address plus 256 times the burst number
of the frame. Slots and bursts are aligned, so no burst crosses 4 KB. Beats
are read only for raised bursts, so the W data follow the address order.
They do not wait for ``awready``, and the first beat of a burst can be
presented in the clock in which its address is raised. Every burst is 32 beats, INCR, 8 bytes a beat, ID 0, all
strobes set, cache 0011, prot, lock and QoS 0.

When a beat must be written and the FIFO holds 128 beats, the frame is
dropped in mid-frame. ``EV_OVERFLOW`` is raised, the write pointer returns to
the issue pointer (the first burst not yet raised, including full bursts still
waiting for an outstanding slot), and the rest of the frame's body is ignored.
Bursts already raised still complete. Nothing of the dropped frame is written
after the rewind, so the next frame starts on a clean burst.

The body fills the FIFO at one beat every eight clocks in D (480 MB/s) and
at most one beat every four clocks in S, where the sensor walk gives one word
every two clocks (960 MB/s). While the W channel is ready it takes every clock
without a write, so three beats in four at the S peak (2.88 GB/s) and one beat
per clock after the body ends. From empty, the FIFO absorbs 512 clocks
(1.07 us) of a stopped W channel at the S peak and twice that in D. Eight
bursts outstanding carry 2 KB, so the S peak is sustained while write
responses return within about 2 us.

Responses and publication
-------------------------

Responses are counted against the frame bursts only. The frame closes when
its body has been taken (or dropped), every burst has been raised and every
response has returned. At the close exactly one event is raised for the
frame:

.. list-table::
   :header-rows: 1

   * - Frame
     - Outcome
   * - All responses OKAY, no overflow.
     - P advances by one (wrapping to 0 after 2S - 1), ``EV_FRAME``.
   * - Any response other than OKAY, no overflow.
     - Not published, ``EV_WRITE_ERROR`` at the close.
   * - Overflow.
     - Not published, ``EV_OVERFLOW`` already raised at the drop and nothing
       at the close.

The remaining bursts of a frame with an error response are still written.
``bready`` is high in every clock after reset, and ``i_mem_bid`` is expected
to be 0.

Ring position
-------------

The unit keeps P, the slot number P mod S and the slot address. At a
publication the slot address advances by ``i_slot_pages`` pages, returning to
the ring base after slot S - 1. The ring registers can only change while
``ENABLE`` is 0 and the unit is idle, so the position restarts when
``ENABLE`` rises: P returns to 0 and the slot address to the ring base, as
soon as no frame is in flight. Before it sets ``ENABLE`` the host must
therefore write ``RING_CONSUMER`` to 0 and take any frames it still wants
from the ring. A header that arrives while the restart waits for a frame in
flight is dropped as ``EV_RING_FULL``.

Event ring
----------

Records arrive in output order and are stored in a buffer of 64 records of
32 bits in flops. The pair number and MORE are the same for the whole group,
so they are kept once and added to each beat as it is read out. A group is
held from its first record until its last response. ``i_group_end`` closes
the group, and a record in the clock of the group end belongs to it. A group
end without records writes nothing. A record that arrives after the group end
and before the group is released fails an assertion, because admission gives
no room in that time.

A group of n records goes to the indexes P to P + n - 1, record index i at
the event base plus 8 (i mod R). It is written in bursts that each cover the
records of one aligned block of 8 indexes, so a burst has 1 to 8 beats and
the bursts of a group are raised in index order. The burst address is formed
one clock ahead in a register. Event bursts are INCR, 8 bytes a beat, ID 0,
with all strobes and the AW fields of frame bursts. Beat k of the group is:

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - [30:0]
     - Pair number, its low 31 bits.
   * - [31]
     - MORE of the group in the last record, 0 in the others.
   * - [63:32]
     - ``event_t`` of record k.

The group closes in the clock of its last response. With every response OKAY,
P advances by n, wrapping modulo 2R, and ``EV_EVENT_GROUP`` is raised.
Otherwise P stays, ``EV_EVENT_ERROR`` is raised once and the records are
discarded. In both cases the buffer is released in that clock.

The room is min(64, R - ((P - C) mod 2R)), taken from the fill of the
previous clock. ``o_event_room`` is 0 while a group is held, from the clock
after its first record, while the ring restarts, from the clock after the
rising edge of ``ENABLE``, and for two clocks after P moves, because the fill
lags P by a clock. The room given to a pair therefore
never exceeds what the ring can take when its group is written.

P returns to 0 when ``ENABLE`` rises, as the frame ring does, once no group
is held. A group in flight at the rising edge, which was admitted against the
room offered before the edge, completes and is published first. A record
that arrives after the edge therefore belongs to such a group, and P returns
to 0 after its publication. The event ring does not wait for the frame ring, or the frame ring for
the event ring.

Channel sharing
---------------

Both kinds raise their addresses into one AW register, which holds a single
address until it is accepted. A frame burst and an event burst that are ready
in the same clock take turns, so neither kind can hold back the other for more
than one burst. Each kind keeps its own order. The eight outstanding bursts
are counted over both kinds, and the frame close counts its own bursts only.

Every address writes its kind into a queue of eight entries in the clock in
which it is raised, so a burst is issued at its raise for the kind queue, the
outstanding count, the FIFO reads and the rewind target alike. The W side
reads the queue in order and takes the data of a frame burst from the
prefetch and those of an event burst from a register of the event path, so
the W data follow the address order. The B side reads the same queue, again
in order, to route each response to its kind. The heads of both sides are
registered. A full DMA FIFO, a dropped frame or a full frame ring never stops
the event path, because event beats do not pass through the FIFO.

Reset
-----

``o_mem_awvalid``, ``o_mem_wvalid`` and ``o_mem_bready`` are gated with
``i_rst_n``, so they are low in every clock in which it is low, including the
first, and they come from reset registers in the clock in which it returns
high. This gives a combinational path from ``i_rst_n`` to these three outputs.
Reset abandons any burst in progress, so the interconnect and the memory must
be reset with the block. The ring position restarts after reset as after a
rising ``ENABLE``, and a header in the first clock after reset is dropped.

Verification
------------

The testbench (dv/unit/dma) drives headers and bodies into the unit, models
the memory as an AXI4 slave with random back-pressure on AW and W, delayed
responses and injected SLVERR, and models a host that checks and releases each
published slot. The slave takes each address first, after the first beat of
its burst, after the last beat, or one of the three at random per burst
(``+order=``). Beats taken ahead of their address are held for the next
address, and a beat ahead of its burst's ``awvalid`` is an error. It predicts the start decision of every header from P, C and
the responses it has returned, and checks every beat of every published slot
against the frame built from the input, at publication and again at release.

.. list-table::
   :header-rows: 1

   * - Case
     - Content
   * - ``dma_sizes``
     - Frames of 0 to 4,087 outputs, then slow responses that keep eight
       bursts outstanding.
   * - ``dma_ring_full``
     - Three slots, slow channel and slow host. Drops counted, no unreleased
       slot written, frames in order.
   * - ``dma_overflow``
     - W channel stopped during a long frame, frames checked word for word
       after it, then a channel slower than the body.
   * - ``dma_error``
     - SLVERR on chosen bursts.
   * - ``dma_reset``
     - Eight resets in mid-frame with bursts outstanding, each followed by
       frames checked word for word.
   * - ``dma_w_stall``
     - W channel stopped while a long body streams in at one word every two
       clocks and every clock, then released. In the 80 clocks after the
       release the W channel must carry a beat in every clock without a beat
       write, less three.
   * - ``dma_empty_frames``
     - Frames of 0 outputs, each header in the first clock after the
       previous frame closes, then mixed with short frames at random
       spacing, slots reused so that stale data would show.
   * - ``dma_trailer``
     - Frames of 0, 1, 54, 55 and 56 outputs and others across the 256 and
       512-byte boundaries, with the verdict with the header, with a body
       word, with the last word, or late for a frame without outputs. A
       different trailer in every frame, back-pressure, and a W channel
       stopped over frames of 245 to 250 outputs, of which 248 and more
       overflow at the trailer or its padding.
   * - ``dma_trailer_span``
     - Frames of one and two trailer words around the burst boundaries in
       every verdict order, mixed under back-pressure, saturated sums, and
       spans closed by frames dropped at their start and in mid-frame.
   * - ``dma_random``
     - Everything above at random.
   * - ``dma_random_first_beat``, ``dma_random_last_beat``,
       ``dma_random_mixed``
     - ``dma_random`` with the address taken after the first beat, after
       the last beat, or in either order or first per burst.
   * - ``dma_sizes_mixed``, ``dma_overflow_mixed``, ``dma_error_mixed``,
       ``dma_reset_mixed``
     - The cases of those names with the orders mixed per burst.
   * - ``dma_raised_overflow`` and its ``_first_beat``, ``_last_beat`` and
       ``_mixed`` forms
     - A frame dropped in mid-frame while a raised burst waits for its
       address, with none, some or all of its beats taken ahead of it.
       The raised bursts complete with their own beats, and the frames
       behind are checked word for word.

A second testbench (the same directory) drives the event records with
frames, checks every event burst and record beat against the event model
and every room against the admission rule, and plays a host that releases
records or takes none.

.. list-table::
   :header-rows: 1

   * - Case
     - Content
   * - ``dma_event_groups``
     - Groups of 0 to 64 records over rings of 8 to 256 records, wrapping
       many times.
   * - ``dma_event_full``
     - A host that takes nothing, so the ring fills and the room reaches 0.
   * - ``dma_event_error``
     - An error response on one group while the next pair waits, which sees
       room 0. The failed group is not published and the next one takes its
       indexes.
   * - ``dma_event_interleave``
     - Frames and groups together on a slow write channel.
   * - ``dma_event_overflow``
     - A frame dropped in mid-frame by a stopped W channel while the records
       of its pair wait.
   * - ``dma_event_reset``
     - Reset with event bursts outstanding, then a record in the first clock
       after reset.
   * - ``dma_event_enable``
     - ``ENABLE`` rising while a group is in flight.
   * - ``dma_event_groups``, ``dma_event_interleave`` with ``_first_beat``,
       ``_last_beat`` and ``_mixed``, ``dma_event_overflow_mixed``,
       ``dma_event_error_mixed``
     - The cases of those names under the other slave orders.
