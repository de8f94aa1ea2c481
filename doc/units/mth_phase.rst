mth_phase
=========

mth_phase turns the lane bins of a frame into one phase and one magnitude
per output. In D it multiplies each bin by the conjugate of the bin a
gauge length g earlier on the same lane, adds the X and Y products of the
fiber, sums the products of K consecutive bins (K of ``DECIMATE_BINS``), and
takes the argument and the magnitude of that sum with a vectoring CORDIC. A
fade flag marks outputs whose magnitude is below ``FADE``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_valid``, ``i_first``, ``i_last``
     - 1
     - One lane bin of mth_pair, first and last of its frame.
   * - ``i_lane``
     - 4
     - Lane position p, 0 to ``LANES`` - 1.
   * - ``i_i``, ``i_q``
     - 26 each
     - Lane bin, two's complement.
   * - ``i_ctx``
     - ``frame_ctx_t``
     - Frame context, stable from ``i_first`` to the frame's last bin.
   * - ``i_shot_end``, ``i_shot_end_num``
     - 1, 32
     - End of a shot in mth_pair.
   * - ``i_index``
     - 9
     - S, reflector index of the sum on ``i_valid``.
   * - ``i_walk``
     - 1
     - S, high with the ``i_shot_end`` of a kept B. Starts the walk.
   * - ``i_marks``
     - 8 x 10
     - S, mark count M(f) of each fiber, valid with ``i_walk``.
   * - ``i_sensor_count``
     - 8 x 9
     - S, ``SENSORS[f]`` of mth_regs.
   * - ``o_sensor_read``, ``o_sensor_addr``
     - 1, 11
     - S, request of sensor entry {fiber, sensor}.
   * - ``i_sensor_data``
     - ``sensor_t``
     - S, the entry, 3 clocks after its request.
   * - ``o_valid``, ``o_first``, ``o_last``
     - 1
     - One output, first and last of its frame.
   * - ``o_phase``
     - 14
     - Phase, turns * 2^14, two's complement (half a turn is -8192).
   * - ``o_mag``
     - 16
     - Magnitude.
   * - ``o_fade``
     - 1
     - Magnitude below ``FADE``.
   * - ``o_ctx``
     - ``frame_ctx_t``
     - Context of the frame on the output, carried with its data.
   * - ``o_index``
     - 11
     - S, fiber * 256 + sensor. 0 in D.
   * - ``o_invalid``
     - 1
     - S, a sensor index not below its mark count. 0 in D.
   * - ``o_shot_done``, ``o_shot_done_num``
     - 1, 32
     - ``i_shot_end`` repeated once the shot's last output has left.

Order
-----

Lane bins arrive bin-major with lane positions ascending, at most one every
second clock. The bin index c counts from 0 at ``i_first``. Lane position p
is fiber p / 2, X for even p and Y for odd p. Every bin c from g to
``BINS`` - 1 gives one gauge product per enabled fiber, and product b = c - g
of a fiber compares bins b and b + g. Bins 0 to g - 1 only fill the delay
store.

Output j of a fiber is the sum of products jK to jK + K - 1 of that fiber.
A fiber has floor((``BINS`` - g) / K) outputs, and the products left over at
the end of the frame are dropped. Outputs leave output-major: output j of
every enabled fiber, fibers ascending, then output j + 1. ``o_first`` is set
on the first output of the frame and ``o_last`` on the final one. With K of
1 there is one output per product, in bin order. ``BINS`` - g of at least K
and K of 1, 2, 4, 8 or 16 are checked at commit, and K is taken from
``i_ctx.decimate_bins``.

Arithmetic
----------

All values are integers, and rnd and bits are those of the mth_pair page
(rounding half away from zero). Each lane bin x is normalized on arrival:

.. code-block:: text

   s  = max(0, bits(|x.re| OR |x.im|) - 14)           0 to 12
   n  = sign(x) * rnd(|x|, s)                          per component

The delay store keeps (n, s) of the last 16 bins of every lane. For bin c of
lane p, with (a, sa) the stored value of bin c - g of the same lane and
(n, s) the new one:

.. code-block:: text

   Q.re = a.re * n.re + a.im * n.im
   Q.im = a.re * n.im - a.im * n.re
   e    = sa + s

The X and Y products of a fiber are then added at the larger exponent. The
product with the smaller exponent is rounded to that exponent (nothing is
rounded when the exponents are equal, and X counts as the larger):

