Error monitor
=============

The error monitor (``lr_err_mon``) ends every job. It judges each segment of
a sweep, counts the error events of the running job, decides when a job has
to stop early, and writes the job's error and done records to the ring of
its side. It holds one small state machine per side (``lr_err_side``) and the
segment judge.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Port
     - Type
     - Use
   * - ``sweep_job``, ``pulse_job``
     - ``lr_job_if.finisher``
     - Start, abort and descriptor in, ``halt``, ``done`` and ``status`` out
   * - ``verdict``
     - ``lr_verdict_if.judge``
     - Segment verdicts for the sweep sequencer
   * - ``lo_locked``
     - input
     - LO lock, already synchronized
   * - ``err_events``
     - ``lr_err_event_if.monitor``
     - AXI errors per side, bus fault, FIFO and candidate overflow
   * - ``norm_points``
     - ``lr_stream_if.monitor`` (``norm_point_t``)
     - Normalizer output, counted per accepted transfer
   * - ``cands``
     - ``lr_stream_if.monitor`` (``cand_t``)
     - Dip detector candidates, counted per accepted transfer
   * - ``sweep_desc_error``
     - input, pulse
     - The sweep sequencer refused the descriptor
   * - ``sweep_chain_done``
     - input, pulse
     - Every candidate of the last point was accepted downstream
   * - ``sweep_units_idle``
     - input, registered
     - The bin assigner's ``idle`` and the circle fit's ``idle``, so no
       tone table commit of the sweep job can still come and no window of
       it is still being fitted
   * - ``pulse_desc_error``
     - input, pulse
     - The feedback sequencer refused the descriptor
   * - ``pulse_chain_done``
     - input, pulse
     - The pulse job reached its normal end (``finished``)
   * - ``pulse_program_error``, ``pulse_program_cause``
     - input, pulse, ``prog_error_t``
     - A program error and its cause bits
   * - ``pulse_records_idle``
     - input
     - The readout engine holds no shot record on its way to the ring
   * - ``pulse_result``
     - input, pulse
     - One ended acquisition (``result_valid``)
   * - ``ring_idle``
     - input, one per ring
     - The DMA holds no record of that ring
   * - ``ring_size``
     - input, one per ring
     - Ring sizes from the register file, checked against ``MIN_SIZE`` at
       each start
   * - ``sweep_records``
     - ``lr_stream_if.source`` (``rec_beat_t``)
     - Error and done records to the report ring
   * - ``pulse_records``
     - ``lr_stream_if.source`` (``rec_beat_t``)
     - Error and done records to the readout ring

Normal end
----------

A sweep job ends normally after ``sweep_chain_done``. We then wait 16 cycles
and then until the trace and report rings are both idle. The 16 cycles
assume that the record of the last candidate reaches the DMA within that
time of ``sweep_chain_done``, so that ``ring_idle`` already covers it. The error record
(4 words) and the done record (2 words) follow back to back on
``sweep_records``, each with ``last`` on its final word. After the done
record has been accepted we wait another 16 cycles and then until the report
ring is idle, which means that its head has moved past both records. Only
then is ``done`` pulsed for one cycle, with ``status`` valid in the same
cycle. The dispatcher drops ``active`` in the next cycle.

The records have the layout given in *Interface specification*, section
*Records and rings*. The done header's information field carries the
candidate count. The monitor leaves the sequence number and the auxiliary
field of both headers, and the error header's information field, at zero.

Abnormal end
------------

A running job stops early on any of these causes. When several arrive in the
same cycle the status is taken from the first in this list:

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Cause
     - Status
     - Detected
   * - Bus fault
     - 5
     - ``err_events.bus_fault`` high in any cycle since reset
   * - AXI error
     - 4
     - ``err_events.axi_error`` of the side high
   * - Descriptor error
     - 3
     - ``sweep_desc_error`` or ``pulse_desc_error``
   * - Ring not set up
     - 6
     - ``rings_ready`` of the side low in the start cycle, taken one cycle
       later like a descriptor error
   * - Program error
     - 7
     - ``pulse_program_error`` (pulse side only)
   * - Watchdog
     - 2
     - Descriptor watchdog ``W`` not zero and ``W`` cycles passed since the
       start cycle
   * - Host abort
     - 1
     - ``abort`` from the dispatcher

