Circle fitter
=============

The circle fitter (``lr_circle_fit``) fits every window of a fit job to the
notch resonator model of *Interface specification*, section *Circle fit*.
It watches the normalizer's output stream and never stalls it. A window
store keeps the delay-removed points of a window, a datapath runs the fit
over the stored window, and a result table holds the latest fit of each
slot for the tracker's FIT records.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Block
     - Function
   * - ``lr_fit_store``
     - Two banks of 1,024 x 64 bits (``lr_ram_sp``). Writes the points of a
       window, conjugated for the lower sideband, ORs their flags, finds the
       largest exponent and presents the stored window. Streams passes over
       it in RF order at the common scale.
   * - ``lr_fit_datapath``
     - The numerics, described below
   * - ``lr_fit_results``
     - One ``fit_result_t`` per slot in flops, cleared to ``no result`` at
       reset and job start, read by the tracker one cycle after its address

The store writes one window while the datapath fits the other, so a window
that ends less than one fit time after the previous one is not lost. A
halt, a job start and reset drop the windows of both blocks, and an
interrupted window is never fitted. The unit is idle when neither the store
nor the datapath is busy.

Window store
------------

Each bank is one ``lr_ram_sp`` of 1,024 x 64 bits on the single-port macro.
Entry ``k`` of a window, in step order, is written at address ``k`` in the
cycle after its point is taken. A word holds ``mant_i`` (24 bits), ``mant_q``
after the conjugation for the lower sideband (25 bits, because the conjugate
of -2\ :sup:`23` needs one more bit) and the exponent. Bits 63:57 are zero.

- A point of step 0 of a fit job takes a free bank. A bank whose
  ``window_done`` comes in that same cycle counts as free.
- The window's record is completed with its last point: ``N`` counted,
  ``scale`` the largest exponent of its ``fit_word`` values, ``flagged`` the
  OR of ``adc_over``, ``gap``, ``unlock``, ``clamp`` and ``flagged`` of the
  stream points, ``first_freq`` the frequency of step 0 and ``reversed`` the
  sideband bit XOR bit 31 of the step.
- The window kind comes from two bits per slot and job (a window seen, a
  window of ``2P`` seen), which give kinds 0 to 3.
- ``window_valid`` rises in the cycle after the last point and is held until
  ``window_ready``. It is offered only while no window is being fitted, and
  of two waiting windows the older goes first.

A pass may be requested in the cycle of acceptance. Its reads run over RF
position ``t`` from 0 to ``N - 1`` (only 0 and ``N - 1`` for the two-entry
pass), at address ``N - 1 - t`` when the window is reversed. The first
``pass_valid`` comes exactly 4 cycles after ``pass_start`` and the entries
follow one per cycle with no gap, ``last`` on the final one. The next pass
may be requested in the cycle of the last entry. Each bank's read data is
registered before the bank is chosen, because the macro's output arrives
late in the cycle.

An entry is converted to the common scale as it is read: ``x`` is
``mant_i`` times 2\ :sup:`6`, shifted right arithmetically by
``scale - exp``, and ``y`` likewise. A difference of 31 or more leaves only
the sign. ``y`` saturates to 2\ :sup:`29` - 1 in the one case that
overflows.

A halt, a job start, the end of a job and reset free both banks and clear
the pass pipeline and the kind bits. The RAM contents are never cleared,
because an entry is always written before it is read. The store is busy
while either bank is not free, and the unit's ``idle`` is
``!store_busy && !datapath_busy`` without a register. The store stays busy
through the cycle of ``window_done``, so ``idle`` is low from the cycle
after a window's first point until its result is in the table.

The result table holds ``NUM_SLOTS`` results of 365 bits in flops. A result
in a halt cycle, or for a slot at or above ``NUM_SLOTS``, is ignored. The
read port is registered, and a slot at or above ``NUM_SLOTS`` reads as
``no result``.

Datapath
--------