.. code-block:: text

   d   = max(eX, eY) - min(eX, eY)
   Q'  = sign(Q) * rnd(|Q|, d)                          per component
   z   = QX + QY', or QX' + QY when eY > eX             32 bits
   E0  = max(eX, eY)

The products of a group are then summed in the same way. The running sum
w starts as z of the group's first product, with exponent Ew = E0. Each
later z of the group, with its own E0, is added at the larger exponent, and
w counts as the larger when the exponents are equal:

.. code-block:: text

   d   = max(Ew, E0) - min(Ew, E0)
   w   = w + sign(z) * rnd(|z|, d)       when Ew >= E0, per component
   w   = sign(w) * rnd(|w|, d) + z       when E0 > Ew
   Ew  = max(Ew, E0)                                    w of 36 bits

|w| stays below 2^35, so w holds 16 sums of z without overflow. With K of
1, w is z.

w is normalized like a lane bin. A nonzero w with fewer than 14 bits is then
moved up exactly, so that the CORDIC always starts from 14 or 15
significant bits:

.. code-block:: text

   sz  = max(0, bits(|w.re| OR |w.im|) - 14)
   zn  = sign(w) * rnd(|w|, sz)                         per component
   u   = 14 - bits(|zn.re| OR |zn.im|) if that is above 0 and zn is not 0,
         else 0
   zn  = zn * 2^u
   E   = Ew + sz - u                                    -14 to 45

CORDIC
~~~~~~

The vectoring CORDIC uses 18-bit x and y and a 16-bit angle w, in turns
times 2^16, that wraps modulo 2^16. It starts from

.. code-block:: text

   zn.re >= 0:   x = 2 zn.re,   y = 2 zn.im,   w = 0
   zn.re <  0:   x = -2 zn.re,  y = -2 zn.im,  w = -32768

and runs 14 stages, k = 0 to 13. The start is the half-turn pre-rotation of
``mth_cordic``, which holds the stages too:

.. code-block:: text

   y < 0:   x' = x - r(y, k),  y' = y + r(x, k),  w' = w - A(k)
   y >= 0:  x' = x + r(y, k),  y' = y - r(x, k),  w' = w + A(k)

   r(v, 0) = v,  r(v, k) = sign(v) * rnd(|v|, k)
   A(k)    = round(2^16 * atan(2^-k) / (2 pi))

A(k) is the 32-bit table of ``mth_cordic_pkg`` rounded to 16 bits, that is
floor((table(k) + 2^15) / 2^16).

Phase and magnitude
~~~~~~~~~~~~~~~~~~~

The phase is w / 4 rounded half away from zero and taken modulo 2^14:
``o_phase`` is bits [15:2] of w + 2 - (1 if w < 0). A sum on the negative
real axis gives -8192.

The final x is not negative and below 2^17. With j = E - 27 the magnitude
is

.. code-block:: text

   j >= 0:  o_mag = min(65535, x * 2^j)
   j <  0:  o_mag = min(65535, rnd(x, -j))

which is about 1.647 times the modulus of w divided by 2^26, in units of
the lane bins squared and with the CORDIC gain included. ``o_fade`` is set
when ``o_mag`` is below ``FADE``.

Delay store
-----------

The store holds 16 bins of the 4 lanes, 64 words of 36 bits (two 16-bit
mantissas and the 4-bit exponent) in ``mth_ram_1r1w``. Bin c of lane p sits
at address 4 * (c mod 16) + p. The entry of bin c - g is read two clocks
after bin c arrives, and bin c is written two clocks after that, so at
g = 16 the read of an entry comes ahead of its write. A read and a write in
one clock always belong to consecutive lane bins, which have different
lanes. The read data stay on the RAM output until the next read, at least
two clocks later, and feed the multiplier directly. The store holds 2,304
bits, which the wrapper keeps in flops.

One complex multiplier serves all lanes. It is made of two real
multipliers with registered inputs (the store output and the normalized
bin) and registered products, each used twice per lane bin: for the real
part of Q in the first clock and for the imaginary part in the second.
The multipliers, the sum and difference of their products and the exponent
sit in ``mth_phase_product``, which S uses as well.

Group sum
---------

Each fiber has a group sum register of two 36-bit components and a 5-bit
exponent, 154 flops for the two fibers. One align and add path of three
stages (exponent compare with the rounding offset, shift, add) forms both
sums. The Y product of a fiber bin enters it with the held X product and
gives z three clocks later. z enters again at once with the fiber's w, or
with zero at exponent 0 for the first product of a group, which makes w
equal to z. The new w is copied from the add stage's register to the
fiber's register in the next clock, and for the last product of a group
the vectoring path takes it from the add stage's register in that same
clock. Y products are at least 4 clocks apart, so the two uses never meet
on the path, and the products of one fiber are at least 8 clocks apart, so
w is written before its next read.

