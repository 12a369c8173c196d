Normalizer
==========

The normalizer (``lr_normalizer``) sits between the sweep sequencer and the
derivative filter. For every point it removes the cable and loop delay by a
phase rotation, divides by the matching entry of the through reference when
the descriptor asks for it, and measures the magnitude that the dip search
works on. It takes one point per cycle and has no ready path through its
arithmetic. An output buffer grants input credit instead.

The unit keeps no per-slot state, so it has no pacer. Points of one slot may
arrive back to back and leave in the order they came.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``job``
     - ``lr_job_if.unit``
     - ``active``, ``halt``, ``desc.divide``, ``desc.trace_normalized``,
       ``cfg.delay``, ``cfg.clamp_mant``, ``cfg.clamp_exp``,
       ``cfg.mag_shift``
   * - ``points``
     - ``lr_stream_if.sink`` of ``point_t``
     - Points from the segment buffer
   * - ``ref_entries``
     - ``lr_stream_if.sink`` of ``point_word_t``
     - Reference entries from the DMA prefetch FIFO, one per point, only
       when ``desc.divide`` is set
   * - ``out``
     - ``lr_stream_if.source`` of ``norm_point_t``
     - To the stream fork (trace packer and derivative filter)
   * - ``fit_word``
     - ``point_word_t`` output
     - The word ``z2`` of the point on ``out``, valid with ``out.valid``,
       for the circle fit

The parameter ``NUM_SLOTS`` is kept for the common unit parameter list. The
slot fields pass through unchanged.

Operation
---------

A point is taken in a cycle where the job is active, ``halt`` and reset are
low, the buffer has credit, and, with division on, a reference entry is
valid. The point and its reference are then taken together. With division
off the reference stream is never read. Both ``ready`` outputs depend only on
the other stream's ``valid``, the credit and the job signals.

The buffer holds 64 points. A point counts against the credit from the cycle
it is taken until it is handed out, so the pipeline never has to stop and
nothing it computes is lost. The point's own fields are written into a
metadata RAM when it is taken, and the arithmetic result into a result RAM
when it leaves the pipeline. Both RAMs are ``lr_ram_2p`` (64 x 116 and
64 x 89 bits) and are read together into a four-entry flop stage that drives
``out``.

The pipeline runs these steps in order. Steps on the same line run side by
side.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Point path
     - Reference path
   * - 1
     - Input register
     - Input register (the unit reference when division is off)
   * - 2
     - Alignment of the point, ramp multiply
     - Alignment of the reference
   * - 14
     - Quarter-turn step and 14 CORDIC iterations, one per stage, the last
       sum unregistered
     - Squared magnitude, clamp compare, reciprocal seed and Newton-Raphson
       step, reference scaled by the inverse CORDIC gain
   * - 4
     - Complex multiply by the conjugate reference, from the operand
       registers that hold the last CORDIC sum
     -
   * - 3
     - Scaling by the reciprocal
     -
   * - 3
     - Block floating-point renormalization
     -
   * - 17
     - 12 vectoring CORDIC iterations (one per stage), gain correction,
       fixed-point conversion, rounding over two stages
     -

Every multiplier is the shared pipelined multiplier ``lr_mul``. It loads
its operands into registers of its own, which synthesis keeps apart, so no
register outside drives more than one product array. The next stage
registers the partial products, each of an operand part of at most 12 bits
and its sign or zero bit by another such part, and the third stage their
sum, built as one adder tree with a single carry chain. Where an operand
register of the old design fed only the multiplier, the multiplier now takes
that register's input, so the latencies are unchanged: the ramp multiplier
loads the point's frequency beside the input registers and the cable delay
from the job, the reciprocal's error multiplier loads the seed straight from
its table, and its refinement multiplier loads the correction and the last
stage of the seed's wait. The complex multiply is four such multipliers,
whose operand registers hold the last CORDIC sum and the last stage of the
conjugate reference's wait, and a fourth stage that adds each pair of
products. The squared magnitude of the reference is the sum of two squares,
added in the stage that aligns it, as the only adder after the product
registers.

Each CORDIC iteration adds and subtracts whole words, with the direction
taken from the sign of the previous stage's result. Every add of both
CORDICs is split into a lower and an upper half (``lr_norm_split_add``). The
upper half is formed for both carries and picked by the carry of the lower
half, and the three partial sums are kept as written, so no carry chain spans
the word. Each stage also registers its own copies of the direction bit, one
for each half of each word, so that no single register drives a whole word.
Neither change adds a stage.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

