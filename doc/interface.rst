Interface specification
=======================

Lurio-VNA is one synchronous block on a single clock (``clk``, 96 MHz) with
one synchronous active-low reset (``rst_n``). Each cycle carries one beat of
the complex baseband stream on the DAC and the ADC side. The host programs
the block through an APB4 target and pushes job descriptors into a queue. An
AXI4 manager fetches reference traces and writes records to three ring
buffers in host memory.

This document is what a user or a testbench sees at the ports. The register
map is in *Register map*. The units' internals are described in their own
documents.

Builds
------

Two builds exist, selected by the top-level parameter ``SMALL_BUILD``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build (``SMALL_BUILD = 0``)
     - Small build (``SMALL_BUILD = 1``)
   * - Tone slots (``NUM_SLOTS``)
     - 16
     - 8
   * - Samples per cycle (``LANES``)
     - 4
     - 2
   * - Sample rate
     - 384 MS/s
     - 192 MS/s

The feedback mask is 16 bits in both builds. Slots at or above ``NUM_SLOTS``
read as zero and are ignored in masks.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 96 MHz clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - mixed
     - see below
     - AXI4 write channels
   * - ``m_axi_ar*``, ``m_axi_r*``
     - mixed
     - see below
     - AXI4 read channels
   * - ``dac_i``, ``dac_q``
     - out
     - 16 x ``LANES``
     - DAC samples, lane ``k`` in bits ``16k+15:16k``, two's complement
   * - ``dac_valid``
     - out
     - 1
     - High on every beat after reset
   * - ``adc_i``, ``adc_q``
     - in
     - 16 x ``LANES``
     - ADC samples, same lane layout
   * - ``adc_over``
     - in
     - ``LANES``
     - Overrange flag per lane
   * - ``adc_valid``
     - in
     - 1
     - Low for a missing ADC beat
   * - ``lo_lock``
     - in
     - 1
     - LO lock, asynchronous, synchronized by two flops. A low level must
       last at least one clock period plus the synchronizer's setup and hold
       to be seen.
   * - ``trigger_in``
     - in
     - 1
     - Trigger input, asynchronous, synchronized by two flops
   * - ``trigger_out``
     - out
     - 1
     - Trigger output
   * - ``fb_mask``
     - out
     - 16
     - Feedback state mask
   * - ``fb_valid``
     - out
     - 1
     - Feedback mask valid, one cycle
   * - ``irq``
     - out
     - 1
     - Interrupt, level, registered

The AXI4 manager has 64-bit data, 32-bit addresses and 4-bit IDs. Every
burst is INCR with ``awsize`` and ``arsize`` of 3, at most 16 beats long, and
never crosses a 4 KB boundary. ``awlock`` and ``arlock`` are 0, ``awcache``
and ``arcache`` are ``4'b0011`` and ``awprot`` and ``arprot`` are ``3'b000``.
The IDs are 0 for reference reads, 1 for the trace ring, 2 for the report
ring and 3 for the readout ring. Write strobes are all ones.

Sample bus timing
-----------------

Lane 0 is the earliest sample of a beat. The DAC sends a beat on every cycle.
The ADC port expects a beat on every cycle and flags a missing one with
``adc_valid`` low. Nothing is assumed about the delay from the DAC port to
the ADC port. The block demodulates each ADC beat against the phasor of the
DAC beat that is on the DAC port in the same cycle, so a loop delay of ``L``
cycles shows up as a phase of ``-2 pi f L LANES / fs`` that is linear in
frequency. The normalizer removes it through the ``DELAY`` register, in
samples with 8 fraction bits. The settle count of a descriptor must cover
the tone generator's latency (``D_TONE``, see *Sample path*) plus the loop
delay.

Tone generation
---------------

Every slot has a 32-bit phase accumulator. The frequency word ``F`` is the
phase increment per sample, in turns times 2\ :sup:`32`, two's complement.
Each cycle the slot's base phase advances by ``LANES * F`` and lane ``k``
uses ``base + k * F`` (modulo 2\ :sup:`32`). A frequency change never touches
the accumulated phase, so the phase is continuous. Written per beat, with
``F_n`` the word of beat ``n``, ``base_(n+1) = base_n + LANES * F_n`` and
lane ``k`` of beat ``n`` has phase ``base_n + k * F_n``. The first beat with
a new word therefore starts from the base that the previous word reached,
whichever side owns the slot. Reset clears every base and every word to
zero, and a slot with no owner keeps its last word.

The unit sine and cosine are computed from the phase ``phi`` as follows.
``q`` is ``phi[31:30]`` and ``p`` is ``phi[29:0]``. For a 30-bit ``x``, with
``i = x[29:22]`` and ``d = x[21:14] - 128`` (signed),
``s(x) = T[i] + ((d * S[i]) >>> 8)``, where
``T[i] = round(32767 sin((i + 0.5) pi / 512))`` and
``S[i] = round(T[255 - i] pi / 512)``. With ``~p`` the 30-bit complement of
``p``:

.. list-table::
   :header-rows: 1

   * - ``q``
     - sine
     - cosine
   * - 0
     - ``s(p)``
     - ``s(~p)``
   * - 1
     - ``s(~p)``
     - ``-s(p)``
   * - 2
     - ``-s(p)``
     - ``-s(~p)``
   * - 3
     - ``-s(~p)``
     - ``s(p)``

Each slot has one owner per cycle. The pulse side owns a slot while it plays
on it. Otherwise the sweep side owns the slots of its running job. A slot
with no owner has zero amplitude and keeps its last increment. Sweep tones
are muted (amplitude zero, NCO running) whenever the pulse side is not
quiet.

The DAC output of each lane is

``I = sat16((sum_s (A_s * cos_s) << (3 - a_s) + 2^17) >>> 18)``

and likewise ``Q`` with the sine, where ``A_s`` is the slot's unsigned 16-bit
amplitude and ``a_s`` its retry attenuation (0 to 3, 6 dB a step). A
saturated lane in ``I`` or ``Q`` is a DAC clip on that beat. The attenuation
is applied to the full-precision product before the single rounding, so a
retried segment is exactly 6 dB lower per step up to rounding noise.

Jobs
----

A job is described by eight 32-bit words. The host writes them into the
staging registers ``DESC0`` to ``DESC7`` and writes ``PUSH``, which copies
them into a 16-deep queue. Search and track jobs run on the sweep side.
Readout and sequence jobs run on the pulse side. At most one job of each
side runs at a time, and the two sides run at once. The dispatcher starts
the head of the queue when its side is idle. Otherwise the head waits and
nothing overtakes it.

When a job starts, the block takes a shadow copy of the global
configuration registers (delay, clamp, filter, detector and assignment
settings), so host writes during a job only affect later jobs.

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - 1:0
     - Job type: 0 search, 1 track, 2 readout, 3 sequence
   * - 0
     - 2
     - Comb (search): step all masked slots together, else a single tone on
       the lowest masked slot
   * - 0
     - 3
     - Divide by the reference trace (search)
   * - 0
     - 4
     - Trace ring gets normalized points, else raw points
   * - 0
     - 5
     - Write trace records
   * - 0
     - 6
     - Raise the done interrupt at the end of this job
   * - 0
     - 7
     - Fit every window to the notch resonator model (track, see
       *Circle fit*)
   * - 0
     - 15:8
     - Job tag, copied into every record of the job
   * - 0
     - 18:16
     - Repeats, log2 (0 to 4)
   * - 1
     - 15:0
     - Slot mask
   * - 1
     - 26:16
     - Points per slot ``P`` (1 to 1,024; track at most 512)
   * - 2
     - 31:0
     - Start frequency word
   * - 3
     - 31:0
     - Frequency step word
   * - 4
     - 15:0
     - Settle, cycles
   * - 4
     - 28:16
     - Dwell, samples (1 to 4,096, a multiple of ``LANES``)
   * - 5
     - 31:0
     - Watchdog, cycles from the start of the job, 0 disables
   * - 6
     - 31:0
     - Reference base address (search); shots in 15:0 and program start in
       23:16 (pulse side)
   * - 7
     - 6:0
     - Expected resonator count (search)
   * - 7
     - 7
     - Match against the design frequency list (search)

A search sweeps ``P`` points per slot. In single-tone mode the lowest masked
slot covers ``start + n * step`` for ``n`` from 0 to ``P - 1``. In comb mode
the ``K`` masked slots step together. The slot at position ``k`` (positions
count the masked slots in ascending order) covers
``start + (k P + n) step``, so the sub-bands are contiguous.

A track job measures one single-tone window of ``P`` steps for each masked
slot, one slot after another in ascending order. The window of a slot is
centred on the frequency of its active tone table entry, taken when the
job starts, and begins at that frequency minus ``floor(P / 2) * step``.
Its points have slot position 0, and its segment records carry the slot in
the auxiliary field. The comb and divide bits are ignored in a track job.
The windows are followed by the tracking decisions and, where a decision
needs one, by re-search windows (see *Tracking decisions*).

Every sweep tone plays at the amplitude of its slot's active tone table
entry, taken when the job starts, so the host sets the probe power through
the tone table.

A descriptor is refused with a descriptor error, and nothing is measured,
when ``P`` is 0 or above 1,024, the dwell is 0, above 4,096 or not a
multiple of ``LANES``, the repeats exceed 4, or the mask holds no slot below
``NUM_SLOTS``. A search that matches against the design list (word 7 bit 7)
is refused while its shadowed ``TOLERANCE`` is zero. A comb is also refused when ``P`` is below 64, the dwell is
not a power of two, or ``P * step`` is not a multiple of
2\ :sup:`32` / dwell (each neighbouring tone then falls on a null of the
integrate-and-dump window). A track job is refused when ``P`` exceeds 512,
and a track job with the fit bit set when ``P`` is below 32. Search and
pulse-side jobs ignore the fit bit. A refused job halts two cycles after its
start on the pulse side and 14 + ``NUM_SLOTS`` cycles after it on the sweep
side.

Measurement of a point
~~~~~~~~~~~~~~~~~~~~~~

