Dip detector
============

``lr_dip_detect`` finds resonance dips in each slot's derivative stream and
sends one candidate per accepted dip. It arms when the derivative falls
clearly below zero, opens a window at the next negative-to-positive zero
crossing, and decides the window 32 points later. The decision measures
depth, prominence and half-depth width, interpolates the crossing to a
16-bit fraction of a step, and keeps the candidate if its prominence
passes the prominence threshold. The thresholds are either the host's
absolute settings or multiples of the slot's own measured noise level.
``lr_cand_record`` formats each candidate as a DIP record for the report
ring.

All rules below work on one slot at a time, on the points of that slot in
arrival order. Magnitudes ``m`` are unsigned 32-bit and derivatives ``d``
signed 32-bit, as the derivative filter delivers them. Point ``i`` is the
point being processed and ``i-1`` the slot's previous point.

Arming and crossing
-------------------

- The slot arms at a point with ``d[i] < -H``, where ``H`` is the
  hysteresis threshold of the point (see *Thresholds*), read as unsigned.
  With noise thresholds the slot does not arm before its noise level has
  24 updates (see *Noise level*).
- An armed slot has a crossing at point ``c`` when ``d[c-1] < 0`` and
  ``d[c] >= 0``. The first point of a slot's data never crosses.
- A crossing disarms the slot. The next crossing needs a new arming.

Window and decision
-------------------

A crossing opens a window that starts at point ``c``. Every later point of
the slot joins the window until the window is decided, which happens at the
first of these points:

- the 32nd window point (``c+31``), the normal decision,
- a point with a new crossing, which then opens its own window,
- the slot's last point (``last``).

The deciding point is part of the window. A crossing found at the slot's
last point is decided at once, with a window of that one point, after the
window it closed.

Levels
------

When the window opens, the detector uses the slot's history, which holds the
magnitudes of up to 32 points before ``c`` (fewer at the start of the data).
The shoulders follow the data's own topography, as SciPy's ``find_peaks``
defines the prominence of a peak: each side's maximum is taken only up to
the nearest point deeper than the dip.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Quantity
     - Rule
   * - ``min``
     - ``min(m[c-1], m[c])``
   * - ``left_max``
     - largest magnitude of the history entries from ``c-1`` backwards up to,
       and not including, the newest entry from ``c-4`` back with
       ``m < min``. When no such entry exists, the whole history
   * - ``level``
     - ``floor((left_max + min) / 2)``, the half-depth level
   * - ``right_max``
     - largest magnitude of the window points from ``c`` on, up to and not
       including the first window point from ``c+3`` on with ``m < min``,
       updated as they arrive. Window points after that point leave it
       unchanged
   * - ``depth``
     - ``floor((left_max + right_max) / 2) - min``, set at the decision
   * - ``prominence``
     - ``min(left_max, right_max) - min``, set at the decision

The three points on each side nearest the crossing (``c-3`` to ``c-1`` in
the history, ``c`` to ``c+2`` in the window) never stop a shoulder, even
when they lie below ``min``. Under noise the lowest point of a dip is often
one or two steps away from the derivative's crossing, and a stop there
would give a real dip a prominence of about zero. Such a dip's prominence
is taken against ``min``, so it comes out lower than ``find_peaks`` gives
at the lowest point, by the difference of the two points.

The candidate is accepted when ``prominence >= P``, with ``P`` the
prominence threshold of the deciding point (see *Thresholds*). ``left_max``
and ``right_max`` are at least ``min``, because ``m[c-1]`` and ``m[c]`` are
never below it. A small ripple on the shoulder of a deep dip has the deep
dip's points in its history or window, so its shoulders stop there and its
prominence stays at the ripple's own height.

The half-depth level is taken from the left shoulder only, because the right
shoulder is not known until the decision, while the level is needed as soon
as the window opens to follow the right edge point by point.

Half-depth width
----------------

Both edges of the dip are found where the magnitude crosses ``level``, with
a linear interpolation to a sixteenth of a step.

- Left edge. Search the history from the newest entry (``c-1``) backwards
  for the first point ``a`` with ``m[a] >= level``. The point ``b = a+1``
  after it is ``c`` itself when ``a = c-1``. The left edge lies at
  ``a + fl`` with ``fl = q4(m[a] - level, m[a] - m[b])``, or
  ``q4(m[a] - level, 0)`` when ``m[b] >= m[a]``. Such an ``a`` always exists,
  because ``left_max`` is in the history and ``left_max >= level``. We write
  ``k = c - a`` (1 to 32).
