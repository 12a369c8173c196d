Derivative filter
=================

``lr_deriv_filter`` turns each slot's magnitude sequence from the normalizer
into a Savitzky-Golay first derivative for the dip detector. Points of several
slots arrive interleaved, step major, so the filter keeps the recent taps of
every slot in flops and works on one point per cycle. Each point that
completes a window produces one output point for the window's centre.

Numeric definition
------------------

Let ``m[0..P-1]`` be the magnitudes of one slot in arrival order and ``h``
the half width, taken from ``cfg.sg_half_taps``. Values below 2 are used as 2
and values above 7 as 7. For every centre ``n`` with ``h <= n <= P-1-h``::

   d[n] = saturate32( floor( sum_{k=1..h} c_k * (m[n+k] - m[n-k]) / 2^15 ) )

The coefficients ``c_k`` are signed Q1.15 values from ``cfg.sg_coef[k-1]``.
The magnitude differences are taken at 33 bits, the sum at full width, and
the shift is arithmetic, so the division rounds towards minus infinity.
Saturation clips to the signed 32-bit range.

The point for centre ``n`` is emitted when ``m[n+h]`` arrives. It carries:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``mag``
     - magnitude of the centre point, except for the first centre of a
       slot's data (``n = h``), which carries ``min(m[0..h])``
   * - ``flags``
     - point flags of the centre point
   * - ``deriv``
     - ``d[n]``
   * - ``step``
     - step index of the newest point minus ``h`` (modulo 2^10)
   * - ``freq``
     - frequency word of the newest point minus ``h * desc.step`` (modulo 2^32)
   * - ``slot``, ``slot_pos``
     - those of the newest point
   * - ``last``, ``sweep_last``
     - those of the newest point, so ``last`` marks the slot's last centre
   * - ``stitch``
     - 1 when the newest point belongs to a stitch pass

A slot that ends with fewer than ``2h+1`` points cannot form a centre. Its
last point then produces one end marker with ``deriv = 0`` and the newest
point's own magnitude, flags, step and frequency, so the detector still sees
the slot's end and the sweep's end.

The quadratic-fit first-derivative weights are ``c_k = k / (2 * sum j^2)``.
In Q1.15 they are:

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - ``h``
     - taps
     - ``c_1`` to ``c_h``
   * - 2
     - 5
     - 3277, 6554
   * - 3
     - 7
     - 1170, 2341, 3511
   * - 4
     - 9
     - 546, 1092, 1638, 2185
   * - 5
     - 11
     - 298, 596, 894, 1192, 1489
   * - 6
     - 13
     - 180, 360, 540, 720, 900, 1080
   * - 7
     - 15
     - 117, 234, 351, 468, 585, 702, 819

Structure
---------

- An ``lr_pacer`` at the input keeps points of one slot at least 32 cycles
  apart, so the per-slot tap update never meets an older point of the same
  slot in the pipeline.
- Each slot has 14 taps of magnitude and flags in flops, plus a count of the
  points seen, saturating at ``2h+1`` so that the first centre is known.
  Both are read in parallel when a point is accepted. The count is cleared
  at ``job.start`` and after the slot's last point.
- The minimum of ``m[0]`` to ``m[h]`` for the first centre is a four-level
  tree over the taps, one level per stage from stage 2 to stage 5, is held
  for one more stage and replaces the centre magnitude in stage 7.
- The pipeline has nine register stages: tap capture, tap selection,
  differences, three product stages and a three-level adder tree with one
  adder per stage. The shift and saturation feed an 8-entry output queue.
- The half width is decoded once into a one-hot select, and the taps are
  picked with an AND-OR. The subtraction has its own stage because the
  select lines fan out to every tap.
- Each tap's 33 x 16 bit product is the shared pipelined multiplier
  ``lr_mul``. Its operand registers take the difference and the coefficient
  in the first product stage, so the difference register drives one product
  array only. The second stage registers six partial products, a 12-bit
  part of the difference by a 9-bit part of the coefficient, each with its
  sign or zero bit, and the third their sum, as one adder tree with a single
  carry chain.