The vectoring path, shared with S, takes 32 bits. A w that does not fit 32
bits is handed to it in the next clock as sign(w) * floor(|w| / 16) with
the exponent Ew + 4, and a w that fits is handed on as it is. Such a w has
at least 32 bits, so its normalization drops at least 18 bits and rounds on
bit 17 and above, which the scaled value keeps. The normalized result and E
are therefore exactly those of w.

Timing
------

An output is on ``o_valid`` exactly 34 clocks after the clock in which the Y
lane bin of the last product of its group was on ``i_valid``. The figure is
the sum of the pipeline's stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Clocks
   * - Input register
     - 1
   * - Normalization of the lane bin
     - 3
   * - Complex product (real part, imaginary part, last sum)
     - 3
   * - Polarization sum (align, shift, add)
     - 3
   * - Group sum (align, shift, add, scale)
     - 4
   * - Vectoring (normalization 3, start 1, CORDIC 14, scale and round 2)
     - 20

``o_shot_done`` is high for one clock, exactly 35 clocks (the pipeline and
one) after the clock of ``i_shot_end``. mth_pair raises ``i_shot_end`` in the
clock after the last lane bin of the shot, so the done pulse comes at least
2 clocks after the last output. Shot ends must be at least 35 clocks apart.
The delay is derived from the stage counts, and each stage group asserts its
own share.

The unit takes the context of each frame at ``i_first`` and keeps it until
the frame's last output has left. ``o_ctx`` is that context from the clock
after the previous frame's last output, so it holds for every output of the
frame, and the fade level applied to an output is the one of its own frame.
Because shot ends are at least 35 clocks apart in D, at most two frames are in
flight, and an assertion checks it. A frame may follow the shot end of the
previous one at once, with another K.

Assertions check that K is a power of two up to 16 and not above
``BINS`` - g at ``i_first``, that a frame gives floor((``BINS`` - g) / K)
outputs per enabled fiber, that ``o_first`` and ``o_last`` enclose the
outputs of each frame, that a group continues only the open group of its
fiber, that w stays within 35 bits, and that the two sums never take the
align and add path in one clock.

Tests
-----

The testbench in dv/unit/phase holds a model of this page and checks every
output, its flags, its context, its latency and every shot done pulse
against it.

.. list-table::
   :header-rows: 1

   * - Case
     - Contents
   * - ``phase_gauge``
     - Gauge 1, 2, 15 and 16 at ``BINS`` = g + 1, with every fiber
       selection.
   * - ``phase_pi``
     - X bins that turn by exactly half a turn at gauge lengths 1 to 8, with
       Y zero or turning alike, at magnitudes from 2^3 to 2^24. Every output
       must be -8192.
   * - ``phase_fade``
     - Levels between the magnitudes of each frame, so that some outputs are
       flagged and some are not.
   * - ``phase_random``
     - 500 frames of random gauge, bins, fiber selection and data of every
       magnitude, with a reset between two frames.
   * - ``phase_context``
     - A frame of g + 1 bins followed from the clock after its shot end by a
       frame of at least 5 bins, sometimes a third at once, with other
       contexts and fade levels. Every output must carry its own frame's
       context, and ``i_ctx`` is random outside the frames.

Variant S
---------

In S the unit keeps a reflector store of 4,096 entries. Every sum that
mth_pair hands on is normalized as a lane bin, and (n, s) is written at
fiber * 512 + reflector index. When ``i_walk`` is high the unit walks the
sensors of the fibers that the context enables, fibers ascending and sensors
0 to ``SENSORS[f]`` - 1, and emits one output per sensor with ``o_index`` =
fiber * 256 + sensor.

A sensor (FIRST, SECOND) of fiber f is valid when both indices are below the
mark count M(f) of ``i_marks``. With (a, sa) the stored value of FIRST and
(n, s) that of SECOND, the product and its exponent are those of a D lane:

.. code-block:: text

   Q.re = a.re * n.re + a.im * n.im
   Q.im = a.re * n.im - a.im * n.re
   e    = sa + s