The monitor asserts ``halt`` for one cycle, in the cycle after the cause is
seen (for the watchdog, ``W + 1`` cycles after the start cycle). The drain
that follows ends when at least 16 cycles have passed and the side's units
report idle. The monitor then waits for idle rings and writes the records
exactly as for a normal end, with the cause in the done record's status.
The same drain follows ``sweep_chain_done`` on a normal end.

Draining units
~~~~~~~~~~~~~~

A unit either reports idle to the monitor or drops its state within a
bound that the 16-cycle guard covers. Each bound is counted in cycles after
the halt cycle, during which the unit's outputs to the rest of the side
must already be quiet, and the top level's checker asserts it until the
next start of the side.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Unit
     - Drain
     - Outputs that must be quiet
   * - Bin assigner
     - ``idle``, up to 23 cycles at 16 slots
     - Tone table commits
   * - Bin assigner records
     - 0
     - ASSIGN records, re-search windows, ``assign_done``
   * - Tracker
     - 0
     - Retune commits, TRACK and FIT records, windows, ``done``
   * - Circle fit
     - ``idle``, drops its windows at the halt
     - Results to its table
   * - Sample path
     - 0
     - Dumps
   * - Sweep sequencer
     - 0
     - Points, SEG records, reference plans, verdict requests
   * - Normalizer
     - 0
     - Normalized points and both copies of them
   * - Derivative filter
     - 0
     - Filtered points
   * - Dip detector
     - 0
     - Candidates, ``chain_done``
   * - Record units
     - 0
     - DIP and TRACE records
   * - DMA, sweep side
     - rings' ``idle``
     - Reference entries within 0 cycles, records by ``ring_idle``
   * - Feedback sequencer
     - 0
     - Play and acquisition commands, ``pulse_chain_done``
   * - Readout engine
     - 0
     - Results and shot records

The tracker and the bin assigner hand their commits to the tone table
through a multiplexer without registers, so the hand-off adds no cycle.
The record merges ahead of each ring carry the monitor's own end records
too, so they have no bound of their own. Their inputs are bounded above.
The assigner is the only unit that keeps acting after a halt, because a
commit sequence that has begun runs to its end (*Bin assigner*).

The top level forms ``sweep_units_idle`` as the AND of the assigner's and
the circle fit's ``idle`` outputs, both registered. The fit's ``idle`` is
high outside fit jobs. In a fit job the tracker itself waits for it before
its FIT records, so on a normal end it is already high when
``sweep_chain_done`` comes. A halt drops every window of the fit, which is
then idle within the 16-cycle guard. The
pulse side has no unit that reports idle, so its drain is the guard alone.

A host abort is taken in every state of the job. While the job runs, or
after ``sweep_chain_done`` up to the cycle before the error record's header
is first presented, it halts the job as above with status 1. An abort that
finds the job already halted, or its first record beat presented, halts the
job and ends it in the next cycle without further record (*Late end*), and
keeps an abnormal status. An AXI error
or a bus fault before the records are written still ends the job
abnormally: if the job was ending normally, ``halt`` is asserted then, and
the 16-cycle drain starts again.

A bus fault stops the DMA for good, so the monitor keeps it from its first
report until reset and writes no records once it has seen one. A job halted
by a bus fault ends with status 5 as soon as its drain time is over. A job
that already halted for another cause keeps that status and also ends
without records. If the fault arrives while the end records are being
written, the monitor asserts ``halt`` again to drop the partial record and
ends the job in the same cycle. Every later job ends the same way until
reset.