- The coefficients hold still for the whole job, so their operand copies
  lag the configuration by a cycle, long before the first point.
- The pipeline never stalls. Every point that will produce an output takes
  one credit of the output queue when it is accepted and returns it when
  its output leaves the queue, so input ready falls when eight outputs are
  in flight or queued.

The output appears 10 cycles after the point that completes the window is
accepted, when the queue is empty. Because a credit is held for eleven
cycles, the filter sustains eight points in eleven cycles. The input rule
of at most one point per slot every 32 cycles is the tighter limit in
practice.

The three product stages are the multiplier's own. Their timing in
``make synth`` is given in *Sample path*, section *Timing*, with that of the
other multipliers.

Errors and flush
----------------

``job.halt`` clears the pacer, the pipeline valids, the credit count and the
output queue in the cycle after it is seen. The tap counts are cleared by
``job.start``, as are the head window counts and the stitch pass, so a
halted sweep leaves nothing for the next job. The filter takes points only
while ``job.active`` is high.

Comb stitch pass
----------------

In a comb search each slot measures its own sub-band, and sub-band ``k+1``
starts one step above the end of sub-band ``k``. A dip on that boundary
would reach the filter in two halves, so the filter runs a stitch pass that
continues every sub-band through the start of the next one. The pass runs
when ``desc.kind`` is a search, ``desc.comb`` is set and the slot mask holds
at least two slots. Slots take positions ``0`` to ``K-1`` in ascending slot
order.

- The first 64 points of every slot (magnitude and flags) are written to a
  head window as they are accepted. The window is single-port RAM in banks
  of four slots (256 x 40 bits each), because it is written only by the live
  sweep and read only by the pass after it.
- In the live stream, the last point of every sub-band but the top one is
  not an end. The filter keeps its taps, emits no ``last`` and no end
  marker, and passes no ``sweep_last`` at all.
- After the point with ``sweep_last`` is accepted, the input closes and the
  pass feeds rows ``j = 0`` to ``L-1`` with ``L = min(desc.points, 64)``.
  Row ``j`` holds one point for every position ``k`` from 0 to ``K-2``, in
  that order. The point belongs to the slot at position ``k`` and carries
  head entry ``j`` of the slot at position ``k+1``. Its step and frequency
  word count on from the slot's previous point (step plus 1 modulo 2^10,
  frequency plus ``desc.step``), so they continue the sub-band's own grid.
- The points of row ``L-1`` are the ends of their slots (``last``), and the
  one at position ``K-2`` ends the sweep (``sweep_last``).

The pass points go through the same pacer, so a row takes at least 32
cycles. The centres of the pass cover the last ``h`` points of sub-band
``k`` and the first ``L-h`` points of sub-band ``k+1``, all tagged
``stitch``. Track windows and single-tone sweeps are never stitched.

Re-search windows are measured after the sweep, in the same job, with the
input ``windows_on`` high from the first window point until the job ends.
While it is high the filter treats the job as unstitched. No stitch pass
starts, although every window ends with ``sweep_last``, and each window's
``last`` and ``sweep_last`` pass through unchanged, also in a comb search.
The first window point must come after the sweep's stitch pass has ended.

Verification
------------

The derivative filter is tested chained with the dip detector (see
``dip_detect.rst``), including comb searches with a stitch pass. Every
derivative point is compared bit for bit with a Python model of the
definition above, and every interior value is also
compared with SciPy's ``savgol_filter`` (window ``2h+1``, quadratic,
``deriv=1``). The allowed difference from SciPy is one count for the floor
plus the coefficient rounding error times the magnitude differences. In the
seeded run 57,552 points (16 slots) and 55,496 points (8 slots) stayed
within that bound. The largest difference was 176 counts on magnitudes near
2^24.