With an empty buffer and ``out.ready`` high, a point taken in cycle ``c``
appears on ``out`` in cycle ``c + 47``. With ``out.ready`` held high the unit
takes and hands out one point every cycle without a stall. When ``out`` is
held off, 64 points are taken before ``points.ready`` drops.

Timing
~~~~~~

We time the unit in the full-chip synthesis (``make synth``) at the slow
corner (1.08 V, 125 C) with the 10.42 ns clock, by the static timing of the
unplaced netlist (ideal clocks, wires estimated from the area, no repair).
Synthesis builds the netlist for a shorter period of its own (7.0 ns) and
trades every bit of slack that its own layout estimate shows for area, so an
add that it may build as one ripple chain across a word ends up late in the
static timing. The carry select above bounds the CORDIC's chains.

Neither build has a failing endpoint in the unit on this version, and the
CORDIC stages (``u_vector``, ``u_rotate``) and the gain correction have
more than 1 ns to spare. The latest paths run from an operand register into
a partial product array:

.. list-table::
   :header-rows: 1

   * - Multiplier
     - Large build
     - Small build
   * - Scaling by the reciprocal (``u_scale_i``, ``u_scale_q``)
     - +0.42 ns
     - +0.45 ns
   * - Reciprocal refinement and error (``u_recip``)
     - +0.48 ns
     - +0.71 ns
   * - Complex multiply (``u_cmul``)
     - +0.81 ns
     - +0.58 ns
   * - Squares of the reference and threshold (``u_divisor``)
     - +0.85 ns
     - +0.56 ns
   * - Ramp (``u_ramp``)
     - +0.80 ns
     - +0.95 ns

Before the shared multiplier, five of these missed the clock in the large
build by 0.42 to 1.00 ns and in the small build by up to 0.34 ns. No layout
of the unit has been run.

Numeric rules
-------------

A point word is ``(mant_i + j mant_q) 2^exp`` with signed 24-bit mantissas
and a signed 8-bit exponent. ``F`` is the point's frequency word, read as
signed.

Delay rotation
~~~~~~~~~~~~~~

The ramp angle is ``theta = ((F * delay) >>> 8) mod 2^32`` in turns times
2\ :sup:`32`, computed exactly. The point is rotated by
``e^{+j 2 pi theta / 2^32}``. The nearest quarter turn is applied exactly
and the CORDIC covers the rest, which leaves a phase error of about 0.007
degrees.

The circle fit works on ``z1`` and needs it within 0.005 dB and 0.02
degrees of the double-precision rotation. With division off the magnitude
error comes only from truncations: the CORDIC's four guard bits over 14
iterations, the inverse gain of the unit reference (23 bits), the dropped
bits of the complex product and the renormalization, each below
2\ :sup:`-21` of the value. The rotation therefore stays as it is. A
simulation of the unit alone with 24,000 random points (mantissas of 1 to
24 bits, random exponents and frequency words, eight random delays, both
trace modes) gave at most 0.000005 dB and 0.0070 degrees for ``fit_word``
against the double-precision rotation.

Division and clamp
~~~~~~~~~~~~~~~~~~

With ``desc.divide`` set, ``z2 = z1 conj(r) / max(|r|^2, T^2)`` with
``T = clamp_mant 2^clamp_exp`` (``clamp_mant`` unsigned). The compare
``|r|^2 < T^2`` is exact on the integers, so a reference exactly at the
threshold is not clamped. A clamped point gets the ``clamp`` flag and is
divided by ``T^2``. Special cases:

- A zero reference gives ``z2 = 0``. It is flagged when ``T`` is not zero.
- With ``clamp_mant = 0`` nothing is clamped.
- The flags of the reference entry are ignored.

The reciprocal is seeded from a 128-entry table (the seven bits below the
leading one of the denominator mantissa, 10-bit seeds at the interval
centres) and refined by one Newton-Raphson step, which leaves a relative
error below 2\ :sup:`-15`. With division off the reference stands in as
exactly one and the reciprocal as exactly one, so ``z2 = z1``.

Output word
~~~~~~~~~~~

With ``desc.trace_normalized`` set, the word is ``z2`` in block floating
point. The mantissas are truncated toward zero so that the larger magnitude
lies in [2\ :sup:`22`, 2\ :sup:`23`). A zero result is all zero, exponent
included. An exponent beyond the 8-bit range is clipped to 127 or -128 and
the mantissas keep the direction of ``z2``. Without ``trace_normalized`` the
mantissas and exponent of the input word pass unchanged. In both cases the
flags are the input point's flags with ``clamp`` ORed in.