Each step presents the new frequencies and waits ``settle`` cycles,
stretched so that settle plus ``R * dwell / LANES`` is at least 32 cycles
(``R`` is 2 to the repeats). It then integrates ``R`` windows of
``dwell / LANES`` cycles back to back. The ADC beat of each integrated cycle
is multiplied by the conjugate of the slot's unit phasor
(``y_i = x_i cos + x_q sin``, ``y_q = x_q cos - x_i sin``), summed over the
lanes and accumulated in 50 bits. A beat with ``adc_valid`` low is skipped
and marks the point.

The point is then converted to block floating point. With ``sh`` the
smallest shift of 0 or more that brings both accumulators into signed 24
bits, the mantissas are the accumulators shifted right arithmetically by
``sh`` and the exponent is ``sh + a - log2 R``, where ``a`` is the retry
attenuation. The point's value is ``(I + jQ) 2^exp``, which is the sum over
one dwell, averaged over the repeats and scaled back by the attenuation.

A point carries these flags:

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
     - Set when
   * - 7
     - ``adc_over``
     - An integrated beat had ``adc_over`` set on any lane
   * - 6
     - ``dac_clip``
     - The DAC clipped on any beat of the point's own step, from ``D_TONE``
       cycles after its first settle cycle, when its frequencies and
       attenuation reach the DAC port (see *Sample path*), to its last
       integrated beat
   * - 5
     - ``gap``
     - An integrated beat had ``adc_valid`` low
   * - 4
     - ``unlock``
     - ``lo_lock`` was low during any measurement of the point's segment,
       including one that was repeated after relock
   * - 3
     - ``clamp``
     - The reference was clamped by the normalizer
   * - 2
     - ``retried``
     - The point's segment was measured more than once
   * - 1
     - ``flagged``
     - The segment was released after recovery failed
   * - 0
     - reserved
     - Zero

Segments and recovery
~~~~~~~~~~~~~~~~~~~~~

Steps are grouped in segments of 16 (the last may be shorter). At the end of
each segment the block decides:

.. list-table::
   :header-rows: 1

   * - Segment condition
     - Action
   * - Clean
     - Release the points
   * - Clipped (ADC overrange or DAC clip) and fewer than 3 retries
     - Measure the segment again 6 dB lower
   * - Clipped after 3 retries
     - Release with every point flagged
   * - ``lo_lock`` low at any time in the segment
     - Wait for lock, then measure again at the same attenuation
   * - Missing ADC beat
     - Measure again once at the same attenuation, then release flagged

Every point leaves the segment stage exactly once, measured, re-measured or
flagged. Released rows (one point per active slot) are at least 32 cycles
apart. A search while the pulse side is busy restarts every step that
overlaps the busy time, settle included, once the pulse side is quiet.

Normalization and magnitude
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each point ``z`` of frequency word ``F`` the normalizer computes the
ramp angle ``theta = ((F * DELAY) >>> 8) mod 2^32`` (``F`` signed, turns
times 2\ :sup:`32`) and ``z1 = z e^{j 2 pi theta / 2^32}``. With division
on, ``z2 = z1 conj(r) / max(|r|^2, T^2)``, where ``r`` is the point's
reference entry and ``T`` the clamp threshold (``CLAMP`` mantissa times 2 to
its exponent). A reference with ``|r|^2 < T^2`` sets the ``clamp`` flag.
Without division ``z2 = z1`` and no reference is read.

The reference trace holds 64-bit entries in the layout of a trace point, in
the order of the sweep that recorded it (step major, slot position minor),
with no headers, at the descriptor's reference base address.

The magnitude for the dip search is
``m = sat32(round(|z2| 2^(24 - MAG_SHIFT)))``. A normalized trace point is
``z2`` in block floating point with the larger mantissa magnitude in
[2\ :sup:`22`, 2\ :sup:`23`), or zero. The normalization error is at most
0.05 dB and 0.2 degrees against double precision over 60 dB of dynamic
range.

Derivative and dips
~~~~~~~~~~~~~~~~~~~

