Sweep sequencer
===============

The sweep sequencer (``lr_sweep_seq``) runs search and track jobs. It steps
the sweep tones, tells the demodulator when to settle, integrate and dump,
collects the dumped points of each segment of 16 steps in a two-bank buffer,
asks the error monitor for a verdict on the segment, and then either
measures the segment again or releases its points in sweep order to the
normalizer. Every released segment also produces a SEGMENT record for the
report ring.

The unit is split into these parts:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Role
   * - ``lr_sweep_setup``
     - Descriptor check and per-job constants (slots, positions, frequency
       offsets, settle and dwell counts)
   * - ``lr_sweep_timer``
     - Settle, dwell and dump timing of one step
   * - ``lr_sweep_segment``
     - Segment state machine: steps, restarts, verdicts, retries, track
       windows, tone outputs
   * - ``lr_sweep_buffer``
     - Two segment banks (``lr_ram_sp``), write side from the dump stream,
       drain side in sweep order
   * - ``lr_sweep_release``
     - Output FIFO of four points and the 32-cycle spacing guard
   * - ``lr_sweep_record``
     - SEGMENT record emitter, one record held
   * - ``lr_sweep_window``
     - Re-search window requests, grid offset, clipping and step timing of
       each window

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Port
     - Type
     - Use
   * - ``job``
     - ``lr_job_if.unit``
     - Start, descriptor and halt of the sweep side
   * - ``tone``
     - ``lr_tone_src_if.source``
     - Sweep tones: on, frequency, amplitude and attenuation per slot
   * - ``pulse_state``
     - ``lr_pulse_state_if.sink``
     - ``quiet`` mutes the sweep tones and restarts steps
   * - ``demod``
     - ``lr_demod_ctrl_if.source``
     - Integration control in ADC port time
   * - ``dump``
     - ``lr_stream_if.sink`` (``dump_t``)
     - Dumped points, one slot per transfer; ``ready`` is always high
   * - ``lo_locked``
     - input
     - LO lock, already synchronized
   * - ``verdict``
     - ``lr_verdict_if.requester``
     - Segment verdicts from the error monitor
   * - ``tone_table``
     - ``lr_tone_table_if.reader``
     - Sweep amplitudes and the centres of track windows
   * - ``points``
     - ``lr_stream_if.source`` (``point_t``)
     - Released points to the normalizer
   * - ``seg_records``
     - ``lr_stream_if.source`` (``rec_beat_t``)
     - SEGMENT records to the report ring
   * - ``ref_plan``
     - ``lr_stream_if.source`` (``ref_plan_t``)
     - Reference read plan of a search with division on
   * - ``window``
     - ``lr_window_if.sequencer``
     - Re-search window requests, and ``windows_on``
   * - ``desc_error``
     - output, pulse
     - The descriptor was refused

Job start
---------

In the start cycle of a job the setup computes the constants of the job. It
forms ``P * step`` and ``(P / 2) * step`` by shift and add over the 11 bits of
``P`` (no multiplier), then walks the slots once to give each active slot its
comb position and its frequency offset. The setup result comes
``NUM_SLOTS + 13`` cycles after the start cycle (29 cycles in the large build,
21 in the small one). At that cycle either ``desc_error`` pulses or the job
is accepted. The first step of an accepted job begins three cycles later.

A descriptor is refused, and nothing is measured or released, when any of
these holds:

- ``P`` is 0 or above 1,024.
- The dwell is 0, above 4,096 or not a multiple of ``LANES``.
- The repeats exceed 4 (``repeats_log2 > 4``).
- The mask holds no slot below ``NUM_SLOTS``.
- The job type is readout or sequence.
- A search comb has ``P`` below 64, a dwell that is not a power of two, or
  ``(P * step) mod 2^32`` that is not a multiple of ``2^32 / dwell``.
- A track job has ``P`` above 512.
- A search matches against the design list (``desc.use_design_list``)
  while the job's shadowed ``TOLERANCE`` (``cfg.tolerance``) is zero. The
  shadow is the register's value in the dispatch cycle, so a write in that
  cycle or later does not change the outcome.

The register file's unit testbench (``dv/tests/regs``, ``test_regs_setup``)
feeds the setup from the register file's job port. It checks the last rule
for search and track jobs, with and without the design list, with the
shadow zero or not and a ``TOLERANCE`` write from three cycles before to
three cycles after the dispatch decision.

After ``desc_error`` the sequencer stays idle until the error monitor halts
the job.

A search with division on sends one reference plan, valid from the cycle
after the setup result and held until it is accepted:
``{base = ref_base, rec_slots = K, rec_points = P, first_pos = 0,
first_step = 0, count = K * P, window = 0}``. Track jobs never send a plan.