``lr_fit_datapath`` accepts one stored window at a time and asks the store
for four passes over it. Each full pass delivers one entry per cycle in RF
order. Between the passes a small floating-point sequencer does the
arithmetic that runs once per window.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Phase
     - Work
   * - Mean pass
     - Sums of ``x`` and ``y``, and the larger of the two coordinate ranges
   * - Mean arithmetic
     - ``1/N`` (reciprocal and one Newton-Raphson step), the mean rounded
       to 8 fraction bits, the shift ``q`` of the centred coordinates
   * - Moment pass
     - ``u``, ``v`` about the rounded mean, shifted right by ``q + 8``, and
       the sums ``Suu``, ``Svv``, ``Suv``, ``Suw``, ``Svw``
   * - Centre arithmetic
     - ``D``, the ``degenerate`` test on ``D``, the centre ``zc``, rounded to
       8 fraction bits for the next passes
   * - Angle shift
     - The shift of the angle passes from the span and the centre's distance
       from the mean
   * - End pass
     - Angles of the first and last entry, the reference angle ``theta_r``,
       and the first entry's radius ``r_0``
   * - Angle pass
     - ``r_k`` and ``theta_k`` by the vectoring CORDIC, the sums of
       ``r_k - r_0`` and of its square, and the first crossing and crossing
       count of each level
   * - Closing arithmetic
     - Radius, residual, the ``degenerate`` test on ``r``, crossing
       positions, closed form, ``f0``, ``Ql``, ``P``, ``d``, ``|Qc|``,
       ``phi``, ``Qi``
   * - Report
     - Statuses, zeroed fields, rounding and saturation to the record
       formats, then ``result_valid`` with ``window_done``

A flagged window goes straight to the report. A window that fails the
determinant test skips the end and angle passes.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Port
     - Type
     - Use
   * - ``job``
     - ``lr_job_if.unit``
     - ``start``, ``halt``, ``desc.step``, ``cfg.lo_freq``,
       ``cfg.fit_residual_limit``
   * - ``window_valid``, ``window_ready``, ``window``
     - ``fit_window_t``
     - Stored window. ``window_ready`` is high only when the datapath is
       idle and no halt or start is present
   * - ``pass_start``, ``pass_ends``
     - outputs
     - One-cycle pass request, with ``pass_ends`` for the two-entry pass
   * - ``pass_valid``, ``pass_point``
     - ``fit_point_t``
     - Pass entries. The datapath counts them, ``N`` or 2 per pass
   * - ``window_done``
     - output
     - One cycle, in the cycle of ``result_valid``
   * - ``result_valid``, ``result_slot``, ``result``
     - ``fit_result_t``
     - One result per accepted window, never after a halt
   * - ``busy``
     - output
     - From the cycle after acceptance through the cycle of
       ``window_done``

Fixed-point formats
~~~~~~~~~~~~~~~~~~~

A pass coordinate has 30 bits, the mantissa at the common scale with 6
fraction bits (a coordinate unit is 2\ :sup:`E - 6`). The passes keep all
their sums exact in integers.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Sum
     - Bits
     - Terms
   * - ``sum x``, ``sum y``
     - 41
     - Coordinates, up to 2\ :sup:`29` each
   * - ``Suu``, ``Svv``, ``Suv``
     - 58
     - Products of 24-bit centred coordinates
   * - ``Suw``, ``Svw``
     - 62
     - 24-bit centred coordinate times ``(u^2 + v^2) >> 20`` (29 bits)
   * - ``sum (r_k - r_0)``
     - 37
     - 27-bit signed difference of gain-scaled radii
   * - ``sum (r_k - r_0)^2``
     - 62
     - Its square