- Right edge. The first window point ``j`` with ``m[j] >= level`` marks it.
  The right edge lies at ``(j-1) + fr`` with
  ``fr = q4(level - m[j-1], m[j] - m[j-1])``, and ``r = j - c`` (0 to 31).
  For ``j = c`` the numerator is taken as 0 when ``level <= m[c-1]`` and the
  divisor as 1 when ``m[c] <= m[c-1]``. When no window point reaches the
  level, the right edge is the last window point, that is
  ``r`` is the window length and ``fr = 0``.
- Width in sixteenths of a step:
  ``width = max(0, 16*(r + k - 1) + fr - fl)``.

Here ``q4(x, y)`` is ``floor(16 * x / y)`` for ``x < y``, and 15 when
``x >= y`` (a zero divisor included).

Crossing fraction and frequency
-------------------------------

The crossing is interpolated between points ``c-1`` and ``c``::

   frac = q16(-d[c-1], d[c] - d[c-1])

with ``q16(x, y)`` equal to ``floor(65536 * x / y)`` for ``x < y`` and 65535
otherwise, so ``frac`` is 65535 when ``d[c] = 0``. The candidate's frequency
word is that of point ``c-1``, computed as ``freq[c] - desc.step``, and its
step index is ``step[c] - 1``. The dip frequency is
``freq + frac * desc.step / 65536``.

Start window
------------

The filter gives no derivative for the first ``h`` points of a slot's data,
so a dip there cannot arm the slot. To keep such a dip from going unseen,
the first derivative point of a slot's data (point ``s``, step ``h`` in the
slot's own numbering) opens a start window, unless it is also the slot's
last point. Its magnitude is ``min(m[0..h])`` instead of ``m[h]`` (see
*Derivative filter*), so the window's minimum covers the points before the
first centre.

A start window follows the rules of a crossing window, with these values:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Quantity
     - Start window
   * - ``min``
     - magnitude of point ``s``
   * - ``right_max``
     - largest magnitude of the window points from ``s`` on, up to and not
       including the first one from ``s+3`` on with ``m < min``, as for a
       crossing window
   * - ``left_max``
     - ``right_max`` at the decision, so ``depth = prominence = right_max - min``
   * - ``frac``, ``width``
     - 0
   * - frequency word, step
     - those of point ``s-1``, as for a crossing at ``s``

It is decided like any other window (32nd point, a crossing, or ``last``)
and accepted by the same prominence test. The candidate is always an edge
candidate. Its ``unreliable`` flag comes from the window points only, because
the flags of points 0 to ``h-1`` do not reach the detector. The start window
does not arm or disarm the slot. In a stitched comb, the start window of
every sub-band above the lowest lies in its first 32 steps, so it is dropped
like any other window there, and the stitch pass of the sub-band below sees
that part of the data whole.

Noise level
-----------

Every slot measures the noise of its own magnitudes during the sweep. The
level is reported in every DIP record and, with noise thresholds, sets the
slot's hysteresis and prominence thresholds. From the slot's third point on
(point index ``i >= 2``), each point gives

   ``a = min(|m[i] - 2 m[i-1] + m[i-2]|, 2^32 - 1)``

The slot keeps ``T``, 64 times the level (38 bits, unsigned), and ``n``,
the number of updates so far (0 to 64). A point with ``i >= 2`` updates the
level when ``n < 8`` or ``a <= floor(T / 16)`` (about four times the
level), both taken from the slot's state before the point. An update sets

   ``T = T + floor((64 a - T) / 2^s)``, with ``s = min(6, floor(log2(n + 1)))``

taken as a signed difference with the division rounding towards minus
infinity, and then ``n = min(n + 1, 64)``. The first update (``n = 0``)
therefore sets ``T = 64 a``, the next ones follow a running mean of
roughly all values so far, and from the 64th update on each value weighs
1/64. A point that does not update leaves ``T`` and ``n`` unchanged.
``T`` and ``n`` are cleared at ``job.start`` and after the slot's last
point. The level of a point is ``L = floor(T / 64)`` as it stood before the
point, and a candidate carries the level of its deciding point as
``noise``.