Frequencies
-----------

A search runs one window. In single-tone mode it uses the lowest masked slot
(``K = 1``). In comb mode it uses every masked slot, and position ``k`` counts
the masked slots in ascending order. The slot at position ``k`` plays
``start + (k * P + n) * step`` (mod 2\ :sup:`32`) on step ``n``.

A track job runs one single-tone window of ``P`` steps for each masked slot,
in ascending slot order. The window of slot ``s`` plays
``f_s - floor(P / 2) * step + n * step`` on step ``n``, where ``f_s`` is the
frequency of the slot's active tone table entry, taken at the start of the
job together with the amplitudes. The comb and divide bits are ignored in a
track job.

All frequencies are built with adders: a register holds position 0 of the
current step, and each slot adds its offset (``k * P * step``, zero in a
track job) in the cycle the step starts.

Step timing
-----------

Every step has the same shape in ADC port time, with
``D = R * dwell / LANES`` integration cycles (``R = 2^repeats_log2``) and
``S = max(settle, 32 - D)`` settle cycles (``S = settle`` when ``D >= 32``):

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Cycle of the step
     - Outputs
   * - 0
     - New frequencies and attenuation on ``tone``, ``flag_first``
   * - ``D_TONE`` to ``S - 1``
     - ``flag_en`` (settle)
   * - ``S`` to ``S + D - 1``
     - ``flag_en``, ``acc_en``; ``acc_first`` in cycle ``S`` only
   * - ``S + D``
     - ``dump``, with ``flag_en`` and ``acc_en`` low
   * - ``S + D + 1``
     - Idle; the next step starts in cycle ``S + D + 2``

A step therefore takes ``S + D + 2`` cycles, at least 34. ``flag_en`` opens
``D_TONE`` cycles into the step (the tone generator's latency, see *Sample
path*), when the step's frequencies and attenuation reach the DAC port, so the
clip flag of a point never sees the last beats of the step before it. With
``S`` below ``D_TONE`` it opens with the dwell, and with ``S`` equal to zero,
cycle 0 is also the first integration cycle. ``exp_adjust`` is
``atten - repeats_log2`` in every cycle. ``demod.slots`` holds the slots of
the current window. The user must set ``settle`` to at least the tone
generator latency plus the loop delay, because the sequencer does not delay
its control against the DAC.

The tones of a window are on from its first step until its last segment is
released, at the frequencies of the latest step. Only the slots of the
window take new frequencies, so a silent slot keeps its last one. Between
two track windows, and between re-search windows, every tone is off until
the next window's first step. The
amplitude of each slot is the amplitude of its active tone table entry, taken
at the start of the job. While ``pulse_state.quiet`` is low every sweep
amplitude is zero, and the attenuation of every slot is the attenuation of
the segment being measured.

A step never starts while ``quiet`` is low. The sequencer launches a step in
the cycle before its cycle 0, with ``quiet`` high in that cycle, but the
pulse side gives no notice before quiet time ends, so ``quiet`` can fall in
cycle 0 itself (a pulse job dispatched in that cycle). The step is then
dropped at once: ``flag_first``, ``flag_en``, ``acc_first`` and ``acc_en``
stay low in cycle 0, and only the new frequencies reach ``tone``, muted.
When ``quiet`` is low in any later settle or integration cycle, the step is
dropped with ``flag_en`` and ``acc_en`` going low in the next cycle. In both
cases it is started again from cycle 0 one cycle after ``quiet`` is seen
high. The restarted step clears the demodulator's flags and accumulators
with its own ``flag_first`` and ``acc_first``.

Segments and verdicts
---------------------

Steps are grouped in segments of 16. The last segment of a window holds
``P - 16 * floor((P - 1) / 16)`` steps. Each dump brings ``K`` transfers on
``dump`` (one per slot, in the order the demodulator sends them), and each is
written to the measuring bank at ``{row, slot}``. When every row of the
segment has arrived, the sequencer raises ``verdict.req`` with the segment
state and holds both until ``verdict.ack``, which is one cycle long and
carries the verdict. ``req`` drops in the cycle after ``ack``.

The segment state sent with the request:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``index``
     - Segment index within the window (0 to 63)
   * - ``atten``
     - Attenuation of this measurement, 0 at the first measurement
   * - ``retries``
     - Measurements so far that ended in ``RETRY_LOWER``
   * - ``gap_retries``
     - Measurements so far that ended in ``REMEASURE``
   * - ``flags.clipped``
     - Any point of this measurement had ``adc_over`` or ``dac_clip``
   * - ``flags.unlock``
     - ``lo_locked`` was low in any cycle from the start of this measurement
       until its last row arrived (waits for ``quiet`` included)
   * - ``flags.gap``
     - Any point of this measurement had ``gap``