Every width holds 1,024 full-scale terms, and the checker keeps a wider copy
of each sum to show it. The radii are summed less the first entry's radius
because the residual's variance is the difference of the two sums' terms,
and taken about ``r_0`` both terms stay small. The centred coordinate of the moment pass is
``(x 2^8 - m8) >> (q + 8)``, where ``m8`` is the rounded mean and
``q = max(bits(span) - 22, -8)``, so the window's span stays below
2\ :sup:`22` and a centred coordinate below 2\ :sup:`23`. The shift is
never to the left, so a small window keeps 8 fraction bits instead of
being scaled up. The third moments drop the 20 low bits of
``u^2 + v^2``, which are below 2\ :sup:`-22` of the largest term.

The end and angle passes centre the points on the rounded centre with a
shift of their own, found the same way from the span plus the larger
coordinate distance between centre and mean. A short arc far from
resonance has its centre far outside the points, and its radius then keeps
the CORDIC's full width. The result is held within +-(2\ :sup:`24` - 1),
which the rule never reaches.

Angles are turns times 2\ :sup:`32` throughout, so ``wrap`` is the
two's complement wrap of a 32-bit difference and ``phi`` is already in
its record format. The reference angle is
``theta_0 + (theta_last - theta_0) / 2`` with the top bit inverted.

Vectoring CORDIC
~~~~~~~~~~~~~~~~

The angle pass and the sequencer share one ``lr_fit_vector``: a quadrant
fold, ``lr_norm_vector`` with 20 iterations and its angle output, and the
unfold into a full turn. It takes one vector per cycle and answers 22 cycles
later. The last iteration leaves at most atan(2\ :sup:`-19`), 1.9 x
10\ :sup:`-6` rad, of angle, and the magnitude carries the gain 1.64676,
which the sequencer divides out. The normalizer's instance keeps its 12
iterations and has no angle pipeline.

Crossings
~~~~~~~~~

The angle pass compares each relative angle ``psi`` with the one before it
in RF order, for all three levels in one cycle. A pair that is half a turn
or more apart crosses nothing. The first crossing of each level keeps
``t``, ``psi_a - L`` and ``psi_a - psi_b`` (33 bits each), and a two-bit
count saturates at two for ``ambiguous crossing``. The sequencer
interpolates ``p = t + (psi_a - L) / (psi_a - psi_b)``.

Sequencer
~~~~~~~~~

``lr_fit_seq`` runs a fixed program of 167 operations in three segments,
held in ``lr_fit_pkg``. A value has a 32-bit two's complement mantissa and a
12-bit exponent, and is kept normalized. There are 32 floating-point
registers and 16 fixed-point result registers.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Unit
     - Cycles
     - Operation
   * - ``lr_fit_fmul``
     - 4
     - Product through a 32 x 32 ``lr_mul`` with parts of at most 10 bits,
       normalized by one or two bits
   * - ``lr_fit_fadd``
     - 4
     - Order, align and add, count the leading sign bits, normalize. Also
       the ``<= 0`` compare that sets
       a flag
   * - ``lr_fit_fload``
     - 4
     - A 64-bit signed integer (a sum, a crossing, a descriptor field or a
       constant) times a power of two
   * - ``lr_fit_fstore``
     - 4
     - Rounded (halves up) and saturated 48-bit integer of a value times a
       power of two
   * - ``lr_fit_fsqrt0``
     - 4
     - First guess of a square root, within 25%
   * - ``lr_fit_frecip``
     - 9
     - Reciprocal through ``lr_norm_recip``, within 2\ :sup:`-16`
   * - Vectoring
     - 27
     - Magnitude and angle of a pair of values through the shared CORDIC
   * - Rotation
     - 17
     - Cosine and sine of the resonance angle through ``lr_norm_rotate``

Operations issue in order, one per cycle. A register that waits for a
result blocks its readers and writers, and the reciprocal reserves its
write cycle when it issues, so that no four-cycle result lands in the same
cycle. The vectoring and rotation operations wait until nothing is in
flight. The program order interleaves independent chains (the three
crossings, the square root and the closed form) so that most reciprocals
overlap other work.