``fit_word`` always carries ``z2`` in the same format and with the same
flags, whatever ``desc.trace_normalized`` selects. A track job never
divides, so there it is the delay-removed point ``z1``. It is read from the
same buffer entry as ``out``, so it adds no latency.

Magnitude
~~~~~~~~~

``mag = sat32(round(|z2| 2^(24 - mag_shift)))``, rounded half up, from the
renormalized mantissas and the unclipped exponent. Values of 2\ :sup:`32`
or more read 0xFFFFFFFF and a zero result reads 0. The magnitude carries the
relative error of the word plus less than 2\ :sup:`-20` from the vectoring
CORDIC and its gain correction.

Halt, reset and start
---------------------

``halt`` clears the pipeline's valid bits, the buffer pointers, the credit
and the output stage at the next clock edge, so ``out.valid`` is low from
the cycle after the halt and the next job starts empty. No input is taken in
the halt cycle. Reset does the same. ``points.ready`` and ``out.valid`` are
masked by ``rst_n``, so nothing is taken or handed out in the first cycle
of a reset.

The square of the clamp threshold follows the configuration through five
register stages. The first point of a job must come at least five cycles
after ``start``. The sweep sequencer cannot deliver one sooner, and the
checker asserts it.

Checker
-------

``lr_normalizer_checker`` is bound to the unit. It checks the valid and ready
rules on ``points`` and ``out``, that a reference entry is taken exactly with
a point when dividing, that nothing is taken outside a job or before the
threshold settled, the credit bounds, that no RAM word is read and written in
one cycle, that the output stage never overflows, that ``clamp`` only occurs
with division, that every nonzero renormalized result lies in
[2\ :sup:`22`, 2\ :sup:`23`), and that ``fit_word`` carries the flags of
the point on ``out`` and, with ``trace_normalized`` set, its word.

The divisor decides on every cycle, with or without a point, so its clamp
output is checked only where a point sits at its stage, eight cycles after
the point was taken, against the divide bit that the point was taken with.
Between jobs the divisor keeps working on the last word of the reference
input, and in the first five cycles of a job it still uses the previous
job's divide bit. Those decisions belong to cycles before the start, when
the pipeline is empty, so they reach no point.

Verification
------------

The unit testbench (``dv/tests/normalizer``) drives the unit through a
flat-port wrapper and compares every output with a double-precision NumPy
model written from the rules above. It runs for ``NUM_SLOTS`` of 16 and 8,
under both simulators of the flow. The stimulus has random mantissa lengths
(8 to 24 bits) and exponents, S21 from -60 dB to 0 dB at random phases,
random delays, zero, near-zero, at-threshold and largest references, zero
points, random input flags, both division modes and both trace modes, with
random gaps on both inputs and random backpressure on the output.

Metadata, flags, the clamp decision, raw words and the normalization rule of
the word are checked exactly. The normalized word must be within the
specification's 0.05 dB and 0.2 degrees of the model, and the magnitude
within one step or 0.05 dB of the exact value.

.. list-table:: Results (fixed seeds)
   :header-rows: 1

   * - Test
     - What it covers
     - Result
   * - ``random_jobs``
     - Eight jobs of 250 points over all modes, gaps and backpressure
     - Pass, word error at most 0.00017 dB and 0.0070 degrees
   * - ``accuracy_over_60db``
     - 1,200 divided points over 60 dB at full rate
     - Pass, word error at most 0.00017 dB and 0.0070 degrees,
       magnitude error at most 0.0021 dB above 2\ :sup:`10`
   * - ``full_rate``
     - 300 points with no gaps and no backpressure
     - Pass, 300 points in 347 cycles, no input stall
   * - ``credit_fill``
     - Output held off until the credit runs out, then drained
     - Pass, 64 points taken, first result 47 cycles after its point
   * - ``halt_and_reset_mid_stream``
     - Halt and reset with points in flight, then a new job
     - Pass
   * - ``exponent_limits``
     - Results beyond the exponent range
     - Pass

The RAM wrapper's own bound checker is not part of the unit test run,
because its address range rule fails for every address of a RAM whose depth
is a power of two. The normalizer checker covers read and write collisions
on its two RAMs instead.