Each slot's magnitudes ``m[n]`` pass a Savitzky-Golay first derivative with
``h`` (``SG_TAPS``, 2 to 7) coefficients ``c_k`` in Q1.15:
``d[n] = sat32((sum_{k=1..h} c_k (m[n+k] - m[n-k])) >>> 15)`` for
``h <= n <= P - 1 - h``. The dip rules are in *Dip detector*.
A candidate's prominence follows the data's topography: each shoulder is
the highest magnitude on its side up to the nearest point deeper than the
dip within the 32-point history or window, as SciPy's ``find_peaks``
defines prominence, and the lower shoulder counts. The three points on
each side nearest the crossing never stop a shoulder.
Every slot measures its own noise level ``L`` as a running mean of the
second differences of its magnitudes, with values above four times the
level dropped, so the dips' own points do not raise it. ``THRESH_MODE``
selects the thresholds: the absolute ``HYSTERESIS`` and ``PROMINENCE`` (mode 0), or
``floor(L * HYST_MULT / 256)`` and ``floor(L * PROM_MULT / 256)``, each
limited to ``2^32 - 1``, from the slot's level before the point (mode 1).
In mode 1 a slot does not arm before its level has 24 updates, and a
start window needs twice the prominence threshold.
The detector drops no candidate. Every accepted candidate is sent and
written as a DIP record, and the bin assigner keeps the 64 most prominent of
a search (see *Resonator assignment*).
Points measured while ``windows_on`` is high (re-search windows after the
job's own sweep) are never stitched and none of their candidates is
suppressed, even in a comb search.
The first ``h`` points of a slot's data have no derivative. A dip there is
reported by a start candidate, an edge candidate at step ``h-1`` with
fraction and width 0 whose depth and prominence are both taken against the
highest magnitude of the window that follows it (see *Dip detector*).

Resonator assignment
~~~~~~~~~~~~~~~~~~~~

At the end of a search the bin assigner turns the job's candidates into
tone slot assignments, writes one ASSIGN record per resonator and commits
the new tone table entries. A track job is not touched by it.

Every accepted candidate (a transfer on the candidate stream of the dip
detector) is kept in a list sorted by its candidate frequency word

``cf = (freq + ((frac * step + 2^15) >>> 16)) mod 2^32``

where ``freq`` and ``frac`` are the candidate's fields, ``step`` is the
descriptor's step word read as signed and ``frac`` as unsigned, so the
fraction is rounded half up to a whole frequency word. The list is ordered
by ``cf`` read as signed, and candidates with equal ``cf`` keep their arrival
order.

The list holds 64 entries. While it has room, every candidate of the job's
own sweep joins it. When it is full, the keep rule applies:

- A candidate of the job's own sweep replaces the least prominent entry
  when its prominence is larger (unsigned), and is dropped otherwise.
- A re-search candidate that joins the list (see *Window re-search* below)
  always gets a place. It replaces the least prominent entry of the job's
  own sweep, whatever its prominence. Only when every entry is a re-search
  candidate does it replace the least prominent one, and then only when its
  prominence is larger, as above.
- Of several least prominent entries, the one lowest in the list is
  replaced. The new candidate then takes its sorted place among the others.
- Each replaced entry and each candidate dropped this way counts as one
  dropped candidate. It pulses ``err_events.cand_overflow`` once, which the
  error record counts, and ``CAND_DROPS`` counts it for the host.

So no candidate dropped from the list is more prominent than one kept, and
no real dip is lost to earlier, shallower candidates. Of equal
prominences, the place in the list decides, not the order of arrival. The
DIP records are not affected: every candidate, kept or not, has its DIP
record. The ASSIGN records report only the kept
candidates. The dip detector sends at most one candidate in four cycles
(a DIP record is four beats), which the keep rule relies on.

Terms used below:

- A candidate is unreliable when the detector set its ``unreliable`` flag
  (its history or window held a clipped, overrange, gap, unlocked, clamped
  or flagged point). It is reported with its flags and never matched,
  counted or assigned. Every other candidate is usable.
- ``w_min`` is the smallest width among the usable candidates that joined
  the list during the job, including those replaced later.
  A usable candidate is wide when ``width >= 2 * w_min + 16`` (widths in
  sixteenths of a step). A wide candidate is taken to hold two resonances
  closer than one step. It carries the wide flag and is otherwise treated
  like any other.
- ``d - c >= MIN_SPACING`` is the spacing test of a candidate frequency
  ``d`` against an earlier one ``c``, with ``d - c`` taken modulo
  2\ :sup:`32` and compared unsigned with the job's ``MIN_SPACING``.
- ``|cf - D| <= TOLERANCE`` is the match test against a design frequency
  ``D``, with ``cf - D`` taken as a signed 33-bit difference of the two
  signed words, and its magnitude compared with the job's ``TOLERANCE``.
- The masked slots are the slots of ``desc.slot_mask`` below ``NUM_SLOTS``.
  Slots are handed out from them in ascending order, and each one at most
  once. Slots outside the mask are never written.

The assigner keeps a slot-used bit per slot, cleared at the job start and
set by each assignment, and a slot whose bit is set is never assigned
again in that job.

Without a design list
^^^^^^^^^^^^^^^^^^^^^

When descriptor word 7 bit 7 is clear, the expected count ``E`` is word 7
bits 6:0, and ``E = 0`` means no limit. The list is walked once in
ascending order, and each candidate gets one of these outcomes:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Condition, first that applies
     - Outcome
   * - Unreliable
     - Reported unreliable
   * - A counted candidate exists and the candidate fails the spacing test
       against the last counted one
     - Reported spacing, left out
   * - ``E = 0``, or fewer than ``E`` candidates counted
     - Counted. It takes the next masked slot (assigned), or is flagged
       no slot when none is left
   * - Otherwise
     - Reported extra

Of two candidates closer than ``MIN_SPACING`` the lower one is kept and
the higher one is left out. When fewer than ``E`` candidates were counted,
``E`` minus the count missing records follow, which carry no candidate
and no design index.

With a design list
^^^^^^^^^^^^^^^^^^

When word 7 bit 7 is set, the design list holds ``N = min(E, NUM_SLOTS)``
design frequencies ``D[0]`` to ``D[N-1]``, loaded by the host through
``MEM_SELECT`` 3 (see *Register map*). The host must load them in ascending
order (signed). The rules below work in design index order whatever the
list holds, so an unsorted list gives defined but useless spacing results.
Design index ``n`` belongs to the ``n``-th masked slot (counted from 0),
whatever the outcome. A design index at or above the number of masked
slots has no slot.

Matching. For each design index ``n`` the matched candidate is the usable
candidate nearest to ``D[n]`` that passes the match test, and of two at
the same distance the one earlier in the list. Design indices are matched independently,
so two of them can match the same candidate. Then both are merged: the
lowest such index owns the candidate, and the others are reported merged
with no slot. A design index with no matched candidate is missing. A
usable candidate matched by no design index is extra.

Re-search. When the first pass leaves any design index missing, the
assigner requests one re-search window for each of them (see below) in the
same job. Every candidate of the re-search pass that passes the match test
against a design frequency that was missing after the first pass joins the
list, under the keep rule above if the list is full, and the others are
left out (they still have their DIP records, and are not counted as
dropped). The
matching is then computed again from the start over the whole list, and
its result is final. There is one re-search pass per job at most.

Assignment. The design indices are then walked in ascending order. An
owner passes when no earlier owner has passed, or when its candidate
passes the spacing test against that of the last owner that did. A passing
owner is assigned its own slot, or is flagged no slot when the index has
none. An owner that fails the spacing
test is reported spacing, and its slot is not assigned. A design index
still missing leaves its slot unassigned.

Window re-search
^^^^^^^^^^^^^^^^

The windows lie on the grid of the job's own sweep. With ``K`` the number
of masked slots in a comb and 1 otherwise, and ``P`` the points per slot,
the grid has ``G = K P`` points, and global index ``g = pos * P + step``
(``pos`` the slot position, ``step`` the step index) has the frequency word
``start + g * step`` (modulo 2\ :sup:`32`). For a missing design frequency
``D`` the nearest grid index ``g*`` is found from the distance ``x`` of
``D`` along the sweep. ``x`` is ``(D - start) mod 2^32`` read as a signed
32-bit value, and negated when the step is downward (a step word of
2\ :sup:`31` or more), so that ``-2^31`` becomes ``2^31`` for a downward
step. ``|step|`` is the magnitude of the step read as signed.

- ``x < 0`` gives ``g* = 0``.
- Otherwise ``q = floor(x / |step|)`` and ``r = x - q |step|``, and
  ``g* = q + 1`` when ``2 r >= |step|``, else ``q``. A step of 0 gives
  ``g* = G - 1``.
- ``g*`` is clamped to ``G - 1``.

The window has ``RESEARCH_POINTS`` (64) points from
``g0 = min(max(g* - 32, 0), G - 64)``, or all ``G`` points from
``g0 = 0`` when ``G <= 64``. The request on the window interface
carries:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``slot``
     - The lowest masked slot
   * - ``start``
     - ``start + g0 * step`` (modulo 2\ :sup:`32`)
   * - ``points``
     - ``min(G, 64)``
   * - ``first_pos``, ``first_step``
     - ``floor(g0 / P)`` and ``g0 - first_pos * P``
   * - ``repeats_log2``
     - ``min(desc repeats_log2 + 2, 4)``
   * - ``last``
     - Set on the window of the highest missing design index

The windows of a pass are sent back to back in ascending design index
order. The sweep side measures them after the job's own sweep, and the
re-search pass ends with a second ``chain_done`` from the dip detector.
Overlapping windows are measured once each.

ASSIGN record
^^^^^^^^^^^^^

After the final matching the assigner writes its ASSIGN records to the
report ring, after every DIP record of the job (re-search candidates
included) and ahead of the job's error and done records. With a design
list, one record per design index in ascending order comes first, then one
per candidate that no design index matched (extra or unreliable), in
ascending candidate order. Without a design list, one record per candidate
in ascending order comes first, then the missing records.

The header's auxiliary field holds the assigned slot in bits 3:0 with bit 7
set, or zero when no slot was assigned. Its information field holds the
outcome flags:

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Flag
     - Set when
   * - 0
     - ``matched``
     - The design index has a matched candidate (owner or merged), or the
       candidate was counted (no design list)
   * - 1
     - ``assigned``
     - A slot was assigned and its entry committed
   * - 2
     - ``missing``
     - No candidate for the design index or the expected resonance
   * - 3
     - ``extra``
     - A usable candidate left unmatched or beyond the expected count
   * - 4
     - ``merged``
     - Two or more design indices matched this record's candidate
   * - 5
     - ``wide``
     - The candidate is wide
   * - 6
     - ``spacing``
     - Left out by the spacing test
   * - 7
     - ``unreliable``
     - The candidate is unreliable
   * - 8
     - ``no_slot``
     - Counted or owning, but no slot was available
   * - 9
     - ``researched``
     - The design index was missing after the first pass and got a window
   * - 10
     - ``from_research``
     - The candidate came from the re-search pass
   * - 15:11
     - reserved
     - Zero

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 1
     - 31:0
     - Candidate ``freq`` (the point left of the crossing)
   * - 1
     - 47:32
     - Candidate ``frac``
   * - 1
     - 63:48
     - Candidate width
   * - 2
     - 31:0
     - Candidate frequency word ``cf``, the word committed when assigned
   * - 2
     - 38:32
     - Design index
   * - 2
     - 39
     - Set in a design record
   * - 2
     - 47:40
     - The detector's candidate flags
   * - 2
     - 51:48
     - Slot that measured the candidate

The candidate fields are zero in a record without a candidate, and the
design fields are zero in a record without a design index. Other bits are
zero.

Tone table commit
^^^^^^^^^^^^^^^^^

Each assigned slot gets a whole entry through the sweep-side commit port,
which writes the slot's pending copy:

- ``freq`` is the candidate frequency word ``cf``,
- ``amp`` and ``threshold`` are kept from the slot's active entry, which is
  the host's entry when a host commit of the slot has become active since
  the job started,
- ``angle`` is corrected for the frequency change in the same update.

The angle rule is shared with tracking retunes. With ``delta`` the new
minus the old frequency word as a signed 32-bit value (modulo
2\ :sup:`32`), ``DELAY`` the job's delay in samples with 8 fraction bits,
and the angle in turns times 2\ :sup:`16`:

``angle_new = (angle_old - round(delta * DELAY / 2^24)) mod 2^16``

rounded half up, that is ``floor((delta * DELAY + 2^23) / 2^24)``. The old
frequency, angle, amplitude and threshold are read together from the
active entry six cycles before the commit.

The commits start after the last ASSIGN record has been handed to the
report ring, at most one slot per cycle in ascending slot order. The
assigner then ends its pass, and only after that does the job's end
sequence (error and done records) start, so every commit is made before
the done record is written. A host commit of the same slot in the same
cycle wins, as for any sweep-side commit. A halt cancels every commit of
the job until the commit sequence has begun. From then on a halt no longer
stops it, so a job commits all of its assignments or none.

A search with the design list in use and a missing design frequency
waits for the sweep side to accept its re-search windows. The job's
watchdog ends it if that never happens.

Window re-search
~~~~~~~~~~~~~~~~

Once a job's own windows (the search sweep, or every track window) have been
measured, the job can measure further single-tone windows, called re-search
windows. In a track job the tracking decisions ask for them, and in a search
job the bin assigner does. Windows come in passes. The job's own windows
are the first pass, and every later pass is a run of re-search windows whose
final window is marked as the last of the pass.

A window names a slot ``s``, a start frequency word ``F``, a point count
``N`` (1 to 1,024), its repeats ``r`` (log2, 0 to 4) and the grid position of
its first point (position ``k0`` and step ``n0``). It is measured as a
single tone on slot ``s`` alone:

- Step ``n`` plays ``F + n * step`` (mod 2\ :sup:`32`), with the
  descriptor's step, settle and dwell and ``2^r`` repeats. The exponent
  takes off ``r`` as in *Measurement of a point*, so the points keep the
  scale of the job's own sweep.
- Segments of 16 steps count from the window's first step, with verdicts and
  retries as in the job's own sweep. Each gives a SEGMENT record whose
  auxiliary field is ``s`` and whose information is the segment index within
  the window.
- The points of slot ``s`` walk the grid of the job's own sweep. The first
  point has position ``k0`` and step ``n0``, and in a search the walk
  continues at step 0 of the next position after step ``P - 1``. A trace
  record of a window point carries that step as its information.
- The derivative filter and the dip detector take each window as a slot's
  whole data. Window points are never stitched and no dip in them is
  suppressed. An open crossing is decided at the window's last point as an
  edge candidate.

In a search job a window is clipped to the recorded span. With ``K``
positions of ``P`` points, ``min(N, K P - (k0 P + n0))`` points are
measured, so the walk never passes step ``P - 1`` of position ``K - 1``. The
first point must lie in the span (``k0 < K``, ``n0 < P``). With division on,
each window reads its reference entries on the same walk, so every point is
divided by the entry of its own grid position. Trace records of window
points hold one point each.

In a track job there is no recorded grid. Windows are not clipped, read no
reference and do not carry into a next position: their points have
position 0 and steps 0 to ``N - 1``.

The dip detector sends every candidate of every pass. In a search, the bin
assigner's list keeps the 64 most prominent of the job's own sweep, and a
re-search candidate that it takes always gets a place (see *Resonator
assignment*). The job's error and done records follow the last pass and
every record that its decisions produce.

Tracking decisions
~~~~~~~~~~~~~~~~~~

A track job decides for every masked slot below ``NUM_SLOTS`` whether its
tone is retuned, held or lost. The decisions use the slot's DIP candidates
and the configuration shadowed at the job's start (``RETUNE_THRESHOLD``,
``CAPTURE_RANGE``, ``DELAY``). Each slot's reference is its active tone table
entry taken when the job starts, with frequency ``f0``, amplitude, angle
``a0`` and threshold. It is also the centre of every window of the slot.

The frequency of a candidate is its frequency word plus its fraction of a
step, rounded half up to a whole word:

``fc = (freq + floor((frac * step + 2^15) / 2^16)) mod 2^32``

with ``freq`` and ``frac`` unsigned as in the DIP record and ``step`` the
descriptor's step word read as signed, as for a search, so that a downward
step moves the candidate below its point. The drift is
``d = (fc - f0) mod 2^32`` read as a signed 32-bit value, and ``|d|`` is its
magnitude as an unsigned 32-bit value (``|-2^31| = 2^31``).

