mth_golay
=========

mth_golay correlates every lane of the slot stream with both codes of the
Golay pair at once. It is a lattice of ``MAX_CODE_LOG2`` add-subtract stages
with no multiplier. Stage k delays one of its two paths by 2^k chips, which
is ``LANES`` * 2^k samples on the interleaved stream. Stages at or above the
shot's code length are bypassed. Every sum is exact.

Ports
-----

The unit takes the parameters ``VARIANT`` and ``MAX_CODE_LOG2`` of the top
level.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_valid``
     - in
     - 1
     - One lane sample of the slot stream.
   * - ``i_first``
     - in
     - 1
     - The sample belongs to chip 0 of a shot.
   * - ``i_lane``
     - in
     - ``LANE_W``
     - Sensing lane of the sample.
   * - ``i_i``, ``i_q``
     - in
     - ``CHIP_W``
     - Sample, two's complement.
   * - ``i_ctx``
     - in
     - ``shot_t``
     - Shot record of the stream.
   * - ``o_valid``
     - out
     - 1
     - One lane sample of both correlations.
   * - ``o_first``
     - out
     - 1
     - The sample holds lag 0 of a shot.
   * - ``o_lane``
     - out
     - ``LANE_W``
     - Sensing lane of the sample.
   * - ``o_a_i``, ``o_a_q``
     - out
     - ``CORR_W``
     - Correlation with code A.
   * - ``o_b_i``, ``o_b_q``
     - out
     - ``CORR_W``
     - Correlation with code B.
   * - ``o_ctx``
     - out
     - ``shot_t``
     - Record of the shot whose lag 0 was last marked by ``o_first``.

Correlations and lags
---------------------

Let x(i) be the samples of one lane, with x(0) the sample of that lane on
which ``i_first`` is high (chip 0 of the shot) and x(i) the sample i chips
later. Let a(i) and b(i) be the chips of codes A and B of length N, where
log2 N is ``code_log2``, with +1 for a ``golay_bit()`` of 0 and -1 for a 1.
The correlations at lag l are

.. code-block:: text

   corr_A(l) = sum over i = 0 .. N-1 of a(i) * x(l + i)
   corr_B(l) = sum over i = 0 .. N-1 of b(i) * x(l + i)

taken separately for the real and the imaginary part. An isolated reflector
at bin b therefore gives the autocorrelation peak at lag b.

The output sample that leaves ``LATENCY`` clocks after the input sample of
chip c, lane j (c counted from the shot's chip 0) holds lag c - (N - 1) of
lane j. ``o_first`` is high on every lane of chip N - 1, which holds lag 0,
and the samples of the following chips hold lags 1, 2 and so on, one chip
period apart, until the next shot's lag 0. Lags below 0 are not produced for
a shot. The outputs for chips 0 to N - 2 of a shot are the late lags of the
previous shot when the code length is unchanged, and are undefined when it
changes.

``code_log2`` is taken from ``i_ctx.cfg`` on chip 0. The chip count used to
place lag 0 saturates at 1023, so it never marks a second lag 0 within a
shot.

Chip 0 of a shot must not come before lag 0 of the previous one, and an
assertion checks it.

Lattice
-------

With p_0 = q_0 = x and t the position on the slot stream, stage k computes

.. code-block:: text

   k <  code_log2:   p_k+1(t) = p_k(t - LANES * 2^k) + q_k(t)
                     q_k+1(t) = p_k(t - LANES * 2^k) - q_k(t)
   k >= code_log2:   p_k+1(t) = p_k(t),   q_k+1(t) = q_k(t)

and ``o_a`` is p, ``o_b`` is q after the last stage, sign-extended to
``CORR_W``. This follows from the construction a(k+1) = a(k) ++ b(k),
b(k+1) = a(k) ++ -b(k) of ``mth_pkg``. Reversed in time, it gives
A'(k+1) = z^-(2^k) A'(k) + B'(k) and B'(k+1) = z^-(2^k) A'(k) - B'(k), so the
delayed path has weight +1 in both outputs. Stage k has inputs of
``CHIP_W`` + k bits and outputs of ``CHIP_W`` + k + 1 bits, which hold every
value exactly (the last stage gives ``CORR_W`` = 25 bits at 512 chips).

Each stage takes its own bypass bit from ``code_log2`` when the first sample
of chip 0 reaches it. Every output from lag 0 onward then uses only samples
from chip 0 on, all processed under the new code length. The latency of a
stage does not depend on its bypass bit.

Delay storage
-------------

A stage whose delay holds at most 4,096 bits (``LANES`` * 2^k samples of
2 * (``CHIP_W`` + k) bits) uses a shift register that moves by one entry for
every input sample. Its latency is 1 clock.

A longer stage uses ``mth_ram_sp`` with ``LANES`` * 2^(k-1) words, each
holding two consecutive samples of p_k. A stage counts its own input samples.
An even sample reads the word at the running address, which holds the two
samples one delay earlier, and its own p value is kept in a register. The next sample, which
is odd, writes both into the same word and advances the address. The RAM is
thus read on one clock and written on another, never both, and sustains one
sample per clock in S. The RAM output register holds the word until the next
read, which comes after the odd sample. The direct path waits 2 clocks for the
read data, so the latency of a RAM stage is 3 clocks.

.. list-table::
   :header-rows: 1

   * - Stage k (512 chips)
     - D storage
     - D macros
     - S storage
     - S macros
   * - 0 to 3
     - shift registers, 2,192 bits
     - 
     - shift registers, 4,384 bits
     - 
   * - 4
     - shift register, 64 x 40 bits
     - 
     - 64 words x 80 bits
     - one 64x256
   * - 5
     - 64 words x 84 bits
     - one 64x256
     - 128 words x 84 bits
     - two 128x64
   * - 6
     - 128 words x 88 bits
     - two 128x64
     - 256 words x 88 bits
     - three 256x32
   * - 7
     - 256 words x 92 bits
     - three 256x32
     - 512 words x 92 bits
     - six 256x32
   * - 8
     - 512 words x 96 bits
     - six 256x32
     - 1024 words x 96 bits
     - twelve 256x32

In D at 512 chips the RAMs hold 89,344 bits in 106,496 macro bits (12
macros), and the shift registers 4,752 flops. In S the RAMs hold 183,808 bits
in 204,800 macro bits (24 macros), and the shift registers 4,384 flops.

Latency
-------

``LATENCY`` is the number of shift-register stages plus three times the
number of RAM stages, as given by ``golay_latency()`` of ``mth_pkg``. With
``MAX_CODE_LOG2`` = 9 it is 17 clocks in D and 19 clocks in S. It does not
depend on the code length, and ``o_lane`` and the flags travel with their
sample.

Shot record
-----------

``o_ctx`` is registered from ``i_ctx`` in the clock in which lag 0 of the
first lane leaves the unit. mth_derot keeps the record of a shot on
``i_ctx`` until the next shot's chip 0, which comes far more than N chips
later, so the record taken is the one of the shot whose lag 0 is marked.

Reset
-----

Reset clears the valid pipeline, the chip count, the code length (64 chips),
the bypass bits (every stage bypassed until the first chip 0) and the sample
parity and address of every RAM stage.
The delay contents, data registers and ``o_ctx`` need no reset. Outputs are
defined from lag 0 of the first shot after reset.