The sequencer acts on the verdict it gets and does not judge the segment
itself:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Verdict
     - Action
   * - ``RELEASE``
     - Release the bank
   * - ``RELEASE_CLIPPED``, ``RELEASE_GAP``
     - Release the bank with ``flagged`` on every point
   * - ``RETRY_LOWER``
     - Measure the segment again with the attenuation one higher (held at 3)
   * - ``REMEASURE``
     - Measure the segment again at the same attenuation
   * - ``WAIT_LOCK``
     - Wait until ``lo_locked`` is high, then measure again at the same
       attenuation
   * - ``ABORT`` or any other code
     - Stop measuring and turn the tones off; released banks still drain,
       and the unit waits for the halt

A new measurement starts again at the first step of the segment, which is an
ordinary phase-continuous frequency step. Attenuation, retry counts and the
flags seen go back to zero for the next segment.

Release
-------

A released bank is drained while the next segment is measured into the
other bank. Measurement of a segment waits until its bank has drained. The
drain reads one point per cycle into a four-entry FIFO and builds the point
stream in sweep order: step major, positions ascending, and in a track job
window after window.

A point leaves the FIFO only when the previous point of the same slot left at
least 32 cycles earlier. Every row starts with the slot at position 0, so
this one guard also keeps rows at least 32 cycles apart. ``valid`` does not
depend on ``ready``, and a presented point is held until it is taken.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Point field
     - Value
   * - ``word``
     - The dumped point of the released measurement, with flags added as
       below
   * - ``slot``
     - Tone slot
   * - ``slot_pos``
     - Comb position in a search, 0 in a track job
   * - ``step``
     - Step index ``n`` within the slot's span or window
   * - ``freq``
     - Frequency word the point was measured at
   * - ``last``
     - ``n = P - 1``
   * - ``sweep_last``
     - ``last`` on the highest position of the final window

The flags of a released point are the demodulator's ``adc_over``,
``dac_clip`` and ``gap`` of the released measurement, plus:

- ``unlock`` on every point of a segment when ``lo_locked`` was low during
  any of its measurements or a verdict was ``WAIT_LOCK``, so a segment
  measured again after relock keeps the flag.
- ``retried`` on every point of a segment that was measured more than once.
- ``flagged`` on every point of a segment released by ``RELEASE_CLIPPED`` or
  ``RELEASE_GAP``.

SEGMENT record
--------------

Each released segment gives one record of two words, pushed when the release
verdict is acted on. The release waits while the previous record has not
been taken. The header is ``{kind = REC_SEGMENT, length = 2, tag =
desc.tag, aux, info = segment index, seq = 0}``. ``aux`` is 0 in a search
and the window's slot in a track job.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Body bits
     - Field
   * - 1:0
     - Attenuation of the released measurement
   * - 3:2
     - Clip retries
   * - 5:4
     - Gap retries
   * - 8:6
     - Final verdict (``verdict_e``)
   * - 9
     - Clipped seen in any measurement of the segment
   * - 10
     - Unlock seen in any measurement of the segment, or a ``WAIT_LOCK``
       verdict
   * - 11
     - Gap seen in any measurement of the segment
   * - 63:12
     - Zero

Window mode
-----------

Once the final segment of the job's own windows has been released, the
sequencer measures re-search windows on request. Tracking sends them in a
track job and the bin assigner in a search job, through ``window`` as
``window_t``. The sequencer waits for a request with ``window.ready`` high.
``ready`` is high in every cycle of that wait in which no reference plan is
waiting to be taken, and low in every other cycle, so the sequencer takes a
request only between windows. A request is taken in a cycle with ``valid``
and ``ready`` high. ``windows_on`` is high from the cycle after the first
request of the job is taken until the job ends.

With the request taken in cycle ``t``, the sequencer forms the window's
constants in cycles ``t + 1`` to ``t + 5``: the grid offset ``k0 * P`` by
shift and add over the four bits of ``first_pos``, the number of points
``N'``, the segment count and the step timing for the window's repeats. The
window then starts like a segment. With its bank free and ``quiet`` high,
cycle 0 of its first step is cycle ``t + 9``. In a search with division on
the window's plan is valid from cycle ``t + 7`` and held until it is taken.

A window is measured as a single tone on ``data.slot``:

- Step ``n`` plays ``data.start + n * desc.step``. The slot's amplitude is
  the one taken at the job's start, and every other slot is off.
- ``R = 2^data.repeats_log2`` sets the integration cycles and the settle
  stretch as in *Step timing*, and ``exp_adjust`` is
  ``atten - data.repeats_log2``.