A candidate is reliable when its ``unreliable`` flag is clear. Edge
candidates count as reliable. Of the reliable candidates of a slot's window
the one with the smallest ``|d|`` is chosen. Between equal ``|d|`` the
deeper one (larger depth) is chosen, and between equal depths the one that
left the detector first.

A window gives the first outcome of this list that applies:

#. The window held a point with the ``unlock`` flag. If the slot has not
   been re-measured for an unlock yet, the same window (same start, width
   and repeats) is measured again in the next pass. Otherwise the slot is lost,
   and this loss by a second unlock is final. Such a window never gives a
   retune or a hold.
#. It has no reliable candidate: lost.
#. ``|d| > CAPTURE_RANGE``: lost.
#. ``|d| < RETUNE_THRESHOLD``: hold.
#. Otherwise, that is ``RETUNE_THRESHOLD <= |d| <= CAPTURE_RANGE``: retune
   to ``fc``.

When a candidate of the pass was dropped (``err_events.cand_overflow``), an
outcome of retune or lost from that pass becomes a final lost, because the
dropped candidate may have been the slot's nearest. A hold stands. The dip
detector drops no candidate and the keep rule acts only in a search, so in
a track job this does not happen, and every candidate reaches the
decisions.

A lost outcome from a window of ``P`` points, other than a loss by a second
unlock, gives the slot one wide re-search in the next pass: ``2P`` points (at most 1,024, since ``P`` is at
most 512) from ``f0 - P * step``, so it is centred on ``f0``, on the same
step, with the job's repeats. Its outcome follows the same list, and a lost
from it is final. A slot therefore gets at most one wide re-search and at
most one unlock re-measure, and at most three windows in all. The
re-search windows of a pass are measured in ascending slot order, one per
slot that needs one.

The boundaries, with ``RT`` for ``RETUNE_THRESHOLD`` and ``CR`` for
``CAPTURE_RANGE``:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Outcome
   * - ``|d| = RT - 1``
     - Hold
   * - ``|d| = RT``
     - Retune
   * - ``|d| = CR``
     - Retune
   * - ``|d| = CR + 1``
     - Lost
   * - ``RT > CR``
     - Never a retune. ``|d| <= CR`` holds, a larger drift is lost.
   * - ``RT = CR = 0`` (reset values)
     - ``d = 0`` retunes to an unchanged frequency, any other drift is lost
   * - Two reliable candidates at equal ``|d|`` on both sides of ``f0``
     - The deeper one, then the first to leave the detector

A retune commits a whole entry through the sweep side's commit port: the
frequency ``fc``, the amplitude and threshold taken at the job's start, and
the angle

``a_new = (a0 - floor((d * DELAY + 2^23) / 2^24)) mod 2^16``

where ``d`` is the frequency change as a signed 32-bit value and ``DELAY``
is the unsigned 24-bit register (samples with 8 fraction bits). This is the
product rounded half up, the same correction that every sweep-side commit
uses, because every readout integral carries the loop-delay phase. The
entry becomes active at the slot's next pulse boundary, as every commit
does. A retune changes only its own slot's entry. Hold and lost commit
nothing, so a slot's frequency never changes from a window with an unlocked
point, from a window without a reliable candidate, or from a pass that lost
a candidate.

When the last pass leaves no slot that needs a window, the job writes one
TRACK record per masked slot below ``NUM_SLOTS`` on the report ring, in
ascending slot order. A TRACK record is handed to the ring only when the
ring holds no record that is not yet in memory, so the next TRACK record
waits until the last one is in memory. A retune's entry is committed in the
first cycle in which the report ring's head has moved past its record. The
error and done records follow the last TRACK record. The job's normal end
comes only once the last TRACK record is in memory, so a job whose TRACK
record waits for ring space is still running and can be aborted.

A TRACK record and the retune it reports always agree: a record lands if
and only if its retune is committed, and a record that does not land is
never seen by the host. A job that ends abnormally (``halt``) hands no
further TRACK record to the ring. A TRACK record that has not landed by the
halt is dropped with the job's other records that are not in memory, also
when its write is already on the bus, and its retune is not committed. A
record whose head move shows in the halt cycle has landed, and its retune
is committed in that cycle. No commit is made after the halt cycle. Records
in memory and the commits made with them stand.

A host commit to the same slot in the same cycle as a retune's commit wins,
as for every sweep-side commit (*Register map*, section *Tone table*), so
the slot's pending entry is then the host's.

Circle fit
~~~~~~~~~~

A track job with the fit bit set (a fit job) runs exactly as a track job,
and in addition every window it measures is fitted to the notch resonator
model

``S21(f) = a e^{j alpha} (1 - (Ql / |Qc|) e^{j phi} / (1 + 2j Ql (f - f0) / f0))``

after the cable delay has been removed. The fit works on the delay-removed
point ``z1`` of every point of the window (*Normalization and magnitude*),
whatever the trace bit chooses, because a track job never divides by a
reference. The off-resonance point ``a e^{j alpha}`` is estimated by the fit,
so the result does not depend on the probe power or the chain gain. After
the last TRACK record the job writes one FIT record per masked slot below
``NUM_SLOTS``, in ascending slot order (*FIT record*). The fit's failures are reported per slot in
the FIT record's status and never end the job abnormally. A host that wants
a fit without retunes sets ``RETUNE_THRESHOLD`` above ``CAPTURE_RANGE``.

Two registers, shadowed at the job's start, belong to the fit:

- ``LO_FREQ``: bits 30:0 give the RF frequency of frequency word 0 in units
  of 2\ :sup:`16` frequency words, and bit 31 selects the lower sideband.
  With ``Lo`` the value of bits 30:0 and ``s`` = +1 for the upper and -1
  for the lower sideband, the RF frequency of baseband word ``F`` (read as
  signed) is ``f_RF(F) = 2^16 Lo + s F`` in frequency words.
- ``FIT_RESIDUAL_LIMIT``: the relative RMS residual, with 24 fraction bits,
  above which a fit is flagged.

Windows
^^^^^^^

A window is the ``N`` points of one slot that the sweep sequencer releases
for one window of the job, entries ``k = 0`` to ``N - 1`` in step order, with
``N = P`` for the slot's first window and its unlock re-measure and
``N = 2P`` for the wide re-search and its unlock re-measure. Entry ``k`` has
the frequency word ``F_k = F_0 + k * step`` (mod 2\ :sup:`32`), where
``F_0`` is the word of entry 0. The window kind is 0 for the first window,
1 for its unlock re-measure, 2 for the wide re-search and 3 for the wide
window's unlock re-measure.

With the lower sideband the measured point is the conjugate of ``S21`` at
``f_RF``, so every point is conjugated, ``z_k = conj(z1_k)``, and otherwise
``z_k = z1_k``. The window is taken in RF order. The RF frequency rises
with ``k`` when both or neither of these hold: the lower sideband is
selected, the step word is 2\ :sup:`31` or more (a downward step). RF order
is then ``k`` ascending, and otherwise ``k`` descending. The
RF position of entry ``k`` is ``t = k`` in the first case and
``t = N - 1 - k`` in the second, so RF frequency rises with ``t`` by
``|step|``, the magnitude of the step read as signed.

The fit below is defined in real arithmetic. The design computes it in
fixed point and agrees with it within the targets of *Fit accuracy*.

Fit
^^^

#. **Flags.** When any point of the window carries ``adc_over``, ``gap``,
   ``unlock``, ``clamp`` or ``flagged``, the status ``flagged points`` is
   set and nothing else is computed.
#. **Common scale.** ``E`` is the largest exponent of the window's point
   words. Every value below may be scaled by ``2^-E``, which changes no
   result but the centre, radius and ``|P|`` fields, reported at
   ``2^(E + 1)``.
#. **Mean.** ``m = (1/N) sum z_k``.
#. **Moments.** With ``u_k + j v_k = z_k - m`` and ``w_k = u_k^2 + v_k^2``,
   the sums ``Suu = sum u^2``, ``Svv = sum v^2``, ``Suv = sum u v``,
   ``Suw = sum u w`` and ``Svw = sum v w``.
#. **Centre.** ``D = Suu Svv - Suv^2``. The window is ``degenerate`` when
   ``D <= 2^-20 ((Suu + Svv) / 2)^2``. Otherwise the centre is
   ``zc = m + (a + j b)`` with
   ``a = (Svv Suw - Suv Svw) / (2 D)`` and
   ``b = (Suu Svw - Suv Suw) / (2 D)``.
#. **Radius and residual.** With ``r_k = |z_k - zc|`` and
   ``theta_k = arg(z_k - zc)``, the radius is ``r = (1/N) sum r_k`` and the
   relative RMS residual is
   ``rho = sqrt(max(0, (1/N) sum r_k^2 - r^2)) / r``. The window is
   ``degenerate`` when ``r <= 2^(E + 11)`` (2\ :sup:`-12` of the full scale
   of a mantissa at the common scale). A degenerate window reports nothing
   else.
#. **Reference angle.** The data leave a gap on the circle between entry 0
   and entry ``N - 1``, which is the off-resonance side. The reference angle
   lies opposite the middle of that gap:
   ``theta_r = theta_0 + wrap(theta_{N-1} - theta_0) / 2 + pi``, where
   ``wrap`` takes an angle into ``[-pi, pi)``. The relative angle of a point
   is ``psi_k = wrap(theta_k - theta_r)``.
#. **Crossings.** In RF order the relative angle falls from near ``+pi``
   through 0 at the resonance to near ``-pi``. Level ``L`` (``+pi/2``, 0 and
   ``-pi/2``) is crossed between RF neighbours ``t`` and ``t + 1`` (with
   relative angles ``psi_a`` and ``psi_b``) when ``psi_a >= L > psi_b`` or
   ``psi_a < L <= psi_b``, and ``|psi_a - psi_b| < pi``. The crossing's RF
   position is ``p = t + (psi_a - L) / (psi_a - psi_b)`` in steps. The first
   crossing of each level in RF order gives ``p-`` (``+pi/2``), ``p_m`` (0)
   and ``p+`` (``-pi/2``). A level with no crossing sets ``no crossing``,
   and so do first crossings that are not in the order ``p- < p_m < p+``.
   A level crossed more than once sets ``ambiguous crossing``, and the
   values are still computed from the first crossings.