The pipeline is cut for the clock in these places:

- The operation at ``pc`` is held decoded in a register, which is loaded
  from the program at ``pc + 1`` whenever ``pc`` moves on. The program's
  decode therefore never precedes a register file read.
- A vectoring holds its two operands in its first cycle and aligns them to
  the CORDIC's input in the next, when ``borrow`` rises. This cycle makes
  the vectoring one cycle longer than the CORDIC alone.
- The vectoring's magnitude is converted to a value in the cycle before
  its write. The rotation's two outputs are registered and converted in the
  two cycles before theirs, which lie inside its wait.
- The adder counts the leading sign bits of its sum a cycle before the
  normalizing shift, so only the shift lies before the register file's
  write. Every leading sign count of the fit finds the first byte that
  holds a bit unlike the sign before the bit within it.
- The sequencer's multiplier and the report's ``f0`` multiplier cut their
  32-bit operands into parts of at most 10 bits, and the third moments'
  multipliers into parts of at most 9 bits.
- The report forms ``phi`` in a register that runs freely on the settled
  results, a cycle ahead of its capture.

The square root of the residual takes three Newton steps from the first
guess. ``1/N`` gets one Newton step, because the residual subtracts two
terms that both carry it. Every other reciprocal is used as it comes.

The resonance angle ``theta_r - 2 atan(e)`` is formed in fixed point from a
vectoring of ``(1, e)``, and the rotation of 2\ :sup:`22` by it gives its
cosine and sine. ``P`` follows from them, its magnitude and angle come from
a second vectoring, ``phi`` is ``theta_res + pi - arg(P)``, and
``cos(phi)`` is ``-(c Re P + s Im P) / |P|``. ``f0``'s word is
``F_0 + n step`` modulo 2\ :sup:`32` through one more ``lr_mul`` in the
report.

Cycle budget
~~~~~~~~~~~~

Cycles of each phase, measured in the simulator with the store answering
a pass 4 cycles after ``pass_start``. The total counts from the cycle the
window is presented.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Phase
     - N = 32
     - N = 1,024
   * - Acceptance
     - 1
     - 1
   * - Mean pass (request, entries, drain)
     - 38
     - 1,030
   * - Mean arithmetic
     - 40
     - 40
   * - Moment pass
     - 47
     - 1,039
   * - Centre arithmetic
     - 46
     - 46
   * - Angle shift
     - 6
     - 6
   * - End pass
     - 36
     - 36
   * - Angle pass
     - 66
     - 1,058
   * - Closing arithmetic
     - 273
     - 273
   * - Report
     - 5
     - 5
   * - Total
     - 558
     - 3,534
   * - Limit ``4 N + 512``
     - 640
     - 4,608

Without the ``3 N`` cycles of entries the total is 462 cycles, and it
changes by 4 for every cycle of store latency. That leaves the store 82
cycles at ``N = 32``. The checker allows
the datapath ``4 N + 504`` cycles from acceptance.

The other phases were not measured again after the vectoring gained its
alignment cycle. The closing arithmetic holds both vectorings, and the
fit's end moved by exactly 2 cycles at every ``N`` from 32 to 1,024 in the
testbench, so its row and the total carry those 2 cycles.

Accuracy
~~~~~~~~

The sums are exact, so the errors come from the rounded mean and centre
(below 2\ :sup:`-22` of the span), the dropped low bits of
``u^2 + v^2``, the CORDIC (1.9 x 10\ :sup:`-6` rad and the radius's integer
truncation), the rotation's 14 iterations (1.2 x 10\ :sup:`-4` rad on the
direction of ``P - zc``, which reaches ``arg(P)`` at most ``d / 2`` times),
and the reciprocal's 2\ :sup:`-16`. None of them comes near the targets of *Fit
accuracy*. The residual has no target. Its error stays below 5 x
10\ :sup:`-6`, mostly from the centre's own error of about 10\ :sup:`-5` of
the radius.