The second difference ignores a straight baseline, and for white noise of
rms ``s`` on every point its mean is about ``1.95 s``.

A dip gives large second differences near its minimum, and these are
dropped, because they exceed four times the level. A white-noise value
exceeds it in about 0.14 % of the points, so the rule costs the level
almost nothing. What a dip still adds comes from its flanks, whose values
lie below the limit. In a short Python run of the rule alone (not part of
the testbench, 30 sweeps per case), dips 100 to 450 times the noise deep
with 2.5 to 8 points per linewidth raised the level 30 points after the
dip by a median of 4 % to 10 % over the same noise without the dip. The rule holds no state beyond ``T`` and ``n``. We also tried to
hold the level still while the slot is armed or holds a window, which
kept the dips out completely, but a level that starts low then arms the
slot on noise, never updates again and stays low, so that rule was
dropped.

The decisions use the level as it was measured before them: a point's
arming test uses the level before the point, and a window's prominence
test the level before its deciding point, 32 points after the crossing
in the normal case. The level is never measured ahead of the data, so the
detector buffers no points for it (45 bits of state per slot) and adds no
latency. With noise thresholds the slot does not arm before ``n = 24``, so
that no threshold comes from fewer values. A dip whose descent lies in the
first 26 points of a slot's data is then found only by the start window,
and a dip in the first 8 points raises the level until about 64 points of
noise have followed. In a 64-point re-search window the design frequency
lies near point 32, which leaves the descent enough room.

Thresholds
----------

``cfg.thresh_mode`` selects how the hysteresis threshold ``H`` and the
prominence threshold ``P`` of a point are formed.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - ``cfg.thresh_mode``
     - ``H``
     - ``P``
   * - 0, absolute
     - ``cfg.hysteresis``
     - ``cfg.prominence``
   * - 1, noise (reset)
     - ``sat32(floor(L * cfg.hyst_mult / 256))``
     - ``sat32(floor(L * cfg.prom_mult / 256))``

``L`` is the slot's level before the point, and the multiples are unsigned
16-bit values with 8 fraction bits. ``sat32`` limits to ``2^32 - 1``. The
prominence test of a decision uses the ``P`` of the deciding point, which
is formed from the candidate's own ``noise`` field, so a host can check
every accepted candidate from its record. With noise thresholds a start
window must reach ``2 P``, because its prominence is measured against one
shoulder only and noise alone passes ``P`` there far more often than in a
crossing window.

The multiples reset to values for an unattended search: a hysteresis of
0.25 times the level (``0x0040``) and a prominence of 3.5 times the level
(``0x0380``). With white noise of rms ``s`` per point the level is about
``1.95 s``, so the prominence threshold is about ``6.8 s`` and the
hysteresis about ``0.49 s``. That is 3.8 times the rms derivative noise of
the 9-tap filter (``h = 4``) and 1.5 times that of the reset 5-tap filter,
whose noise then arms the slot often. The prominence test rejects those
windows, because the topographic prominence of noise alone rarely reaches
``6.8 s``. A dip 20 dB above the noise (10 times ``s`` deep) has a
prominence of about ``10 s`` to ``12 s`` and its derivative falls to
``-0.8 s`` or lower even with 8 points per linewidth and ``h = 4``, so it
arms the slot. The settings do not depend on the noise, so the same values
serve every cooldown.

We chose the reset values, the arming delay of 24 updates and the doubled
start window threshold on the integer model before the RTL runs. On three
seeded sets of 12 jobs of 16 slots each (noise 0.002 to 0.02 per
quadrature, dips as in *Verification*), ``h = 2`` and ``h = 4`` each found
all 1,097 dips with no false candidate. The same sets with a prominence of
3 times the level, the start window at ``P`` and arming from 16 updates
gave 1 to 14 false candidates per set, nearly all of them start windows or
windows in the first 40 points, where the level rests on few values.

Flags
-----

- ``unreliable`` is set when any point of the history at the crossing, or any
  window point, carries ``adc_over``, ``dac_clip``, ``gap``, ``unlock``,
  ``clamp`` or ``flagged``. A ``retried`` point alone does not make a
  candidate unreliable.
