Tracking decisions
==================

The tracking unit (``lr_track``) decides, in a track job, whether each
masked slot is retuned, held or lost. It watches the candidates of the dip
detector as they leave towards the record formatter, keeps the best one of
each slot, and at the end of every pass decides the slots measured in it.
A slot that needs another window gets one in the next pass, which the unit
requests from the sweep sequencer. When no slot needs a window, it writes one
TRACK record per slot, commits the retuned entries to the tone table and
signals the end of the job's chain to the error monitor. In a fit job (a
track job with the fit bit set) it then writes one FIT record per slot from
the circle fit's result table before it signals the end.

The rules seen at the ports (candidate frequency, drift, choice, outcomes,
wide re-search, unlock re-measure, angle correction and the TRACK record)
are in *Interface specification*, section *Tracking decisions*. This note
describes how the unit carries them out.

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
     - Start, descriptor, configuration shadow and halt
   * - ``cands``
     - ``lr_stream_if.monitor`` (``cand_t``)
     - Candidates, taken in a cycle with ``valid`` and ``ready``
   * - ``points``
     - ``lr_stream_if.monitor`` (``point_t``)
     - Released points of the sweep sequencer, for their ``unlock`` flag
   * - ``cand_overflow``
     - input
     - The detector dropped a candidate beyond its limit
   * - ``chain_done``
     - input
     - The dip detector's end of a pass
   * - ``window``
     - ``lr_window_if.requester``
     - Re-search windows to the sweep sequencer
   * - ``tone_table``
     - ``lr_tone_table_if.writer``
     - Reference entries and retune commits
   * - ``records``
     - ``lr_stream_if.source`` (``rec_beat_t``)
     - TRACK and FIT records to the report ring
   * - ``fit``
     - ``lr_fit_if.reader``
     - The circle fit's ``idle`` and its result table, read one slot at a
       time with one cycle of latency
   * - ``report_idle``
     - input
     - The DMA engine holds no report record and has none in flight
   * - ``report_head``
     - input, 24 bits
     - Head of the report ring (byte offset)
   * - ``done``
     - output, pulse
     - Every decision is made, recorded and committed, and in a fit job
       every FIT record is handed over

The unit acts only in track jobs. In a search job it stays idle and never
drives a request, a record, a commit or ``done``.

Job start
---------

In the start cycle of a track job the unit takes the active entry of every
slot (frequency ``f0``, amplitude, angle ``a0``, threshold), which is the
same copy the sweep sequencer centres its windows on. The slots of the job
are the masked slots below ``NUM_SLOTS``. Over the next 11 cycles it forms
``floor(P / 2) * step`` and ``P * step`` by shift and add, the offsets of
the first window and of the wide window below ``f0``.

Candidates
----------

Every candidate taken on ``cands`` passes ten register stages before its
slot's best is updated:

#. The candidate's fields are registered.
#. ``frac * step`` (16 by 32 bits) is formed over two register stages.
#. The product is rounded, ``prod[47:16] + prod[15]``.
#. The rounded fraction is added to the candidate's frequency, giving ``fc``.
#. ``d = fc - f0`` of the candidate's slot.
#. ``|d|`` is formed, and ``d * DELAY`` (32 by 24 bits, signed) over two
   register stages.
#. The correction is rounded to 16 bits, ``prod[39:24] + prod[23]``.
#. The new angle ``a0 - correction`` is formed.
#. The candidate is compared with its slot's best and replaces it when it
   is reliable and nearer, or equally near and deeper. The slot's candidate
   count goes up by one, saturating at 127.

The best of each slot is held in flops: valid, ``d``, ``|d|``, depth, flags
and the new angle. The compare reads and writes a slot's best in one cycle,
so candidates of one slot in consecutive cycles need no forwarding. A
candidate that leaves the detector first sits earlier in the pipeline, so
equal candidates keep the first.

The ``unlock`` flag of every released point is or-ed into its slot's unlock
bit, and ``cand_overflow`` into the pass's drop bit.

Passes
------

The job's own windows are the first pass. The dip detector pulses
``chain_done`` when every candidate of a pass has been taken. The unit then
waits until its candidate pipeline is empty and decides the slots of the
pass, one slot per cycle in ascending order, as the list in *Interface
specification* gives. A slot either reaches its final outcome or is marked
for a window in the next pass:

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Next window
     - Points
     - Start
   * - Unlock re-measure of a first window
     - ``P``
     - ``f0 - floor(P / 2) * step``
   * - Wide re-search
     - ``2P``
     - ``f0 - P * step``
   * - Unlock re-measure of a wide window
     - ``2P``
     - ``f0 - P * step``

Every request has ``first_pos = 0``, ``first_step = 0`` and the job's
repeats. The requests of a pass leave in ascending slot order, one per
marked slot, and the last one carries ``data.last``. Each request is formed
in the cycle before it is presented and is held until it is taken. The
best, the count and the unlock bit of a marked slot, and the pass's drop
bit, are cleared before its first request, so only the slot's latest window
counts. The unit then waits for the pass's ``chain_done`` again.

Records and commits
-------------------

After a pass that marks no slot, the unit writes the TRACK records in
ascending slot order, one at a time. A record is presented only while
``report_idle`` is high, and the unit keeps the report ring's head of that
cycle. Its three beats are held until taken. The unit then waits until the
record is in memory, which it takes to be the first cycle with
``report_idle`` high and ``report_head`` different from the kept head. The
DMA engine moves the head only after the record's last OKAY response, and a
record always moves it by at least one word, so the test is exact. In that
cycle a retune raises ``tone_table.commit`` for one cycle with the slot and
the entry ``{fc, amplitude, a_new, threshold}``, where ``fc`` is ``f0 + d``,
and the unit goes on to the next slot of the job.