Every ``halt`` makes the DMA engine drop the side's records that are not in
memory, those already on the bus included (*DMA engine and record path*,
section *Errors*). So no record of a job lands after its ``done``, whatever
the end.

Late end
--------

The watchdog keeps running until ``done``, so that a job always ends, even
when a ring cannot drain. With ``W`` the descriptor watchdog and the cycles
counted from the start cycle:

- At ``W`` cycles, a job in any state before its first record beat is
  halted: running, in its drain, or waiting for idle rings, after a normal
  or an abnormal end. The halt drops what is left in the side's rings and
  units, including a record that a producer left half written. The status
  becomes 2 if it was 0, the watchdog flag of the error record is set, and
  the 16-cycle drain and the wait for idle rings follow as usual.
- At ``2 W`` cycles, a job that has still not ended is halted and ends in
  the next cycle, ``done`` and ``halt`` together, without writing any
  further record. A normal status becomes 2, and any other status is kept.
  The host reads it in the side's ``RUN`` and ``ABORT`` registers.

A host abort to a job that has halted, or from the first record beat on,
ends the job in the same way as the second case, with status 1 unless an
abnormal status is set. If it comes in the drain while a unit of the side
is still busy, the monitor asserts ``halt`` in the next cycle as usual but
holds ``done`` until the units are idle, so no tone table commit of the job
follows its ``done``. That holds the end back by at most 23 cycles at 16
slots. The late end at ``2 W`` is never held, because the halt at ``W``
leaves the units the ``W`` cycles until then, and no search reaches its
commit sequence within 23 cycles of its start.

So with ``W`` not zero, ``done`` comes at most ``2 W + 1`` cycles after the
start cycle. The second case covers a bus that stalls a burst without a bus
timeout (``BUS_TIMEOUT`` 0 or longer than ``W``) and a full ring that the
host does not free. Records already handed to the AXI bus before the halt
may still reach memory but never move the head.

Pulse-side jobs
---------------

The pulse side uses the same state machine with the feedback sequencer's
signals. ``pulse_chain_done`` starts the normal end. The wait for idle rings
before the records waits for the readout ring to be idle and for
``pulse_records_idle``, so the last shot record is in memory before the
error record is written. A descriptor error comes one cycle after the start,
so ``halt`` follows two cycles after the start cycle.

A program error ends the job like any other cause, with status 7. The cause
bits of the job's first program error, all those seen in that cycle, are in
bits 45:41 of the error record's last word. Words 1 and 2 of a pulse job's error record
are zero, and its done record counts ``pulse_result`` pulses in the points
field and no candidates.

Segment verdicts
----------------

The sequencer raises ``req`` with the segment state and holds both until
``ack``. ``ack`` is high for exactly one cycle, the cycle after ``req`` was
first seen high, and ``verdict`` is valid in that cycle. The sequencer must
drop ``req`` in the cycle after ``ack``, so one verdict can be given every
two cycles.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Segment state, first match
     - Verdict
   * - The side has halted, or no sweep job is active
     - ``VERDICT_ABORT``
   * - ``flags.unlock`` set, or ``lo_locked`` low in the request cycle
     - ``VERDICT_WAIT_LOCK``
   * - ``flags.clipped`` set and ``retries`` below 3
     - ``VERDICT_RETRY_LOWER``
   * - ``flags.clipped`` set and ``retries`` 3
     - ``VERDICT_RELEASE_CLIPPED``
   * - ``flags.gap`` set and ``gap_retries`` 0
     - ``VERDICT_REMEASURE``
   * - ``flags.gap`` set and ``gap_retries`` 1 or more
     - ``VERDICT_RELEASE_GAP``
   * - Otherwise
     - ``VERDICT_RELEASE``

We check ``lo_locked`` at the request as well as the segment's own unlock
flag, because a lock loss right at the end of the dwell may not have reached
the sequencer's flag yet. Unlocked data is never released.

Counters
--------