#. **Closed form.** ``A = p+ - p-``, ``B = p+ + p- - 2 p_m`` and
   ``e = -B / A`` (the tangent of half the error of ``theta_r``, ``|e| < 1``).
   In steps, ``W = A (1 - e^2) / (1 + e^2)`` and
   ``p0 = p_m + e W / 2``. The resonance point of the circle is at angle
   ``theta_res = theta_r - 2 atan(e)`` about ``zc``, and the off-resonance
   point is the circle point opposite it,
   ``P = zc - r e^{j theta_res}``.
#. **Resonance frequency.** ``p0`` is turned into the entry position
   ``k0 = p0`` (RF order ascending ``k``) or ``k0 = N - 1 - p0``. ``k0`` is
   rounded to the nearest multiple of 2\ :sup:`-16` (halves up), ``n`` is
   its integer part (``floor``) and ``frac`` the rest in 16 fraction bits.
   The record's ``f0`` word is ``(F_0 + n * step) mod 2^32`` and its
   fraction ``frac``, so ``f0 = F_0 + k0 step``.
#. **Quality factors.** ``FWHM = W |step|`` in frequency words,
   ``Ql = f_RF(f0) / FWHM``, ``d = 2 r / |P|``, ``|Qc| = Ql / d``,
   ``phi = arg((P - zc) / P)`` and ``1/Qi = 1/Ql - cos(phi) / |Qc|``,
   so ``Qi = Ql / (1 - d cos(phi))``. ``f_RF(f0)`` takes the signed word
   ``F_0 + k0 step`` read without wrap (``F_0`` and ``step`` read as
   signed). When ``f_RF(f0)`` is not positive, ``Ql``, ``|Qc|`` and ``Qi``
   are zero. When
   ``1 - d cos(phi) <= 0`` the status ``Qi not positive`` is set and ``Qi``
   is zero. When ``LO_FREQ`` bits 30:0 are zero the status ``no LO
   frequency`` is set and ``Ql``, ``|Qc|`` and ``Qi`` are zero.
#. **Residual.** ``residual high`` is set when ``rho`` (in its record
   format) exceeds ``FIT_RESIDUAL_LIMIT``.

A field the fit could not compute is zero. The statuses and the fields they
leave:

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - Bit
     - Status
     - Fields reported
   * - 0
     - ``flagged points``
     - Only the window kind and point count
   * - 1
     - ``degenerate``
     - Only the window kind and point count
   * - 2
     - ``no crossing``
     - Centre, radius, residual, exponent, window kind and point count
   * - 3
     - ``ambiguous crossing``
     - All, from the first crossing of each level, not to be trusted
   * - 4
     - ``Qi not positive``
     - All but ``Qi``
   * - 5
     - ``no LO frequency``
     - All but ``Ql``, ``|Qc|`` and ``Qi``
   * - 6
     - ``residual high``
     - All
   * - 7
     - ``no result``
     - None. The slot has no fitted window, which a job that ends normally
       never shows

``residual high`` is set beside ``no crossing`` and ``ambiguous crossing``
as well, but never beside ``flagged points`` or ``degenerate``. A window
with both ``no crossing`` and ``ambiguous crossing`` reports the fields of
``no crossing``. ``no LO frequency`` and ``Qi not positive`` are set only
when the crossings give values, that is never beside ``no crossing``.

Results and timing
^^^^^^^^^^^^^^^^^^

Every window of a fit job is fitted, and a later window of a slot (its
unlock re-measure or wide re-search) replaces the slot's earlier result, so
the FIT record describes the window that the tracking decision was made
on. A window interrupted by a halt is never fitted. The fit of a window of
``N`` points ends within ``4 N + 512`` cycles of its last point. Rows are at
least 32 cycles apart, so with ``P`` of 32 or more every fit ends before the
next window's last point.

The FIT records follow the last TRACK record back to back. They commit
nothing, so the job does not wait for one to land before handing over the
next. The job's normal end (and so its error and done records) waits for
the fit of its last window and for its FIT records to land. A fit job
therefore ends at most ``4 N + 512 + T_FIT`` cycles after the same track job
without the fit bit would have ended, where ``N`` is the point count of the
job's last window and ``T_FIT = 7 K + 10 + T_B`` is the FIT records' write
time with an idle bus and ring space: ``K`` masked slots below
``NUM_SLOTS``, seven words each handed to the DMA engine one per cycle, 10
cycles of the DMA engine's own latency, and ``T_B`` the longest time from a
record's last ``W`` beat to its write response.

FIT record
^^^^^^^^^^

Type 0x08, seven words on the report ring. Auxiliary is the slot. The
information field (header bits 63:48) holds the status in bits 55:48 (bit
48 is status bit 0) and the window kind in bits 57:56. Header bits 63:58
are zero.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 1
     - 31:0
     - ``f0`` frequency word (``F_0 + n * step``)
   * - 1
     - 47:32
     - ``f0`` fraction of a step past that word, 16 fraction bits
   * - 1
     - 58:48
     - Points ``N`` of the fitted window
   * - 2
     - 31:0
     - ``Ql``, unsigned, 8 fraction bits
   * - 2
     - 63:32
     - ``|Qc|``, unsigned, 8 fraction bits
   * - 3
     - 31:0
     - ``Qi``, unsigned, 8 fraction bits
   * - 3
     - 63:32
     - ``phi``, signed, turns times 2\ :sup:`32`
   * - 4
     - 31:0
     - ``d``, unsigned, 30 fraction bits
   * - 4
     - 55:32
     - ``|P|``, unsigned mantissa at ``2^X``
   * - 5
     - 31:0
     - Relative RMS residual ``rho``, unsigned, 24 fraction bits
   * - 5
     - 55:32
     - Radius ``r``, unsigned mantissa at ``2^X``
   * - 6
     - 63:40
     - Centre ``zc``, real part, signed mantissa at ``2^X``
   * - 6
     - 39:16
     - Centre ``zc``, imaginary part, signed mantissa at ``2^X``
   * - 6
     - 15:8
     - ``X = E + 1``, signed
   * - 1 to 6
     - other bits
     - Zero

Each value is rounded to the nearest value of its format. ``Ql``, ``|Qc|``,
``Qi``, ``d``, ``rho``, ``r`` and ``|P|`` saturate at the largest value of
their format, and the centre's parts at the signed limits. The point words
of a track job are dumps below 2\ :sup:`50` divided by the unit reference,
so their exponents stay far below 126 and ``X`` always fits its field. The centre, radius and
``|P|`` are in the units of the point words, conjugated for the lower
sideband.

Fit accuracy
^^^^^^^^^^^^

Against the real-arithmetic fit above, computed in double precision on the
same point words: ``f0`` within 0.01 step, ``Ql`` and ``|Qc|`` within 0.1%,
``d`` within 0.03%, ``phi`` within 0.02 degrees and ``1/Qi`` within
``0.001 / Ql``.

Against the seeded resonator, for ``Ql`` from 5,000 to 50,000, ``Ql/|Qc|``
from 0.2 to 0.9 and ``|phi|`` up to 0.5 rad, in windows centred within half
a linewidth of ``f0`` that span 6 to 10 linewidths with at least 8 points
per linewidth: without noise, ``Ql`` and ``|Qc|`` within 1% and ``f0``
within 0.02 linewidth. With Gaussian noise of 0.1% of ``|P|`` per point,
``Ql`` and ``|Qc|`` within 2% on 95% of seeded cases.

These rest on the delay-removed point, which has its own bound: ``z1`` is
within 0.005 dB and 0.02 degrees of the double-precision rotation of the
same point word.

Pulse-side jobs
~~~~~~~~~~~~~~~