Without the fit bit, ``done`` pulses for one cycle in the cycle after the
last record is in memory. In the top level it replaces the dip detector's
``chain_done`` as the error monitor's end of the chain in a track job, so
the error and done records follow the TRACK records on the report ring. Because ``done`` waits
for memory, a host abort or a watchdog expiry while a TRACK record waits for
ring space still finds the job running and ends it abnormally.

We wait for an idle report ring before the first record too, because a
record of another unit still on its way would move the head. The record
formatter takes a candidate only with the last beat of its DIP record, so
every DIP record of the last pass has left for the report ring by
``chain_done``. The first TRACK record is presented ``NUM_SLOTS + 5`` cycles
after ``chain_done``, by which time those beats have passed the
multiplexer's two-beat queue into the DMA engine and hold ``report_idle``
low until they are in memory.

A failed write leaves the head in place. The unit then keeps waiting, and
the halt that the AXI error causes ends the wait without a commit.

FIT records
-----------

In a fit job the FIT records follow the last TRACK record. They are written
by ``lr_track_fit``, which the unit starts in the cycle in which its last
TRACK record is found in memory. The writer works as follows:

#. It waits for ``fit.idle``. The circle fit holds ``idle`` low from the
   first point of a window until that window's result is in its table, so
   once the last TRACK record has landed, a high ``idle`` means the fit of
   the job's last window is over.
#. It puts the lowest slot of the job on ``fit.read_slot`` and loads the
   result that comes back in the next cycle.
#. It hands over the seven beats of that slot's record. While they leave,
   the next slot of the job is already on ``read_slot``, so its result is
   ready when the last beat is taken and the next record starts in the
   following cycle.
#. After the last beat of the highest slot it pulses its own ``done``, and
   the unit pulses ``done`` one cycle later.

The header has kind ``REC_FIT``, length 7, the job's tag, the slot as
auxiliary, sequence 0, and the status and window kind in the information
field. The body words take the fields of ``fit_result_t`` in the layout of
*Interface specification*, section *Circle fit*, *FIT record*, with every
other bit zero. A slot that had no fitted window reads with ``no result``,
which the table holds from the job's start.

FIT records commit nothing, so the writer does not wait for any of them to
land. The error monitor waits for an idle report ring before its error and
done records, so those still follow the FIT records in memory. Without the
fit bit the unit goes from the last TRACK record straight to ``done``, as
before.

The loaded result takes 365 flops. The beat multiplexer reads only that
copy, so no path runs from the fit's table to the report ring in one
cycle.

Timing and size
---------------

The two products (16 by 32 and 32 by 24 bits) use the shared pipelined
multiplier ``lr_mul``, and each is followed by one adder stage. The
multipliers' operand registers take the candidate's fraction in stage 0 and
the drift in stage 5, in place of registers of their own, so the stages are
unchanged. The delay operand is loaded from a copy of the configuration
field taken at the job start, because the multiplier missed the clock in
``make synth`` when it started at the configuration register itself. The slot
bests, the reference entries and the per-slot state are flops, about 5,000
in the large build. The unit has not been synthesized yet.

Halt and job end
----------------

``job.halt``, and the end of the job, clear every register of the unit in
the next clock edge, those of the FIT record writer included. From the
cycle after the halt no request, record, commit or ``done`` is presented. Records in memory, and the commits made
with them, stand.

A TRACK record that was taken but has not moved the head by the halt cycle
is dropped by the report ring, also when its write is already on the bus,
and it never moves the head. Its retune is not committed. A record whose
head move shows in the halt cycle itself has landed, and its retune is
committed in that cycle, because the DMA engine makes no head move from the
halt cycle on. So a record lands if and only if its retune is committed.

Assertions
----------

``lr_track_checker`` is bound to the unit and disabled in reset and in the
halt cycle. It checks:

- Every masked slot gets exactly one TRACK record per job, in ascending
  slot order, and ``done`` comes only after the last one.
- A record is presented only after the previous one is in memory and while
  the report ring is idle. A commit comes only in the cycle in which a
  retune's record is found in memory, for that record's slot, and every
  such cycle has one. The committed entry has the record's
  new frequency and angle, and the amplitude and threshold taken at the
  job's start.
- A commit in the halt cycle only for a record found in memory in that
  cycle, and no request, record, commit or ``done`` from the next cycle
  until the next job starts.
- A record's outcome and flags agree: a retune has a chosen candidate, no
  unlock or drop flag, and a new frequency ``f0 + d``. Hold and lost keep
  ``f0``. A lost without an unlock or drop flag follows a wide re-search,
  and a loss by a second unlock follows an unlock re-measure. The old
  frequency is the one taken at the job's start.
- Window requests hold ``valid`` and ``data`` until taken, name a slot of
  the job, have ``P`` or ``2P`` points, ``first_pos`` and ``first_step``
  of zero, at most two per slot, and come in ascending slot order within a
  pass. No request follows the one with ``data.last`` before the pass's
  ``chain_done``, and no record is written while a pass is open.
- Requests, records, commits and ``done`` appear only in track jobs.
- FIT records appear only in fit jobs, after every TRACK record of the job
  is in memory and ``fit.idle`` was seen high after that. There is exactly
  one per masked slot, in ascending slot order with no masked slot left
  out, each with the FIT header fields and zero unused bits. The records
  follow each other with no gap, hold ``valid`` and ``data`` until taken,
  and ``done`` comes only after the last one. Nothing follows ``done``.