- ``N'`` is ``data.points`` in a track job. In a search it is clipped to the
  recorded span, ``min(data.points, K P - (first_pos P + first_step))``.
- Segments are counted from the window's first step, and the last holds
  ``N' - 16 * floor((N' - 1) / 16)`` steps. Verdicts, retries, flags and
  the restarts around pulses work as in the job's own windows. The SEGMENT
  record's ``aux`` is ``data.slot`` in both job types, and its ``info`` is
  the segment index within the window.

The released points of a window carry:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Point field
     - Value
   * - ``slot``
     - ``data.slot``
   * - ``slot_pos``, ``step``
     - The grid walk: the first point has ``first_pos`` and ``first_step``.
       In a search, after step ``desc.points - 1`` the step returns to 0
       and the position goes up by one. In a track job the step counts on.
   * - ``freq``
     - Frequency word the point was measured at
   * - ``last``
     - On the window's final point
   * - ``sweep_last``
     - On the final point of a window with ``data.last``

The plan of a search window with division on is ``{base = ref_base,
rec_slots = K, rec_points = P, first_pos, first_step, count = N',
window = 1}``, so the DMA engine reads each point's own reference entry. A
track window sends no plan, and its walk is neither clipped nor carried. The requester must
keep ``data.points`` within 1 to 1,024, ``data.repeats_log2`` at 4 or
below, and in a search the first point inside the span (``first_pos < K``
and ``first_step < P``). The checker flags a request outside these limits.

Halt and job end
----------------

``job.halt``, and the end of the job (``active`` low), clear every register
of the unit in the next clock edge. From the cycle after the halt no point,
record, plan, verdict request or integration control is presented, and the
tones are off. The contents of the banks are not cleared. They are never read
before they are written again.

Assertions
----------

``lr_sweep_seq_checker`` is bound to the unit and disabled in reset and in
the halt cycle. It checks:

- Points leave in sweep order (step and position as expected after the
  previous point), so each leaves once, and ``sweep_last`` comes with
  exactly ``K * P`` points (windows times ``P`` in a track job).
- ``last`` and ``sweep_last`` match the point's step and position.
- No point leaves before its segment got a release verdict (released points
  never exceed the points of released segments).
- Points of one slot are at least 32 cycles apart, and rows too.
- ``points``, ``seg_records`` and ``ref_plan`` hold valid and data until
  taken.
- ``verdict.req`` and its state are held until ``ack``, ``ack`` comes only
  with ``req`` or in the cycle after a halt that withdrew ``req``, ``req``
  drops after ``ack``, and ``RETRY_LOWER`` never comes at attenuation 3.
- ``flag_first`` starts a step only when none runs, ``flag_en`` is high
  exactly from ``D_TONE`` cycles after it (or with ``acc_en``) to the last
  integration cycle of a step that was not dropped, ``acc_first`` only with
  ``acc_en``, ``dump`` only right after the last integration cycle and
  never while the demodulator is busy.
- No step starts and no step continues while ``quiet`` is low, and sweep
  amplitudes are zero while ``quiet`` is low or the tones are off.
- The measure side never writes a bank that is waiting to drain, and the
  drain never pushes into a full output FIFO.
- Everything is idle in the cycle after a halt.
- Window points follow the job's own sweep. Each belongs to the oldest
  taken window whose points have not all left, carries its slot and the
  expected grid walk, and ``last`` and ``sweep_last`` fall on the window's
  final point (``sweep_last`` only with ``data.last``).
- A request holds ``valid`` and ``data`` until taken, has 1 to 1,024 points
  and at most 4 as ``repeats_log2``, and in a search starts inside the
  recorded span. ``ready`` comes only between windows, with no plan waiting.
- ``windows_on`` rises only after a taken request and stays high for the
  rest of the job.

Timing and size
---------------

The unit has no multiplier. The longest paths are 32-bit adders, either
behind a 16-way multiplexer (point frequency, track window centre) or fed by
a register of wide fan-out (the tone frequency of every slot). The banks are
two ``lr_ram_sp`` of ``16 * NUM_SLOTS`` words of 64 bits.

A trial synthesis of the unit alone, at the slow corner with its ports left
unconstrained, met the 10.42 ns clock by the synthesis estimate of the
layout in both builds:

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Spare time
   * - Large (16 slots)
     - 14,933
     - 2,532
     - 0.04 ns
   * - Small (8 slots)
     - 10,367
     - 1,805
     - 0.15 ns

The synthesis trades spare time for area, so the small margins reflect small
adders rather than long paths. These figures predate the window mode and were not
measured again after it was added. By its own guess a build for speed would
leave about 4 ns.