A pulse job drives the readout engine through two commands, a play and an
acquisition, each issued for one cycle on ``lr_pulse_cmd_if``. The readout
engine starts a command a fixed number of cycles after its issue (see the
readout engine's latencies), so the issue cycles below fix the pulse timing
exactly. At most one play and one acquisition are active at a time, and they
may overlap each other.

Times are counted from the job's start cycle ``s``, the first cycle in which
the job is active. Every pulse job begins with a lead of ``R`` cycles, where
``R`` is the ``RINGDOWN`` register taken when the job is dispatched. The
pulse side is not quiet during the lead, so a sweep tone that sounded before
the job has rung down before the first pulse. The job's first instruction
cycle is ``s + R + 1``. A command of the instruction in cycle ``e`` is issued
in cycle ``e + 1``.

A play or acquisition is outstanding from its issue cycle through the cycle
in which it ends: an acquisition through its result (``result_valid``, one
cycle before ``fb_valid`` on the port), a play through its last cycle of
``play_active`` (see *Readout engine*). Every command's slot set is the
instruction's or descriptor's slot field ANDed with the descriptor's slot
mask, with slots at or above ``NUM_SLOTS`` removed.

Readout job
~~~~~~~~~~~

A readout job (type 2) plays and acquires the same shot ``N`` times, one shot
period ``T`` apart. Each shot issues one play and one acquisition in the same
cycle, and the acquisition writes a shot record. The job runs like a program
of ``N`` shots, each followed by a wait of ``T - 1`` cycles, and an ``END``.
Shot ``n`` (from 0) has its instruction cycle at ``e_n = s + R + 1 + n T``
and is issued one cycle later, and the ``END`` falls in cycle
``s + R + 1 + N T``.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field (readout job)
   * - 1
     - 15:0
     - Slot mask, the slots of every play and acquisition
   * - 2
     - 9:0
     - Envelope row of the play
   * - 2
     - 26:16
     - Play length, cycles (1 to 1,024)
   * - 3
     - 9:0
     - Weight row of the acquisition
   * - 3
     - 26:16
     - Acquisition length, cycles (1 to 1,024)
   * - 4
     - 23:0
     - Shot period ``T``, cycles (1 or more)
   * - 6
     - 15:0
     - Shots ``N`` (1 to 65,535)
   * - 7
     - 8
     - Shot records carry the integrals
   * - 7
     - 9
     - Shot gaps are free for the sweep side
   * - 7
     - 31:16
     - Acquisition delay, cycles from the acquisition's issue to its window

Word 0 and the watchdog in word 5 are used as for every job. The remaining
bits are ignored. A readout descriptor is refused with a descriptor error,
and nothing is issued, when the mask holds no slot below ``NUM_SLOTS``,
``N`` or ``T`` is 0, or either length is 0 or above 1,024. A period too short
for a shot's play or acquisition to end before the next shot is not refused.
The engine then refuses the next command and the job ends with an overlap
error.

Sequence job
~~~~~~~~~~~~

A sequence job (type 3) runs a program from the 256-entry instruction memory,
starting at the address in word 6 bits 23:16. Word 1 is the slot mask that
limits every play and acquisition of the program, and word 7 bit 8 selects
integrals in shot records as for a readout job. Word 0 and the watchdog are
used as for every job and the other words are ignored. A sequence descriptor
is refused with a descriptor error when its mask holds no slot below
``NUM_SLOTS``.

The host loads the memory through ``MEM_SELECT`` 2 while no pulse job is
active. Instruction ``i`` takes two words: bits 31:0 at ``MEM_ADDR`` ``2i``
and bits 63:32 at ``2i + 1``. The instruction is written when its high word
arrives, together with the low word last written to an even address.
Addresses of 512 and above are ignored. The memory keeps its contents over
jobs and reset, and its contents after power-up are unknown.

The sequencer executes one instruction per cycle. Bits 63:60 hold the opcode.
The table gives the fields of each instruction. Bits not listed are ignored,
and a count or width field of 0 is taken as 1.

.. list-table::
   :header-rows: 1
   :widths: 14 10 22 54

   * - Opcode
     - Name
     - Bits
     - Field
   * - 0x1
     - ``PLAY``
     - 15:0, 25:16, 42:32
     - Slots, envelope row, length in cycles (1 to 1,024)
   * - 0x2
     - ``ACQUIRE``
     - 15:0, 25:16, 26, 42:32, 59:44
     - Slots, weight row, write a shot record, length in cycles
       (1 to 1,024), delay in cycles from the issue to the window
   * - 0x3
     - ``WAIT``
     - 31:0, 33:32, 34
     - Count ``K``, mode (0 cycles, 1 trigger, 2 result), free for the sweep
       side
   * - 0x4
     - ``BRANCH``
     - 15:0, 31:16, 39:32
     - Select, value, target address
   * - 0x5
     - ``TRIGGER``
     - 7:0
     - Width ``W`` of the output pulse, cycles
   * - 0x6
     - ``LOOP``
     - 15:0
     - Count ``K``, the number of times the body runs
   * - 0x7
     - ``NEXT``
     - none
     - End of a loop body
   * - 0x8
     - ``END``
     - none
     - End of the program
   * - 0x0, 0x9 to 0xF
     - illegal
     - none
     - Program error

The instruction in cycle ``e`` at address ``a`` does the following, and the
next instruction runs in the cycle given. Every instruction but a taken
branch or a jumping ``NEXT`` continues at ``a + 1``.

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Instruction
     - Action
     - Next instruction
   * - ``PLAY``
     - Issues a play in ``e + 1``
     - ``e + 1``
   * - ``ACQUIRE``
     - Issues an acquisition in ``e + 1``
     - ``e + 1``
   * - ``WAIT`` cycles
     - Waits ``K`` cycles, including ``e``
     - ``e + K``
   * - ``WAIT`` trigger
     - Waits for the first trigger edge in a cycle ``c >= e``
     - ``c + 1``, or ``c + 1 + R`` when free
   * - ``WAIT`` result
     - Waits for the first cycle ``c >= e`` in which no acquisition is
       outstanding, a result in ``c`` counting as ended
     - ``c + 1``
   * - ``BRANCH``
     - Jumps to the target when ``(mask & select) == value``
     - ``e + 1``
   * - ``TRIGGER``
     - ``trigger_out`` is high from ``e + 1`` to ``e + W``. A trigger issued
       while the output is high restarts the pulse, which then ends in
       ``e + W``
     - ``e + 1``
   * - ``LOOP``
     - Pushes the address ``a + 1`` and the count ``K`` on the loop stack
     - ``e + 1``
   * - ``NEXT``
     - With a count above 1 on top of the stack, decrements it and jumps to
       its address. Otherwise pops the entry and continues
     - ``e + 1``
   * - ``END``
     - Issues nothing more, and the job ends
     - none

The loop stack holds 4 entries, so loops nest four deep. ``mask`` is the
state mask of the latest ended acquisition of the job, zero before the
first. A branch in cycle ``e`` sees the results of cycles before ``e`` only.
A trigger edge is a cycle in which the synchronized trigger is high and was
low in the cycle before. A ``trigger_in`` sampled high at the clock edge that
ends cycle ``k``, after low at the edge before, is an edge in cycle
``k + 2``. Edges before a wait's first cycle are not remembered.

Quiet time
~~~~~~~~~~

``pulse_state.quiet`` is high in every cycle in which no pulse job is active.
During a pulse job it is high in a cycle only when all of these hold:

- the cycle lies in a free interval, and at least ``R`` cycles remain before
  the interval ends,
- no slot is busy,
- no play or acquisition is outstanding.

The free intervals are:

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Source
     - Interval (inclusive)
     - Quiet possible in
   * - ``WAIT`` cycles, free, in ``e`` to ``e + K - 1``
     - ``e + 1`` to ``e + K - 1``
     - ``e + 1`` to ``e + K - 1 - R``
   * - ``WAIT`` trigger, free, edge in ``c``
     - ``e + 1`` to ``c``
     - ``e + 1`` to ``c``
   * - Readout shot ``n`` with free gaps, instruction cycle ``e_n``
     - ``e_n + 1`` to ``e_n + T - 1``
     - ``e_n + 1`` to ``e_n + T - 1 - R``

A free wait on a trigger cannot know its end in advance, so it runs ``R``
cycles longer: the pulse side stops being quiet in the cycle after the edge
and the next instruction runs ``R + 1`` cycles after it. The free bit has no
effect on a wait for a result, because the acquisition it waits for is
outstanding. Every other cycle of a pulse job, including the lead, the
cycles after ``END`` and the job's end records, is not free. So, with a
ring-down ``R``, at least ``R`` cycles without quiet precede every
instruction that follows a free interval and every pulse job's first
instruction. Sweep tones are muted with the tone generator's latency
(*Sample path*).

The ring-down gives the pulses their margin, but the sweep side gets no
notice before quiet time ends: ``quiet`` falls in the first cycle of a pulse
job, and the dispatcher may start one in any cycle. The sweep side measures
only in quiet time, so the first beat of every sweep step (``flag_first``)
lies in a cycle with ``quiet`` high. A step whose first cycle finds ``quiet``
low shows no beat to the demodulator and is started again once quiet time
returns (*Sweep sequencer*, section *Step timing*).

Records and rings
-----------------

Records are sequences of 64-bit words. Each starts with a header word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Header field
   * - 7:0
     - Type
   * - 15:8
     - Length in words, header included
   * - 23:16
     - Job tag
   * - 31:24
     - Auxiliary (type-specific)
   * - 47:32
     - Sequence number, per ring, from 0 after ring initialization
   * - 63:48
     - Information (type-specific)

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 68

   * - Type
     - Ring
     - Length
     - Contents
   * - 0x00 pad
     - any
     - to ring end
     - Written when the next record would straddle the ring end. Only the
       header is written, its length is the number of words left to the end,
       and it takes no sequence number. The host skips it.
   * - 0x01 trace
     - trace
     - ``K + 1``
     - One step. Information is the step index. The body holds the ``K``
       points of the step in slot-position order.
   * - 0x02 dip
     - report
     - 4
     - One candidate. Auxiliary is the slot, information the step index.
   * - 0x03 assign
     - report
     - 3
     - One resonator's outcome, see *Resonator assignment*.
   * - 0x04 segment
     - report
     - 2
     - One segment's state. Information is the segment index.
   * - 0x05 error
     - side's
     - 4
     - The job's error summary.
   * - 0x06 done
     - side's
     - 2
     - The job's completion, always the job's last record.
   * - 0x07 track
     - report
     - 3
     - One slot's tracking decision. Auxiliary is the slot, information the
       outcome.
   * - 0x08 fit
     - report
     - 7
     - One slot's circle fit, see *Circle fit*. Auxiliary is the slot,
       information the status and window kind.
   * - 0x10 shot
     - readout
     - ``K + 2``
     - One acquisition's states, see *Shot records*. Information is the
       shot index.

A trace point word holds the I mantissa in bits 63:40, the Q mantissa in
39:16, the exponent in 15:8 and the flags in 7:0, all signed but the flags.

Dip record body:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 1
     - 31:0
     - Frequency word of the point left of the crossing
   * - 1
     - 47:32
     - Crossing position past that point, in steps (16 fraction bits)
   * - 1
     - 63:48
     - Width at half depth, steps with 4 fraction bits
   * - 2
     - 31:0
     - Depth (baseline minus minimum, magnitude units)
   * - 2
     - 63:32
     - Prominence
   * - 3
     - 9:0
     - Step index of the point left of the crossing
   * - 3
     - 19:16
     - Slot
   * - 3
     - 31:24
     - Flags: 7 edge, 6 unreliable, 5 stitched, 4 merged, 3 extra, 2 missing
   * - 3
     - 63:32
     - Noise level ``L`` of the slot before the deciding point, a running
       mean of ``|m[n] - 2m[n-1] + m[n-2]|`` without the values above four
       times the level (about 1.95 times the rms magnitude noise of one
       point). With ``THRESH_MODE`` 1 the prominence threshold of the
       candidate was ``floor(L * PROM_MULT / 256)``, limited to
       ``2^32 - 1``, and twice that for a start candidate

Segment record body: bits 1:0 attenuation, 3:2 clip retries, 5:4 gap
retries, 8:6 final verdict (0 release, 1 retry lower, 2 released clipped,
3 wait for lock, 4 re-measure, 5 released with gap), 9 clipped seen, 10
unlock seen, 11 gap seen.

TRACK record, information field and body:

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 0
     - 49:48
     - Outcome: 0 hold, 1 retune, 2 lost
   * - 0
     - 50
     - A wide re-search ran
   * - 0
     - 51
     - An unlock re-measure ran
   * - 0
     - 52
     - Lost because a window held an unlocked point after the re-measure
   * - 0
     - 53
     - Lost because the detector dropped a candidate in the deciding pass
   * - 0
     - 54
     - A reliable candidate was chosen in the slot's last window
   * - 1
     - 31:0
     - Old frequency ``f0``
   * - 1
     - 63:32
     - New frequency, ``fc`` for a retune, else ``f0``
   * - 2
     - 31:0
     - Drift ``d`` of the chosen candidate, 0 when none was chosen
   * - 2
     - 39:32
     - Flags of the chosen candidate (DIP record layout), 0 when none
   * - 2
     - 46:40
     - Candidates of the slot received from its last window, saturating
       at 127
   * - 2
     - 63:48
     - Angle of the entry, ``a_new`` for a retune, else ``a0``

Header bits 63:55 and body bits 47 of word 2 are zero. The chosen candidate
is reported whenever the last window had one, even when the outcome is lost
for an unlock or a dropped candidate.

Error record body, counters of points saturating at 65,535:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 1
     - 15:0, 31:16, 47:32, 63:48
     - Points with ``adc_over``, ``dac_clip``, ``gap``, ``unlock``
   * - 2
     - 15:0, 31:16, 47:32, 63:48
     - Clamped points, segment retries, flagged segments, candidates
       dropped by the bin assigner's keep rule
   * - 3
     - 31:0
     - Address of the failed AXI transaction
   * - 3
     - 33:32
     - Its response
   * - 3
     - 40:34
     - AXI error, bus fault, watchdog, descriptor error, FIFO overflow,
       candidate dropped, host abort (bit 34 first)
   * - 3
     - 45:41
     - Illegal instruction, stack overflow, stack underflow, program counter
       overrun, overlap (bit 41 first), of the first program error
   * - 3
     - 46
     - Ring not set up

Done record body: bits 3:0 status (0 ok, 1 host abort, 2 watchdog,
3 descriptor error, 4 AXI error, 5 bus fault, 6 ring not set up, 7 program
error), 15:4 zero, 31:16 points processed, 63:32 cycles from start to end.
The header's information field holds the number of candidates reported,
which is the number of DIP records of the job. A slot arms at one point and
crosses at a later one, so its data of ``n`` points gives at most
``floor(n / 2)`` crossings and one start candidate. In a stitched comb the
stitch pass keeps only the windows that the next sub-band drops, so the
kept crossings of the ``K`` sub-bands are those of one slot's data of
``K P`` points. A search therefore reports at most 8,736 candidates in the
large build (16 slots of 1,024 points and 16 re-search windows of 64
points) and 4,368 in the small build. A track job measures at most three
windows for each slot, of at most ``P``, ``2P`` and ``2P`` points with
``P`` at most 512 (see *Tracking decisions*), so it reports at most 20,528
candidates in the large build and 10,264 in the small build. The 16-bit
field never saturates.

Each ring has base, size, head and tail registers. Sizes are in bytes and a
multiple of 8, and the base is 8-byte aligned. The block owns the head and
the host owns the tail. The ring is empty when head equals tail. A record is
written only when it fits with at least one word left free. The head moves
only after every beat of a record has an OKAY response, so the host never
reads a record before it is in memory. A record is said to be in memory,
or to land, when the head has moved past it. Its words may reach memory
earlier, but the host reads nothing beyond the head. Writing a ring's base
or size sets its head and sequence number to zero.

A record of ``L`` words fits an empty ring wherever its head stands only
when the ring holds at least ``2 L`` words, because a record that would
straddle the ring end needs its pad and itself to fit together. Each ring
therefore has a minimum size of twice its longest record, and a write to
``SIZE`` below it is refused with ``pslverr`` and has no effect. The
minimum is readable in the ring's ``MIN_SIZE`` register.

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 20

   * - Ring
     - Longest record
     - Minimum, large build
     - Minimum, small build
   * - Trace
     - Trace, ``NUM_SLOTS + 1`` words
     - 272 bytes
     - 144 bytes
   * - Report
     - Fit, 7 words
     - 112 bytes
     - 112 bytes
   * - Readout
     - Shot, ``NUM_SLOTS + 2`` words
     - 288 bytes
     - 160 bytes

A ring keeps ``SIZE`` 0 from reset until a size is accepted, and then takes
no record. A job that starts while a ring of its side is below its minimum
is refused: it ends with status 6 (ring not set up) two cycles after its
start and without measuring. Its end records are
written when its end-record ring (report or readout) is set up, and
otherwise it ends without them and the status registers hold the status.

.. list-table::
   :header-rows: 1

   * - Ring
     - Producer
     - When full
   * - Trace
     - Sweep side
     - The sweep side stalls
   * - Report
     - Sweep side
     - The sweep side stalls
   * - Readout
     - Pulse side
     - Shot records are dropped and counted, others stall

Errors and job end
------------------

A job ends with its error record and its done record, in that order, on its
side's ring (report ring for the sweep side, readout ring for the pulse
side). They land after every record of the job that lands, on every ring of
the side, and ``done`` comes once the done record is in memory. No record of
a job lands after its done record, so none lands among the records of the
next job. The per-side status registers hold the tag and status of the last
ended job, and of the last abnormal end its cause and failing address,
because the failed ring may not be able to carry the error record.