- ``edge_candidate`` is set when the history held fewer than 32 points at
  the crossing, or when the window was decided by the slot's last point
  before it reached 32 points (and not by a new crossing).
- ``stitched`` is set when the deciding point came from a stitch pass.
- ``merged``, ``extra`` and ``missing`` stay 0. They belong to the bin
  assigner.

Comb sub-band boundaries
------------------------

In a comb search with a stitch pass (see ``deriv_filter.rst``), the
detector's state for the slot at position ``k`` runs on through the first
points of sub-band ``k+1``. A dip near the boundary is then seen whole by
the pass of slot ``k``. To report it once, windows are dropped at the
decision as follows (``P`` is ``desc.points``, and a window's step is the
candidate's step, the step of point ``c-1``):

- A window that opened in a slot's own data, at position 1 or higher, is
  dropped when its step is below 32, also when a stitch point decides it.
  It belongs to the stitch pass of the sub-band below.
- A window that opened in a stitch pass is dropped when its step lies 32 to
  511 steps past ``P`` (counted modulo 2^10). It belongs to the own data of
  the next sub-band.

The detector tells the two apart by the step. At a stitch point, a window
whose step lies before ``P`` (its distance past ``P`` modulo 2^10 in the
upper half) is taken as opened in the own data. A window that opens at the first stitch centres
has such a step too, but it is ``P-h-1`` or more and never below 32.

A window is decided at its 32nd point, 32 steps after its own step, and the
own data of a slot ends with the centre at step ``P-1-h``. When ``P`` is
below ``64+h`` (64 is the smallest comb), a window of the own data from
step ``P-32-h`` to 31 is therefore decided by a stitch point, and the
first rule still drops it. Such a dip is reported once, by the stitch pass
of the sub-band below.

Dropped windows make no candidate. The
lowest sub-band drops nothing from its own data. The end of a stitch pass
is the end of the slot's data, so open windows are decided there as edge
candidates. The step of a candidate from a stitch pass counts on past
``P-1`` in the numbering of its own slot, and wraps at 2^10 when ``P`` is
near 1024. Its frequency word is always exact.

Both passes see the same derivative points from step ``h`` of sub-band
``k+1`` on, because the filter window then lies wholly in that sub-band.
They can differ only in whether the slot is armed, and the descent of a dip
near the split arms both passes at a point past step ``h``. From there on
they find the same crossings, so the window step, and with it the pass that
keeps the window, is the same in both. A dip at the split is therefore
reported exactly once. Only its prominence and width can differ from what
the other pass would have reported, because the own pass of ``k+1`` has no
history before its step ``h`` and its left shoulder is taken from fewer
than 32 points.

Re-search windows
-----------------

After a job's own sweep the sweep sequencer may measure re-search windows in
the same job. The input ``windows_on`` is high from the first window point
until the job ends. While it is high no candidate is dropped by the rules
above, whatever the descriptor, because a window is a single-tone sweep on
the grid of the sweep that recorded it and has no neighbour to hand its dips
to. A window's candidates carry no ``stitched`` flag.

``windows_on`` must not rise before ``chain_done`` of the job's own sweep,
so no point of the sweep or of its stitch pass is still in the detector when
the rule changes. The derivative filter's checker asserts that it never
rises during a stitch pass. Every window ends with ``sweep_last`` and so
gives its own ``chain_done``. Window candidates are sent like those of the sweep.

Candidates kept
---------------

The detector drops no accepted candidate. Every one is sent on the
``cands`` stream and becomes a DIP record, however many a job has. In a
search the bin assigner keeps the 64 most prominent for assignment and
reports the number it dropped (see *Bin assigner*). A track job's
decisions take every candidate as it arrives.

Candidate and record
--------------------

Candidates leave as ``cand_t`` on the ``cands`` stream, in the order their
windows were decided. ``lr_cand_record`` turns each one into a four-word DIP
record and takes the candidate only with the record's last word, so a
candidate that has left the detector is always a whole record.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Contents
   * - header
     - ``kind = REC_DIP``, ``length = 4``, ``tag = desc.tag``,
       ``aux = slot``, ``info = step``, ``seq = 0``
   * - 1
     - ``width`` [63:48], ``frac`` [47:32], ``freq`` [31:0]
   * - 2
     - ``prominence`` [63:32], ``depth`` [31:0]
   * - 3
     - ``noise`` [63:32], candidate flags [31:24], ``slot`` [19:16],
       ``step`` [9:0], other bits 0

Structure and timing
--------------------

- An ``lr_pacer`` at the input keeps points of one slot at least 32 cycles
  apart.
- Per slot the detector holds its state (arming, previous derivative, the
  open window and the noise level, about 440 bits) and a 32-entry history
  of magnitudes and bad flags, all in flops. The history is read in
  parallel. Two comparators per entry against ``m[c-1]`` and ``m[c]`` mark
  the entries from ``c-4`` back that lie below ``min``, a prefix OR from the newest entry masks every
  entry from the first marked one back, and a balanced maximum tree over
  the masked entries gives ``left_max``. Then 32 comparators against
  ``level``, whose lowest set bit marks the left edge.
- The point pipeline has seven stages (input, slot read, window update,
  shoulder mask with the first three tree levels, level, edge search, slot
  write) and an eighth for the prominence test. It reads a slot's state in
  its second stage and writes it in its seventh.
- The noise thresholds are formed from the level read in the slot read
  stage. The 32 x 16 bit product of the level and a multiple is built from
  four 32 x 4 bit partial products (window update stage), two pair sums
  (shoulder stage) and their sum (level stage), each stage with at most one
  adder, and is shifted and limited in the edge search stage. The arming
  comparison runs in the slot write stage and the prominence comparison in
  the eighth.
- Decided windows go into a 4-entry decision queue that can take two
  entries in one cycle. The point pipeline moves only while the queue has
  room for two, so a slow record output stalls the detector and then its
  input, and nothing is lost.
- The stall enable is a flop loaded from the queue's count after the clock,
  so it holds the room test of the current count with no compare in front
  of the stage enables. Synthesis keeps nine copies of it apart, one each
  for stage A with the pacer, stages B, C, S, D and E, the slot states, the
  histories, and stage F with the queue.
- A stall stretches the time between the read and the write of a slot in
  cycles but not in stages, so the pacer's spacing is not enough. The input
  is also held while an older point of the same slot is in the pipeline.
- ``lr_dip_cand_out`` takes one decision per cycle. It forms depth and
  prominence, and runs three pipelined restoring
  dividers (16 quotient bits for ``frac``, 4 for each edge) with one request
  per cycle. Candidate bodies wait in a 4-entry queue, and the quotients
  arrive 17 cycles after the request.
- ``chain_done`` pulses once after the point with ``sweep_last`` (the end
  of the stitch pass in a stitched comb) has been processed and every
  candidate it caused has been taken by the record formatter.

The detector sustains one point per cycle while the decision queue has room.

The history stays in flops. Every point reads all 32 entries of its slot
at once (the shoulder mask, the maximum tree and the edge comparators), so
a RAM behind ``lr_ram_sp`` or ``lr_ram_2p`` would need 32 reads per point,
or a 1,024-bit word per slot that is rewritten whole at every point, which
is the same storage as a shifting register file plus the RAM's read and
write ports. Neither keeps one point per cycle without a much wider RAM
than the macros offer, so the history and the slot states were left in
flops.

We synthesized the filter, the detector and the record formatter together
at the slow corner (1.08 V, 125 C) with the project's constraints, using the
testbench top as the boundary. The synthesis layout estimate meets the
10.42 ns clock in both builds. The history and state flops dominate the
area.

.. list-table::
   :header-rows: 1
   :widths: 16 20 20 20 24

   * - Build
     - Cells
     - Registers
     - Slack (ns)
     - Latest path
   * - 16 slots
     - 224,785
     - 48,634
     - 0.29
     - filter partial product
   * - 8 slots
     - 155,356
     - 32,232
     - 0.22
     - detector level after the maximum tree

The tables were taken before the topographic shoulders, the noise
thresholds and the eighth pipeline stage were added, and have not been
measured again since. The table was taken before the start window and the
noise level were added. After them, the same synthesis of the testbench top gave 236,969
cells with 0.22 ns to spare (16 slots) and 164,719 cells with 0.30 ns
(8 slots), the latest path still lying in the detector's history read and
maximum tree. A
run of the version before them in the same way gave 228,269 cells and
0.03 ns for 16 slots, so the layout estimate moves more from run to run
than these changes move it. The testbench-top synthesis has no make target.
Static timing before placement misses the clock in both versions (by
1.56 ns after and 2.14 ns before, 16 slots), as the README states for the
whole design.

In the full-design run of ``make synth`` on this version the detector was
left unchanged and still misses the 10.42 ns clock on these paths:

.. list-table::
   :header-rows: 1

   * - Path
     - Large build
     - Small build
   * - Window state to the decision registers (the negated and the
       differenced derivatives, ``f_old_decision``, ``f_new_decision``)
     - -0.62 ns
     - -0.32 ns
   * - Remainder of the fraction divider (``u_cand_out``)
     - -0.47 ns
     - met

A run of the version before the derivative filter's timing change, under the
same settings, gave -0.66 ns and -0.25 ns for them in the large build and
-0.57 ns and met in the small build.

Errors and flush
----------------

``job.halt`` clears the pacer, the pipeline, the decision queue, the
dividers and the output queues in the cycle after it is seen. The slot states
are cleared by ``job.start``. A halted job never gets
``chain_done``.

What the rules do not cover
---------------------------

- A dip in the first ``h`` points of a slot is reported by the start window
  only, at step ``h-1`` with no fraction or width, and only when the
  magnitude rises from it by the prominence within 32 points.
- A dip whose minimum lies beyond the slot's last point never crosses zero
  and gives no candidate.
- Two resonances less than one step apart give one crossing and one
  candidate.
- With noise thresholds, a dip whose descent lies in the first 26 points of
  a slot's data cannot arm the slot, and a dip in the first 8 points
  raises the level for about 64 points (see *Noise level*).
- Deep dips raise the level a little through their flanks (see *Noise
  level*).
- Of two dips closer than the window, the shallower one's shoulder on the
  side of the deeper one stops at the deeper dip's points, so its
  prominence is measured against the saddle between them, as
  ``find_peaks`` measures it.

Verification
------------

The testbench (``dv/tests/dip_detect``) chains the derivative filter, the
detector and the record formatter and drives them with seeded sweeps of
notch resonators::

   S21 = 1 - (Ql/Qc) e^{j phi} / (1 + 2j Ql (f - f0) / f0)

with loaded Q from 5,000 to 50,000, ``Ql/Qc`` from 0.5 to 0.95, ``phi``
within +-0.3 rad, every dip at least 6 dB deep, 2.5 to 8 points per
linewidth, gain 0.4 to 1 and complex Gaussian noise of 0.003 to 0.03 rms per
quadrature. Sweeps have 128 to 512 points, every slot its own sweep, rows
interleaved as in a comb. The settings are ``h = 4``, a hysteresis of 0.01 and
a prominence of 0.2 of full scale.

Every run checks the derivative points, candidates, DIP records, overflow
pulses and ``chain_done`` bit for bit against an integer Python model of the
rules above. A floating-point model applies the same rules with exact
Savitzky-Golay weights, real-valued levels and unquantized fractions. A
candidate finds a dip when it lies within 2 steps of the true minimum of
``|S21|``. The noise gives a depth-to-noise ratio of 24 dB or more, so every
generated dip is more than 3 dB above the noise. SciPy's ``savgol_filter``
checks the derivative and ``find_peaks`` (same prominence) the dip positions.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Measure (seeded run)
     - Target
     - 16 slots
     - 8 slots
     - Result
   * - frequency within 0.1 step of the float model
     - >= 95 %
     - 313 of 313
     - 309 of 309
     - met
   * - dips found
     - >= 98 %
     - 313 of 313
     - 309 of 309
     - met
   * - false detections
     - <= 1 %
     - 0 of 313
     - 0 of 309
     - met
   * - candidates next to a ``find_peaks`` minimum
     - >= 95 %
     - 313 of 313
     - 309 of 309
     - met

The reported noise level was also compared with the known noise of each
sweep. Over all candidates of the seeded run, its median was 1.06 times
the expected ``1.95 s`` in both builds, with 80 % of the candidates
between 0.90 and 1.20 (16 slots) and 0.92 and 1.21 (8 slots). Before the
values above four times the level were dropped, the same run gave 1.14
and 1.13.

Directed cases, each checked bit for bit as above:

- two resonances less than one step apart give exactly one candidate,
- dips 12 to 28 points after the start or 8 to 28 points before the end
  are found and flagged as edge candidates,
- more than 64 dips: every candidate sent, none dropped (112 and 103 in
  the two builds),
- a clipped, overrange, clamped or unlocked point within 10 points of the
  dip makes the candidate unreliable, a retried point does not,
- record output held back until the detector stalls, on one, two and three
  slots with gaps in the input (3,000 to 26,000 stall cycles per sweep),
- a halt in mid-sweep (no transfer more than 16 cycles after it, no
  ``chain_done``) followed by a clean job,
- single-slot sweeps with ``h = 2`` and ``h = 7``, and slots shorter than
  one filter window,
- a narrow notch on the last derivative point of every slot while a wider
  dip's window is still open, so one point decides two windows and the
  decision queue takes two entries in one cycle,
- comb searches of 10 (6 in the small build) sub-bands with gaps in the
  slot mask, 96 to 160 points each, and one dip near every inner boundary,
  from 20 points below it to 45 points above it but never 26 to 38 points
  above it, where the split lies. Every dip was found exactly once with no
  false candidate (18 boundary dips with 9 reported by a stitch pass, and 10
  with 6). A dip in the first 32 points of the lowest sub-band and one in
  the last 32 points of the top sub-band were found as edge candidates,
- one dip from step 24 to step 34 of every inner sub-band of a comb of
  64-point sub-bands, with ``h`` of 2, 3 and 7, so that windows of the own
  data are decided by stitch points. Every dip was reported exactly once
  with no false candidate, 54 dips (16 slots) and 45 (8 slots). The
  detector that judged a window by its deciding point reported a dip at
  step 30 twice in the first sweeps of both builds (``h = 2``),
- one dip at every offset from -4 to +4 steps around the split of every
  inner boundary (step 32 of the upper sub-band, plus up to half a step),
  nine sweeps per build with noise drawn as in the seeded run. Every dip
  was reported exactly once and lay within 0.1 step of the float model's
  candidate, 81 dips with 41 from a stitch pass (16 slots) and 45 with 21
  (8 slots),
- dips whose minimum lies in the first ``h`` points of every slot, with
  ``h`` of 2, 4 and 7, each reported as one start candidate,
- the same layout in a track job with the comb bit set, which is neither
  stitched nor suppressed.
- the same layout in a comb search followed by two re-search windows with
  ``windows_on`` high, each with a dip in its first 32 steps on a slot above
  the lowest position. The windows start no stitch pass and both dips are
  reported.

Noise thresholds have their own cases (pytest items
``test_dip_noise_thresholds`` and ``test_dip_level_beside_dips``), each
checked bit for bit as above
and for position against ``find_peaks`` (prominence at the threshold the
record reports, window of 65 points):

- the same register values (``THRESH_MODE`` 1, the reset multiples,
  ``h = 2`` and ``h = 4``) on sweeps whose noise spans 20 dB (0.002 to 0.02
  rms per quadrature at full gain), every dip at least 20 dB above the rms
  magnitude noise of one point. Every dip must be found, with no false
  candidate,
- deep (40 dB above the noise) and shallow (20 dB) dips side by side, 40
  to 60 points apart, where the shallow dip must be found and no ripple on
  the deep dip's shoulder may pass. A shallow dip closer than about four
  linewidths sits on the deep dip's flank, and its prominence is then the
  height of the saddle between them, as ``find_peaks`` measures it. At 12
  to 30 points apart the integer model missed 35 of 128 such dips, which
  is the topographic rule working as defined rather than a fault,
- the same noise with and without deep dips, where the level reported at
  each candidate of the sweep with dips must lie within 0.8 to 1.25 times
  the level of the sweep without them at the same point, and the median
  ratio within 0.95 to 1.12.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Noise threshold case (seeded run, simulator)
     - 16 slots
     - 8 slots
     - Result
   * - noise 0.002 to 0.02, dips found
     - 346 of 346
     - 397 of 397
     - met
   * - noise 0.002 to 0.02, false candidates
     - 0 of 346
     - 0 of 397
     - met
   * - deep beside shallow, dips found and false candidates
     - 256 of 256, 0
     - 256 of 256, 0
     - met
   * - level with deep dips over the level without, median
     - 1.064
     - 1.075
     - met
   * - the same, range over 128 candidates
     - 0.893 to 1.278
     - 0.898 to 1.302
     - missed (1.25 at most)

The level beside deep dips misses its bound on a few candidates, where a
dip's flank values below four times the level still entered it, so
that case runs as its own pytest item, ``test_dip_level_beside_dips``,
kept as an expected failure of its bound. A hold-off of 8 to 24 points
after a dropped value was tried on the integer model and did not help
(largest ratios of 1.25 to 2.19).

Random record back-pressure runs in every case. With the noise thresholds,
topographic shoulders and the keep rule, both builds (16 and 8 slots) were
run under the simulator only. Verilator has not run this version, so its
line coverage of ``rtl/dip``, which left no line unexercised before, has
not been measured again.

The float model was also run alone with more noise. With the same prominence
setting, 0.03 to 0.06 rms noise gave 30 false detections among 632
candidates, so the prominence must be raised with the noise level.

Dips 3 dB above the noise
-------------------------

The test ``detection_near_noise`` measures detection on dips whose depth in
linear magnitude is exactly sqrt(2) times the rms magnitude noise of one
point. The depth is ``gain * (1 - |S21|min)`` without noise, and the rms
magnitude noise is the standard deviation of ``gain * |1 + n|`` with ``n``
complex Gaussian noise, taken from the Rice distribution. Every job draws one
notch shape (``Ql/Qc`` and ``phi``, at least 6 dB deep) and one gain, and the
noise per quadrature is solved from the depth. Every slot holds one to three
dips of that shape with its own loaded Q (5,000 to 50,000) and 2.5 to 8
points per linewidth, and sweeps have 128 to 512 points. The 16-slot build
runs 20 jobs and the 8-slot build 40.

The settings follow from the noise level alone, as a user would set them
for the smallest dip wanted:

- ``h = 4``, the filter used for the whole linewidth range,
- hysteresis of 2 times the rms derivative noise, that is the rms magnitude
  noise times ``sqrt(2 * sum c_k^2)``,
- prominence of sqrt(2) times the rms magnitude noise, the depth of the
  dips sought.

Both are now given as noise multiples (``THRESH_MODE`` 1), each the ratio
above divided by the level's ``1.95`` times the rms noise. The candidates
are checked bit for bit against the integer model as in the other cases,
and scored against the true minima with the same 2-step match. The
detector drops no candidate.

The table below was measured before the topographic shoulders, the noise
thresholds and the keep rule, with absolute settings and the 64-candidate
limit of the detector, and has not been measured again on this version.
The rows at 6, 10 and 20 dB above the noise with the reset multiples
(``test_dip_detection_row``) are the measurement of the unattended
settings.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Measure (seeded run)
     - Target
     - 16 slots
     - 8 slots
     - Result
   * - dips found
     - >= 98 %
     - 79 of 616
     - 123 of 608
     - missed
   * - false detections
     - <= 1 %
     - 1,150 of 1,229
     - 1,563 of 1,686
     - missed

Both builds miss both targets by far, so the test fails. At this noise a
single point can be as deep as the dip, and the largest of 32 history points
lies well above the mean level, so noise crossings pass the same prominence
test as real dips, while the hysteresis of twice the derivative noise keeps
most real dips from arming the slot. In the 16-slot build 14 of the 20 jobs
reached the 64-candidate limit, which drops the later dips of the sweep (5
of 40 jobs in the 8-slot build). Before the start window was added the same
run found 95 of 616 and 124 of 608 dips, with 1,027 of 1,122 and 1,275 of
1,399 candidates false. At this prominence setting the start window of
nearly every slot passes on noise alone, and its candidate comes first, so
it takes a place under the limit from a later dip.

We do not expect a change of the detection rules to reach the target. A
dip 3 dB above the noise of one point is 1.41 times that noise deep. A
filter matched to the dip's own shape and placed on its centre sums the
points of the dip, which for 2.5 to 8 points per linewidth gives a
signal-to-noise ratio of only about 1.9 to 3.3 (a calculation on the notch
model, not a measurement). Finding 98 % of such dips puts the threshold at
or below 1.2 times the filter's noise, which a noise-only stretch of the
sweep exceeds at 11 % to 58 % of its independent positions. A sweep has
many more such positions than dips, so the false detections stay far above
1 %.