The counters and flags of a job are cleared at its start and collect from
the cycle after the start until the cycle before the end records are
written. Every counter is 16 bits wide and saturates at 65,535. A job has
at most 20,528 DIP records (*Interface specification*, section *Records and
rings*), so the candidate count never gets there, and the side's checker
asserts that it does not.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Record field
     - Counts
   * - ``adc_over``, ``dac_clip``, ``gap``, ``unlock``, ``clamp``
     - Accepted ``norm_points`` transfers with that flag set
   * - segment retries
     - Verdicts ``RETRY_LOWER``, ``WAIT_LOCK`` and ``REMEASURE``
   * - flagged segments
     - Verdicts ``RELEASE_CLIPPED`` and ``RELEASE_GAP``
   * - candidate overflow
     - Cycles with ``err_events.cand_overflow`` high
   * - points (done record)
     - Accepted ``norm_points`` transfers
   * - candidates (done header)
     - Accepted ``cands`` transfers, one for each DIP record
   * - cycles (done record)
     - Cycles from the start cycle to the cycle before the error record's
       header is first presented

The flag bits of the error record's last word are set when their event was
seen in the same window. The host abort and descriptor error bits are only
set while the job is still running, like the causes themselves. The AXI
address and response are those of the first AXI error of the job. FIFO
overflow and candidate overflow are recorded but do not stop the job.

Verification
------------

The monitor is tested at the top level in every test that ends a job. A job
with more than 255 DIP records takes too long there, so the candidate count
has its own unit testbench (``dv/tests/err_mon``). It drives ``lr_err_mon``
through a flat-port wrapper, for ``NUM_SLOTS`` of 16 and 8, under both
simulators of the flow. Sweep jobs take 0, 255, 256 and a few hundred
candidates, and as many as a job of the build can have (20,528 at 16 slots
and 10,264 at 8). The candidate and point streams have random valid and
ready, and the record stream a random ready.

Each done record is compared with counts that the test keeps of what it
drove: the header's information field, bits 15:4 zero, the points, the
status and the cycles as defined above. One job ends by a host abort, and
one runs beside a pulse job, whose done record must report no candidates.

Two further sweep jobs are halted by a host abort while
``sweep_units_idle`` is held low for 40 cycles. In the first, no record
and no ``done`` may come while it is low, and the error record must follow
within three cycles of its rise. In the second, a late abort in the drain
must assert ``halt`` at once and end the job within two cycles of the rise,
without records.

The watchdog has a test of its own in the same testbench, which numbers the
cycles from the start cycle and expects the halt in cycle ``W + 1``:

- Jobs that nothing else ends (three ``W`` from 60 to 400, 65,536 and
  65,537) must then write their end records with status 2 and the watchdog
  flag before cycle ``2 W + 1``.
- Jobs whose trace and report rings never go idle (``W`` of 1, 2, 3, 16,
  two random values up to 600 and one from 32,768 to 65,535) must halt
  again and end in cycle ``2 W + 1``, without records.
- Jobs whose ``sweep_chain_done`` comes 5 cycles before, in or one cycle
  after cycle ``W`` must still halt in cycle ``W + 1`` with status 2.
- A job with ``W`` all ones must end normally without any halt.

The jobs run in a random order, so that every job starts while the side
still holds the watchdog of the one before.

The side's checker asserts that no end record is presented and no ``done``
is pulsed while the side's units are busy. The top level's checker asserts
the drain bounds above, and that no tone table commit of a sweep-side job
(an assignment or a retune) lands after the job's ``done``, or after the
next sweep-side start, at which the assigner must be idle.

Limits
------

- The recovery policy of tracking (retune, hold and lost) lives in the
  tracking unit and the window re-search of a missing resonance in the bin
  assigner (*Tracking decisions*, *Bin assigner*). The monitor ends a sweep
  job on their end of chain.
- A record field for an LO unlock seen during the job. Unlocked points are
  counted, and a segment measured while unlocked is re-measured.