A job ends abnormally on a host abort, its watchdog, an SLVERR or DECERR
response to one of its transactions, a bus fault, a descriptor error, a
ring not set up or, on the pulse side, a program error. The side then stops
at a point boundary (``halt``) and drops every record of the side that is
not in memory yet: records still in its units and in the DMA engine's
buffers, and records whose writes are already on the bus. Such writes still
complete but never move the head, and the next records take their space and
sequence numbers. Once the side's rings are idle, the error and done
records are written. An AXI error aborts only the job that issued the
transaction. A response that does not arrive within ``BUS_TIMEOUT`` cycles
sets the bus fault. The AXI manager then stops issuing, and only a reset
clears it.

A host abort is taken from the job's start until its ``done``, in every
state of the job:

- While the job runs, or after its normal end but before its error record
  has been handed to the ring, the abort halts the job with status 1, and
  the end records follow as for any abnormal end.
- Once the job has halted for any cause, or has handed its error record to
  the ring, the abort halts the job and ends it in the next cycle, ``done``
  and ``halt`` together, without further record. The status becomes 1 if
  it was 0, and any other status is kept. Records not yet in memory are
  dropped and never land. So a second abort ends a job whose rings never
  drain, behind a bus that does not answer or a ring that the host leaves
  full.

The watchdog ``W`` (when not zero) bounds every job:

- At cycle ``W`` after its start, a job that is still running, or has
  reached its end but has not yet handed its error record to the ring, is
  halted. The status becomes 2 unless the job had already ended
  abnormally. The end records follow once the rings are idle.
- At cycle ``2 W``, a job that has not ended is halted and ends in the next
  cycle, as for a host abort after the error record. A status of 0 becomes
  2, any other status is kept.

``done`` therefore follows the start by at most ``2 W + 1`` cycles. A job
ends without its end records, or with the error record only, in these
cases alone: a bus fault, a host abort to a job that has halted or handed
its error record to the ring, the ``2 W`` end, an SLVERR or DECERR response
to an end record (the status is kept), and status 6 with the end-record
ring not set up. The ``2 W`` end needs a bus that does not answer with
``BUS_TIMEOUT`` 0, or a ring that the host leaves full, since a ring below
its minimum size is refused and a halt drops every waiting record. In every
case no record of the job lands after its ``done``.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - End
     - Status
     - Records
   * - Normal
     - 0
     - Every record of the job, then the error and done records
   * - Host abort
     - 1
     - The records in memory at the halt, then the end records. To a job
       already halted or past its error record: no further record
   * - Watchdog
     - 2
     - The records in memory at the halt, then the end records. At ``2 W``:
       no further record
   * - Descriptor error
     - 3
     - The end records only
   * - AXI error
     - 4
     - The records in memory at the halt, then the end records
   * - Bus fault
     - 5
     - No further record
   * - Ring not set up
     - 6
     - The end records only, when the end-record ring is set up
   * - Program error
     - 7
     - The records in memory at the halt, then the end records

Pulse-side job end
~~~~~~~~~~~~~~~~~~

The normal end of a pulse job is the first cycle after its ``END`` in which
no play or acquisition is outstanding and the readout engine holds no shot
record on its way to the ring (``records_idle``). The error monitor then
writes the error and done records as for a sweep job, 16 cycles later and
once the readout ring is idle.

The sequencer stops with a program error, and issues nothing more, on:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - Condition
   * - Illegal instruction
     - Opcode 0 or 9 to 15, a ``WAIT`` of mode 3, or a ``PLAY`` or
       ``ACQUIRE`` of length 0 or above 1,024. Nothing of it is issued
   * - Stack overflow
     - ``LOOP`` with 4 entries on the stack
   * - Stack underflow
     - ``NEXT`` with an empty stack
   * - Program counter overrun
     - The instruction at address 255 continues at the next address. Its own
       action is done first
   * - Overlap
     - The readout engine refused a play or an acquisition (``overlap``)

A program error ends the job abnormally with status 7 and its bit in the
error record. A wait that never ends is stopped by the watchdog. A host
abort, the watchdog, an AXI error or a bus fault stop the sequencer in the
cycle of ``halt``, and a command or trigger not yet issued then is dropped.
A ``trigger_out`` pulse that has begun runs to its full width. The error
record of a pulse job has words 1 and 2 zero. Its done record counts the
job's ended acquisitions in the points field (bits 31:16, saturating at
65,535) and zero candidates.

Reset
-----

``rst_n`` resets every control register, the queue, both sides and the
DMA. While ``rst_n`` is low, ``pready`` is low, so no APB access completes,
and no AXI valid is asserted. A burst in flight when reset asserts is
abandoned, so the memory model must be reset with the block. The first APB
access may start in the first cycle after ``rst_n`` rises. A host abort
(``CMD``) stops a side at a point boundary without reset, and a queue flush
drops every queued job that has not started.

Readout engine
--------------

The readout engine plays pulses and integrates readout windows on the
commands of the feedback sequencer, discriminates every window into one state
bit per slot and writes shot records to the readout ring. A command is
issued in one cycle (see *Pulse-side jobs* for the cycle of each
instruction), and the engine starts it a fixed number of cycles later, so the
timing below is exact. In this section ``p`` is the issue cycle of a play and
``a`` that of an acquisition.