We compared the datapath with a double-precision evaluation of the
formulas of *Circle fit* on the same pass coordinates, in a scratch
testbench under Verilator, for 800 random windows of 32 to 1,024 points,
``Ql`` from 5,000 to 50,000, ``d`` from 0.2 to 0.9, ``|phi|`` up to 0.5 rad,
both sidebands, both step signs, full-scale and near-zero mantissas, mixed
exponents and no noise or 0.1% noise. Every status agreed, and one window
with an ambiguous crossing was left out of the figures. The worst errors
were:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Field
     - Worst error
     - Target
   * - ``f0``
     - 3.7 x 10\ :sup:`-4` step
     - 0.01 step
   * - ``Ql``
     - 1.6 x 10\ :sup:`-5`
     - 0.1%
   * - ``|Qc|``
     - 4.7 x 10\ :sup:`-5`
     - 0.1%
   * - ``d``
     - 3.7 x 10\ :sup:`-5`
     - 0.03%
   * - ``phi``
     - 0.003 degrees
     - 0.02 degrees
   * - ``1/Qi``
     - 3.5 x 10\ :sup:`-5` / ``Ql``
     - 0.001 / ``Ql``

A second run of 900 windows (with 1% noise and ``LO_FREQ`` zero among
them) compared the results with an independent model of the
fit on the same point words. Every status and every zeroed field agreed,
no target was exceeded, the radius and centre were within 8 units of their
mantissas and the residual within 4.6 x 10\ :sup:`-6`.

Directed cases ran as well: a flagged window, windows that fail either
degenerate test, a window with no crossing, ``LO_FREQ`` zero, a halt in the
moment pass and in the closing arithmetic followed by a clean window, and
full-scale windows of 1,024 points in all four sideband and step
directions with the checker bound. A copy of the design with a
second-moment sum 12 bits too narrow made the checker's overflow assertion
fail, as it should.

The fitter's unit testbench ran under the simulator on a scratch copy of the tree with the window store and this
datapath together, before the branches were merged. All 9 functional items
and all 3 target items passed in both builds (24 runs). Its model item saw
at most 2.2 x 10\ :sup:`-5` on ``d``, 2.4 x 10\ :sup:`-5` step on ``f0``
and 0.0025 degrees on ``phi``, its seeded item 0.5% on ``Ql`` and ``|Qc|``
and 0.0011 linewidth on ``f0``, and its noise item had 60 of 60 cases
within 2%.

Synthesis of the datapath alone at the slow corner (1.08 V, 125 C) met the
clock with 1.37 ns of slack. The worst paths are the step's magnitude, from
the descriptor input, and the centre's distance in the angle shift step.
It has about 96,300 cells and 11,500 registers (1.37 mm\ :sup:`2` of cell
area). The layout was not run.

Before the pipeline cuts of *Sequencer*, the whole block's synthesis missed
the clock in both builds. Its latest path ran from ``pc`` through the
program and the register file to ``borrow_x``, and in the large build 234
endpoints failed from the rotation's output into the register file. With
the cuts, ``make synth`` on commit 6112dae met the clock with +0.05 ns
(large) and +0.70 ns (small) of worst slack, outside the fitter. The
fitter's nearest endpoint had +0.37 ns in the large build, a third moment
multiplier's partial product, and none was within 1 ns in the small build.
The latest path of synthesis's own estimate lay in the feedback sequencer
in both builds.

Points to note
~~~~~~~~~~~~~~

- ``no LO frequency`` and ``Qi not positive`` are set only when the
  crossings are usable, because the quantities they describe are not
  computed otherwise.
- The rounded ``f0`` word needs ``n`` in 32 bits. A ``k0`` outside the
  window (a resonance beyond either end) is reported as computed.
- The end and angle passes hold the centre within four times the full
  scale of a mantissa. Only a nearly straight window has its centre
  farther out, and it fails on its crossings.
