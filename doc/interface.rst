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
     - LO lock, asynchronous, synchronized by two flops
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
the accumulated phase, so the phase is continuous.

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
window starts, and begins at that frequency minus ``floor(P / 2) * step``.
Its points have slot position 0, and its segment records carry the slot in
the auxiliary field. The comb and divide bits are ignored in a track job.

Every sweep tone plays at the amplitude of its slot's active tone table
entry, taken when the job starts, so the host sets the probe power through
the tone table.

A descriptor is refused with a descriptor error, and nothing is measured,
when ``P`` is 0 or above 1,024, the dwell is 0, above 4,096 or not a
multiple of ``LANES``, the repeats exceed 4, or the mask holds no slot below
``NUM_SLOTS``. A comb is also refused when ``P`` is below 64, the dwell is
not a power of two, or ``P * step`` is not a multiple of
2\ :sup:`32` / dwell (each neighbouring tone then falls on a null of the
integrate-and-dump window). A track job is refused when ``P`` exceeds 512.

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
     - The DAC clipped on any beat from the first settle cycle to the last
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
Points measured while ``windows_on`` is high (re-search windows after the
job's own sweep) are never stitched and none of their candidates is
suppressed, even in a comb search.
The first ``h`` points of a slot's data have no derivative. A dip there is
reported by a start candidate, an edge candidate at step ``h-1`` with
fraction and width 0 whose depth and prominence are both taken against the
highest magnitude of the window that follows it (see *Dip detector*).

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
     - Noise level of the slot at the decision, a running mean of
       ``|m[n] - 2m[n-1] + m[n-2]|`` (about 1.95 times the rms magnitude
       noise of one point)

Segment record body: bits 1:0 attenuation, 3:2 clip retries, 5:4 gap
retries, 8:6 final verdict (0 release, 1 retry lower, 2 released clipped,
3 wait for lock, 4 re-measure, 5 released with gap), 9 clipped seen, 10
unlock seen, 11 gap seen.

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
       dropped beyond 64
   * - 3
     - 31:0
     - Address of the failed AXI transaction
   * - 3
     - 33:32
     - Its response
   * - 3
     - 40:34
     - AXI error, bus fault, watchdog, descriptor error, FIFO overflow,
       candidate overflow, host abort (bit 34 first)

Done record body: bits 3:0 status (0 ok, 1 host abort, 2 watchdog,
3 descriptor error, 4 AXI error, 5 bus fault), 15:8 candidates reported,
31:16 points processed, 63:32 cycles from start to end.

Each ring has base, size, head and tail registers. Sizes are in bytes and a
multiple of 8, and the base is 8-byte aligned. The block owns the head and
the host owns the tail. The ring is empty when head equals tail. A record is
written only when it fits with at least one word left free. The head moves
only after every beat of a record has an OKAY response, so the host never
reads a record before it is in memory. Writing a ring's base or size sets
its head and sequence number to zero.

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
side). The per-side status registers hold the tag and status of the last
ended job, and of the last abnormal end its cause and failing address,
because the failed ring may not be able to carry the error record.

A job ends abnormally on a host abort, its watchdog, an SLVERR or DECERR
response to one of its transactions, a bus fault or a descriptor error. The
side then stops at a point boundary, drops its records that were not yet
written and writes its error and done records. An AXI error aborts only the
job that issued the transaction. The failed record's ring head does not
move, and the space is reused by the next record. A response that does not
arrive within ``BUS_TIMEOUT`` cycles sets the bus fault. The AXI manager
then stops issuing, and only a reset clears it.

Reset
-----

``rst_n`` resets every control register, the queue, both sides and the
DMA. While ``rst_n`` is low, ``pready`` is low, so no APB access completes,
and no AXI valid is asserted. A burst in flight when reset asserts is
abandoned, so the memory model must be reset with the block. The first APB
access may start in the first cycle after ``rst_n`` rises. A host abort
(``CMD``) stops a side at a point boundary without reset, and a queue flush
drops every queued job that has not started.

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
   * - Host abort and normal end in one cycle
     - The normal end wins and the abort is ignored
   * - AXI error on the sweep side while a pulse job runs
     - Only the sweep job ends
   * - Two sides' records for AXI at once
     - Order between rings is free, order within a ring is kept

Rules for the parts not built yet
---------------------------------

These rules bind the pulse side, tracking and re-search when they are
built. They are written here so that the units already built keep to them.

- A slot is busy while a play on it is active, or an acquisition on it has
  been issued and has not ended. The one busy signal governs the muting of
  sweep tones, the restart of sweep steps and the activation of committed
  tone entries. A play with no acquisition is busy for its own length only.
- Sweep tones sound only while the pulse side is quiet. A sequence job is
  quiet only in waits and shot gaps that its program marks free, and it
  stops being quiet a programmable ring-down time before such an interval
  ends, so no sweep tone reaches a readout resonator during a circuit or
  leaks into the next integral.
- The host writes a tone entry into its own staging copy, which a commit
  copies whole into the pending copy. The sweep side writes and commits a
  whole entry in one cycle. A half-written entry therefore never becomes
  active.
- When a retune is committed, the entry's discriminator angle is corrected
  by the frequency change times the delay register in the same entry
  update, because every readout integral carries the loop-delay phase.
- A window re-search walks the grid of the sweep that recorded the
  reference. After step ``P - 1`` of slot position ``k`` it continues at step
  0 of position ``k + 1``, and it is clipped to the recorded span, so every
  point is divided by its own reference entry.

Not built yet
-------------

The pulse side (readout engine and feedback sequencer), the bin assigner
with its tracking decisions and tone table commits, and window re-search
are not built. A track job measures its windows and reports their dips,
but nothing is retuned. A readout or sequence job ends at once with a
descriptor error, and the trigger and feedback outputs stay low.