Plays
~~~~~

A play has a slot set ``M``, a first envelope row ``R`` and a length ``L``.
Row ``n`` of the play (``n`` from 0 to ``L - 1``) is envelope row
``(R + n) mod 1,024``, and it reaches the DAC port in cycle ``p + 12 + n``.
For every slot ``s`` of ``M`` it plays at frequency ``F_s`` and amplitude

``A'_s = (A_s * E_s + 2^15) >> 16``

where ``A_s`` and ``F_s`` are the amplitude and frequency of the slot's tone
entry active in cycle ``p``, ``E_s`` is the slot's unsigned envelope value in
the row, and the attenuation is 0. ``A'_s`` lies in 0 to 65,534. The DAC
samples then follow *Tone generation*.

The play is active (``play_active``) from ``p + 1`` to ``p + L + 3``, which
covers its last row at the tone generator's input. A length of 0 is taken as
1 and one above 1,024 as 1,024.

Acquisitions
~~~~~~~~~~~~

An acquisition has a slot set ``M``, a first weight row ``R``, a delay ``d``
(0 to 65,535), a length ``N`` (taken as for a play) and a record bit. Its
window is the ``N`` ADC beats on the port in cycles ``w_i = a + 3 + d + i``,
``i`` from 0 to ``N - 1``. Beat ``i`` is weighted for slot ``s`` by the signed
weight ``W_{i,s}`` of weight row ``(R + i) mod 1,024``.

Each beat is mixed as in *Measurement of a point*: the lane sum ``Y`` of
``y_i + j y_q`` over the lanes of the beat, with the unit phasor of the DAC
beat on the port in the same cycle. It is rounded and weighted, and the
integral of slot ``s`` is

``r = (Y + 2^(D - 1)) >>> D``, separately for I and Q, with ``D = 10`` in
the large build and 9 in the small build

``Z_s = sum over the window's beats with adc_valid high of r * W_{i,s}``

``r`` fits 24 bits and ``Z_s`` fits 50 bits, both signed. A beat with
``adc_valid`` low is left out, and the window is not flagged. The integral of
a window is the sum of its valid beats only, so a window without a single
valid beat has ``Z_s = 0``.

The discriminator angle ``theta_s`` and threshold ``T_s`` of every slot are
taken from the tone entries active in cycle ``a``. The unit cosine ``cos``
and sine ``sin`` of the angle are the tone generator's, computed from the
phase ``phi = theta_s * 2^16`` as in *Tone generation*. The integral
``Z_I + j Z_Q`` is rotated by minus the angle at full precision and scaled
by 2\ :sup:`-33` with the floor:

``v_re = (Z_I cos + Z_Q sin) >>> 33``

``v_im = (Z_Q cos - Z_I sin) >>> 33``

Both fit signed 32 bits. The state of slot ``s`` is 1 when ``s`` is in ``M``
and ``v_re > T_s`` as signed numbers, otherwise 0.

With the last beat of the window in ``c = a + 2 + d + N``:

- the state mask is on ``result_mask`` with ``result_valid`` in cycle
  ``c + 13``, which is the cycle in which the acquisition ends,
- ``fb_mask`` carries it with ``fb_valid`` high for one cycle in ``c + 14``,
  and holds it until the next ``fb_valid`` (zero after reset). The feedback
  latency is therefore 14 cycles, against the specification's limit of 24.

The acquisition is active (``acq_active``) from ``a + 1`` to ``c + 13``.

Ownership and busy
~~~~~~~~~~~~~~~~~~

A slot is busy in a cycle when a play on it is issued and accepted in that
cycle or is active, or an acquisition on it is issued and accepted in that
cycle or is active. So a play busies its slots from ``p`` to ``p + L + 3``
and an acquisition from ``a`` to ``c + 13``. ``pulse_state.busy`` carries
this mask.

The pulse side owns a slot at the tone generator's input in every cycle
after a cycle in which the slot is busy, and so owns the slot's DAC beats in
cycles ``t`` with the slot busy in ``t - 9``. An owned slot plays the
frequency of the tone entry taken when the busy time began (the entry cannot
change while the slot is busy) and zero amplitude outside the rows of a
play. Note that the first beats of a window that starts before ``a + 9``,
without a play on the slot, are mixed with the phase of the slot's previous
owner.

Refused commands
~~~~~~~~~~~~~~~~

A play issued while a play is active, or an acquisition issued while an
acquisition is active, is refused. It has no effect at all, and ``overlap``
is high for one cycle in the cycle after the issue. A play and an
acquisition issued in the same cycle both start.

Shot records
~~~~~~~~~~~~

Every accepted acquisition with its record bit set produces a shot record
when it ends. The record enters a queue of two records in the engine in cycle
``c + 13``. When the queue is full, the record is dropped there and counted
in the auxiliary field of the next shot record that enters the queue. The
readout ring drops shot records that do not fit. ``SHOT_DROPS`` counts every
shot record dropped in either place (*Records and rings*), but not the
records that a halt or a reset drops. A full readout ring or a slow bus
never delays a play, an acquisition or a result.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 0
     - header
     - Type 0x10, length ``2 + K``, job tag, auxiliary = shot records
       dropped in the engine since the previous record entered its queue
       (saturating at 255), information = shot index
   * - 1
     - 15:0
     - State mask
   * - 1
     - 31:16
     - Slot set ``M`` of the acquisition
   * - 1
     - 63:32
     - Zero
   * - 2 to ``K + 1``
     - 31:0, 63:32
     - ``v_re`` and ``v_im`` of each slot of ``M`` in ascending slot order

``K`` is the number of slots in ``M`` when the job's descriptor has word 7
bit 8 set, and 0 otherwise. The shot index counts the acquisitions accepted
in the pulse job before this one, from 0 at the job's start, modulo
2\ :sup:`16`, whether they write records or not. ``records_idle`` is low
from the cycle after the issue of an acquisition with its record bit until
the last word of its record has left the engine for the readout ring, or the
record was dropped.

Job end, halt and reset
~~~~~~~~~~~~~~~~~~~~~~~

An abnormal end of a pulse job (``halt``) stops the engine in the cycle of
the halt. The active play and acquisition end without a result, busy falls in
the next cycle, and the shot records held in the engine are dropped. A reset
does the same and also clears ``fb_mask``. The envelope and weight memories
keep their contents over reset. Their contents after power-up are unknown.

Latencies
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - From
     - To
     - Cycles
   * - Play issue ``p``
     - Row 0 on the DAC port
     - 12
   * - Acquisition issue ``a``, delay ``d``
     - First window beat on the ADC port
     - ``3 + d``
   * - Last window beat on the ADC port
     - ``result_valid``
     - 13
   * - Last window beat on the ADC port
     - ``fb_valid``
     - 14
   * - Busy in cycle ``t``
     - Pulse ownership of the DAC beat
     - 9

So a play and an acquisition issued in the same cycle integrate exactly the
returning pulse when ``d`` is 9 plus the loop delay from the DAC port to the
ADC port, in cycles.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Push to a full queue
     - ``pslverr``, the queue is unchanged
   * - Write to a configuration register while a job runs
     - Takes effect for the next job started
   * - Write to a ring's base or size while its side is active
     - ``pslverr``, ignored
   * - Host tone commit and sweep-side commit of one slot in one cycle
     - The host's entry wins
   * - Tone commit while the slot is busy with a pulse
     - The entry becomes active when the slot stops being busy
   * - Play issued while a play is active, or acquisition while an
       acquisition is active
     - Refused, ``overlap`` for one cycle (*Refused commands*)
   * - Play and acquisition issued in one cycle
     - Both start
   * - Shot record while the engine's record queue is full
     - Dropped, counted in the next shot record and in ``SHOT_DROPS``
       (*Shot records*)
   * - Host abort and normal end in one cycle
     - The normal end wins and the abort is ignored
   * - AXI error on the sweep side while a pulse job runs
     - Only the sweep job ends
   * - Two sides' records for AXI at once
     - Order between rings is free, order within a ring is kept
   * - Halt of a search during its tone table commits
     - The commits already started all complete
   * - Host tone commit of a slot while a track job of that slot runs
     - The decision still uses the entry taken at the job's start, and a
       retune's commit replaces the host's entry, pending or active
   * - Host tone commit and retune commit of one slot in one cycle
     - The host's entry wins and the retune is lost, while its TRACK record
       still reports the retune
   * - LO unlock during a track window
     - The window is measured again once after relock and gives no retune.
       An unlocked point in a later window of the slot makes it lost.
   * - Halt during tracking decisions or TRACK records, also while a TRACK
       record waits for report ring space
     - The job ends abnormally. No further TRACK record or commit. Records
       in memory and their commits stand. The record on its way is dropped
       and its retune not committed, or, if its write was already issued,
       written without the commit (*Tracking decisions*)
   * - ``MEM_DATA`` write to the envelope, weight or program memory while a
       pulse job is active, or in the cycle one is dispatched
     - ``pslverr``, nothing is written and ``MEM_ADDR`` is unchanged
   * - ``MEM_DATA`` write to the envelope or weight memory and a read of
       the row by a play or an acquisition
     - The word lands in its row before any later read of that row, in
       whichever cycle the write was accepted. A write that completes in
       cycle ``t`` is seen by every play row on the DAC port from ``t + 13``
       on and by every window beat from ``t + 3`` on, which are the rows read
       from ``t + 1`` on. The order is fixed and does not depend on the cycle
       of the pulse job's dispatch
   * - ``MEM_DATA`` write to the design list while a sweep job is active,
       or in the cycle one is dispatched
     - ``pslverr``, nothing is written and ``MEM_ADDR`` is unchanged
   * - Host abort or watchdog after a pulse job's ``END``
     - The job ends abnormally until its error record has been handed to the
       ring (*Errors and job end*)
   * - Trigger edge before a trigger wait's first cycle
     - Lost, the wait takes the next edge
   * - Result in the cycle of a branch
     - The branch tests the previous mask
   * - ``TRIGGER`` while ``trigger_out`` is high
     - The pulse restarts and ends ``W`` cycles after the new instruction
   * - Halt of a search while a re-search window is offered
     - The request is withdrawn and no further window is sent