There is no second polarization and no group sum, so w = z = Q and
Ew = E0 = e, and the normalization, CORDIC, phase, magnitude and fade flag
follow as in D. An invalid sensor
reads nothing of the store, and has ``o_invalid`` set, ``o_phase`` 0,
``o_mag`` 0 and ``o_fade`` 1.

Reflector store
~~~~~~~~~~~~~~~

The store holds 4,096 words of 36 bits (two 16-bit mantissas and the 4-bit
exponent) in ``mth_ram_sp``, which places it in two 2048x39 macros. A sum on
``i_valid`` (fiber on ``i_lane``, reflector on ``i_index``) is normalized in
3 clocks and then written, so the store takes a sum in every clock. The
store is not reset. The S build has no delay store and the D build no
reflector store.

Sums must not arrive during a walk. The last sum of a pair is written at most
2 clocks after ``i_walk`` and the walk's first store read comes 5 clocks
after it, so a walk reads the sums of its own pair. A write and a read never
meet on the single port, and an assertion checks it.

Walk
~~~~

In the clock of ``i_walk`` the unit takes ``i_ctx``, the mark counts and the
fibers to walk, those that the context enables with a nonzero
``SENSORS[f]``. From the next clock it requests one entry every second clock,
with no clock lost between fibers. ``SENSORS[f]`` of a walked fiber must not
change during the walk. The entry arrives 3 clocks after its request and is
checked against M(f) in that clock. A valid sensor reads FIRST from the store
in the next clock and SECOND in the one after. The complex multiplier of D,
``mth_phase_product``, forms the real part of Q in the clock in which SECOND
leaves the store and the imaginary part in the next from a copy of SECOND,
and Q goes with e to the vectoring path of D. An invalid sensor takes its
two clocks like any other.

The output side counts fiber and sensor again from the same fibers, so the
index does not travel with the data. ``o_first`` is set on the walk's first
output and ``o_last`` on its final one. ``o_ctx`` is the context taken at
``i_walk`` and holds until the next walk, and its fade level applies.

S timing
~~~~~~~~

The output of a sensor is on ``o_valid`` exactly 30 clocks after its request:

.. list-table::
   :header-rows: 1

   * - Stage
     - Clocks
   * - Sensor table (``TABLE_READ_LATENCY``)
     - 3
   * - Mark check
     - 1
   * - Store reads, FIRST and SECOND
     - 3
   * - Complex product
     - 3
   * - Vectoring
     - 20

With T the clock of ``i_walk`` and n sensors in the walk, sensor k is
requested at T + 1 + 2k and leaves at T + 31 + 2k. ``o_shot_done`` comes at
T + 31 + 2n, 2 clocks after the last output, or at T + 31 for a walk with no
sensors. Every other shot end is done 31 clocks later. A walk of
2,048 sensors is done 4,127 clocks after ``i_walk``, and an assertion checks
on every walk that the done comes within ``WALK_CLOCKS`` (4,224). A shot end
must not come while the previous one is pending, which after a walk means
until its done pulse.

S tests
~~~~~~~

The testbench models the sensor table of mth_regs, answering every request
exactly 3 clocks later and driving random data in every other clock, as it
does on ``i_ctx`` and ``i_marks`` outside the clock of ``i_walk``. It checks
every request, output, flag, index, context, latency and done pulse against
its model of this page. Counts of fibers outside a walk change during it.

.. list-table::
   :header-rows: 1

   * - Case
     - Contents
   * - ``phase_s_random``
     - 40 pairs of random fiber enables, mark counts, tables, counts and sums.
   * - ``phase_s_reference``
     - One reference reflector paired with 40 others, and two sensors that end
       on one reflector.
   * - ``phase_s_order``
     - Triples (a, b), (b, a) and (a, a). Apart from the model, the reversed
       phases must cancel within 2 and the magnitudes agree within 1, and
       FIRST = SECOND must give a phase within 1 of zero.
   * - ``phase_s_marks``
     - Mark counts of 0, 1, 2, 511 and 512, with indices at, below and beyond
       them.
   * - ``phase_s_counts``
     - 0 and 256 sensors per fiber, one fiber alone, and a walk with no
       sensors.
   * - ``phase_s_full``
     - Two walks of 2,048 sensors, done within ``WALK_CLOCKS``.
   * - ``phase_s_stream``
     - 4,096 sums in consecutive clocks, the walk in the clock after the last
       one, and a walk of 2,048 sensors.
   * - ``phase_s_reset``
     - A reset in mid-walk, the same walk again on the store as it was, and a
       new pair.
