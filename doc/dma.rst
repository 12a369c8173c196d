DMA engine and record path
==========================

The DMA engine (``lr_dma``) is the block's only AXI4 manager. It reads
reference entries for the normalizer and writes records to three rings in
host memory. The trace packer (``lr_trace_pack``) turns normalizer points
into trace records, and the record merger (``lr_rec_mux``) joins the report
ring's producers into one stream. All three live in ``rtl/dma``.

The engine is split into one ``lr_dma_ring`` per ring (record buffer,
placement, head and sequence number), ``lr_dma_write`` (address arbitration,
write data and responses) and ``lr_dma_read`` (reference address walk, read
channel and prefetch FIFO).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Port
     - Type
     - Use
   * - ``m_axi_*``
     - AXI4 manager
     - Same names and widths as the top level
   * - ``sweep_job``
     - ``lr_job_if.monitor``
     - ``halt`` drops sweep-side records and reference reads
   * - ``pulse_job``
     - ``lr_job_if.monitor``
     - ``halt`` drops readout records
   * - ``csr``
     - ``lr_dma_csr_if.dma``
     - Ring registers, bus timeout, shot drops, bus fault
   * - ``ref_plan``
     - ``lr_stream_if.sink`` of ``ref_plan_t``
     - Read plan from the sweep sequencer
   * - ``ref_entries``
     - ``lr_stream_if.source`` of ``point_word_t``
     - Reference entries in point order, to the normalizer
   * - ``trace_records``
     - ``lr_stream_if.sink`` of ``rec_beat_t``
     - Trace ring producer (trace packer)
   * - ``report_records``
     - ``lr_stream_if.sink`` of ``rec_beat_t``
     - Report ring producer (record merger)
   * - ``readout_records``
     - ``lr_stream_if.sink`` of ``rec_beat_t``
     - Readout ring producer
   * - ``engine_shot_drop``
     - input, pulse
     - A shot record dropped in the readout engine's queue
   * - ``err_events``
     - ``lr_err_event_if.dma``
     - AXI errors per side, bus fault

Parameters have defaults and need not be set at the top: ``RING_BUFFER``
(32 beats per ring, a power of two of at least 16), ``WRITES_PER_RING`` (4
bursts), ``PREFETCH`` (32 entries, at least 16) and ``READS`` (8 bursts).
Elaboration stops on a depth that breaks these limits.

Bus attributes
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``arid``
     - 0 (reference reads)
   * - ``awid``
     - 1 trace ring, 2 report ring, 3 readout ring
   * - ``awsize``, ``arsize``
     - 3 (8 bytes)
   * - ``awburst``, ``arburst``
     - INCR
   * - ``awlen``, ``arlen``
     - at most 15, and no burst crosses a 4 KB boundary
   * - ``awlock``, ``arlock``
     - 0
   * - ``awcache``, ``arcache``
     - ``4'b0011`` (normal, non-cacheable, bufferable)
   * - ``awprot``, ``arprot``
     - ``3'b000``
   * - ``wstrb``
     - all ones

``bready`` and ``rready`` are high whenever ``rst_n`` is high, because
space for every read beat is reserved before its burst is issued. Write
data of a burst can go out before its address is accepted, since a
subordinate may wait for data before taking the address. Every valid
output is forced low while ``rst_n`` is low, also in the first cycle of a
reset.

Rings
-----

Each ring has a base address, a size in bytes (a multiple of 8), a head
offset owned by the block and a tail offset owned by the host. The ring is
empty when head equals tail. Records are 64-bit words, and the first word is
a ``rec_header_t`` header whose ``length`` counts the header.

Normal operation of a ring:

- Beats from the producer enter a 32-beat buffer. The header length
  decides where a record ends, and the producer's ``last`` flag is only
  checked by the checker.
- When a header reaches the front of the buffer, the record is placed at the
  allocation offset ``a``. If ``a + 8 L`` exceeds the ring size, a pad header
  (kind 0, length ``(size - a) / 8``, all other fields 0) is written at
  ``a`` and the record starts at offset 0. Only the pad's header word is
  written.
- The record is placed only if it fits: with ``used = (a - tail) mod size``
  and ``need = 8 L`` plus the pad's bytes, it fits when
  ``used + need + 8 <= size``. One word always stays free, so a full ring
  never looks empty.
- The record's sequence number is stamped into bits 47:32 of its header as
  it goes out. Numbers count from 0 after reset or ring init, one per
  committed record. A pad takes none.
- A record goes out in INCR bursts of at most 16 beats that stop at every
  4 KB boundary. A burst is issued only when all its beats are in the
  buffer, so the write channel never waits on a producer.
- The head moves to the record's end (0 when the record ends at the ring
  end) in the cycle after the last write response of the record, and only
  if every burst of the record, pad included, got OKAY.

The address channel serves the rings round robin, one burst per two cycles
at most. The data channel carries one beat per cycle. Each ring keeps up to
four bursts outstanding and the engine up to four bursts whose data has not
gone out. Write responses are tracked per ID, so responses of different
rings may return in any order. On an idle bus, the address of a two-word
record is valid four cycles after its header is taken, and the first data
beat one cycle later. A ring can issue a burst at most every other cycle
because its burst length is registered.

When a record does not fit, the trace and report rings wait and let their
buffers fill, which stalls the producers. The readout ring drops a record
of kind ``REC_SHOT`` that does not fit, without writing it, and counts it in
``csr.shot_drops``. The same counter takes the ``engine_shot_drop`` pulses,
and adds 2 when both come in one cycle. It saturates at 2\ :sup:`32` - 1 and
is cleared by reset and by init of the readout ring. Other readout records
wait, and so does everything behind them.

A record of ``L`` words fits an empty ring at every allocation offset only
when the ring holds ``2 L`` words, since a record that needs a pad needs the
pad's words too. The register file refuses a ring size below twice the
ring's longest record (``MIN_SIZE``), so every record fits once the host
has freed the ring. The report ring's longest record is the FIT record of
seven words, so its ``MIN_SIZE`` is 112 bytes in both builds. A record that
does not fit waits at the head of the buffer until it fits, or until a halt
or an init drops it.

``csr.ring_init`` returns the ring's head, allocation offset and sequence
number to 0, drops the buffered beats not yet claimed by a burst, and
keeps responses of earlier bursts from moving the head. The register file
only allows it while the ring's side is idle.

``csr.ring_idle`` of a ring is high when its buffer is empty, no record is
being placed or dropped, and none of its bursts is waiting for a response.

Reference reads
---------------

A read plan gives the base address of a reference trace recorded with
``rec_slots`` slots and ``rec_points`` points per slot, stored step major.
The entry of step ``n`` at grid position ``k`` is at
``base + 8 (n rec_slots + k)``. The engine reads ``count`` entries starting
at step ``first_step`` and position ``first_pos``:

- ``window = 0``: consecutive entries from that start, in bursts of up to
  16 beats that stop at 4 KB boundaries.
- ``window = 1``: one slot walking the grid. The step advances by one, and
  after step ``rec_points - 1`` of position ``k`` the walk continues at step
  0 of position ``k + 1``. With ``rec_slots = 1`` the entries of one
  position are read in bursts as above. With more slots every entry is a
  single-beat read.

The engine does not check ``count`` against the recorded span, which is
left to the producer of the plan. A plan is taken when the previous one has issued all its
reads. Its start address is formed by a shift-and-add over the five bits of
``rec_slots``, which takes a few cycles once per plan. Entries enter a
32-entry FIFO in plan order. A burst is issued only if the FIFO has room for
it next to the beats already in flight, and at most eight reads are
outstanding.

Errors
------

A write response of SLVERR or DECERR:

- pulses ``err_events.axi_error`` of the ring's side for one cycle, in the
  cycle after the response, and sets ``axi_resp`` and ``axi_addr`` of that
  side to the response and the start address of the failed burst. Both hold
  until the next error of the side. Every failed response gives a pulse,
  except that of a burst given up by a halt or an init, which belongs to a
  job that has already halted.
- The failed record and every record of that ring issued after it never
  move the head. Bursts of a record already partly issued still go out.
  Once the ring has no response outstanding, placement restarts at the head
  with the head's sequence number, so the next record takes the failed
  record's space and number. Records still in the buffer are placed after
  the restart unless the error monitor's halt drops them first.
- The other rings carry on. Reads are not affected.

A read response of SLVERR or DECERR pulses ``axi_error`` of the sweep side
with the burst's start address. The failing beat and every beat in flight
after it are dropped, and the plan stops issuing. Beats of the same burst
that came back OKAY before the failing one are delivered. When a trace or
report write fails in the same cycle as a read, the read is reported.

A halt of a side (``sweep_job.halt`` for the trace and report rings and the
reads, ``pulse_job.halt`` for the readout ring):

- drops every buffered beat not yet claimed by a burst, including beats
  taken in the halt cycle. The next beat from the producer must be a header.
- abandons every record that has not moved the head yet, whether its
  bursts are partly or all out. Their bursts still complete but never move
  the head, and a response in the halt cycle moves it no more. Placement
  restarts at the head with the head's sequence number, so the next record
  takes the space and number of the first abandoned one.
- stops the read plan, flushes the prefetch FIFO and drops the read beats
  still in flight as they arrive.

Bus timeout. Each ID has a timer that runs while that ID has a burst
waiting for a response, starting when the burst's address is loaded. A
write response or a read beat of that ID restarts it. When a timer reaches
``csr.bus_timeout`` cycles (0 disables), ``csr.bus_fault`` is set and stays
set until reset, and ``err_events.bus_fault`` pulses once. The engine then
loads no new address on either channel. An address already presented stays
valid until accepted, as AXI requires, and write data of issued bursts
still goes out.

``err_events.fifo_overflow`` is always 0. Every input of the engine is
flow-controlled and the prefetch FIFO is reserved ahead, so nothing can
overflow.

Trace packer
------------

The packer latches at job start ``K`` (the number of bits set in
``desc.slot_mask`` below ``NUM_SLOTS`` for a comb search, else 1), the tag
and ``desc.trace_enable``. Every row of ``K`` points becomes one trace
record: a header ``{REC_TRACE, length K + 1, tag, aux 0, info = step of the
row's first point, seq 0}`` followed by the ``K`` point words as they
arrive, with ``last`` on the final word. While ``windows_on`` is high the
rows hold one point, because re-search windows are single tones. The window
pass starts only after the last point of the job's own sweep has been
taken, so no open row changes its length. Points of a row of more than one
point must come in slot-position order, which the checker asserts. The
output passes through a two-entry FIFO, so the input ready does not depend
on the ring. With ``trace_enable`` low the packer takes every point and
writes nothing. ``job.halt`` empties the FIFO and drops the open row.

Record merger
-------------

``lr_rec_mux`` merges ``INPUTS`` record streams. When no record is open it
grants the first valid input after the last one served, and the granted
input keeps the output until its beat with ``last`` has passed. With every
input busy, each gets one record per round. The output goes through a
two-entry FIFO. ``flush`` empties it and closes the open record.

Checkers
--------

The bound checkers in ``rtl/checkers`` (listed in ``rtl/checkers/dma.f``)
assert, among others: stable AXI address and data while waiting for ready,
no valid in reset, the burst rules, ring IDs on responses, no grant without
a request, no beat sent that no burst claimed, buffer and credit limits,
head moves only on a committed record or init, agreement of a producer's
``last`` flag with its header length, stable stream outputs, trace rows in
slot-position order, and whole records through the merger. Checks start
after the first reset.

Verification
------------

The unit testbench is in ``dv/tests/dma``. An AXI subordinate from
cocotbext-axi serves a sparse memory with random pauses on all five
channels. A wrapper on its response channel holds a write response back
now and then so that a response of another ring overtakes it. Errors are
injected per address as SLVERR or DECERR, and a hang
leaves a response missing. A host model reads each ring from tail to head,
skips pads, and checks every record's content, offset, pad and sequence
number against a Python model of the placement rules
(``ring_model.py``). A bus monitor checks that every head move covers only
words whose bursts got OKAY, that no write lands between tail and head,
and that the head never catches up with the tail. Reference entries are
compared with the model's address walk.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Checks
   * - ``records_wrap_under_backpressure``
     - 300 records on all rings with pads and a ring across 4 KB, write
       responses of different rings out of order, three read plans (live,
       window, single-slot window), an access in the first cycle after reset
   * - ``shot_records_dropped_on_full_ring``
     - Exact drop count from the model with the host stopped, a waiting
       acquisition record is neither dropped nor passed
   * - ``write_errors_stay_on_their_side``
     - SLVERR and DECERR on each ring, event side, response and address,
       space and number reuse after halt, other side unaffected
   * - ``pad_error_and_init_in_flight``
     - A failed pad keeps the head before it and its space is reused, ring
       init while readout bursts wait for responses keeps the head at 0
   * - ``read_errors_and_restart``
     - SLVERR and DECERR on reads, no entry past the failed beat, new plan
       after halt
   * - ``bus_timeout_sets_fault``
     - Fault after a missing write response, one event, no new address,
       cleared only by reset, then a fault after a missing read beat
   * - ``reset_in_the_middle_of_a_burst``
     - No valid in reset, clean restart, records and plan in the first cycle
   * - ``halt_drops_partial_records``
     - Halt with the ring full and with a record cut after its first burst,
       then ring init
   * - ``halt_drops_issued_records``
     - A record whose burst and data are all out at a halt, with its
       response held back, never moves the head, and the next record takes
       its space and sequence number
   * - ``latency_on_an_idle_bus``
     - Address 4 and data 5 cycles after the header, head 1 cycle after the
       last response
   * - ``trace_rows_become_records``
     - Trace records for comb and single-tone jobs in both builds, disabled
       trace, halt in a row
   * - ``records_merge_whole_and_in_turn``
     - Whole records, per-input order, round robin, flush in a record, for
       two and three inputs

All tests pass under both supported simulators (``cd dv && python3 -m pytest
tests/dma``, ``SIM=verilator`` for Verilator). A one-line fault in each of
ten places (commit before the last burst, commit of a burst from before a
ring init, no pad, no space reuse after an error or a halt, every readout
record dropped, the free word, the window carry, the read discard, no read
timeout) was caught by these tests.

The testbench does not cover a header of length 0.

``test_planted.py`` runs the whole top on a copy of the tree with one
deliberate test bug from ``planted.tsv`` applied, never on ``rtl/``. Row
``p001`` makes the trace packer write comb rows one point too long, so the
last trace record of a comb search never completes and the trace ring does
not drain after the normal end. Two cases run on it in both builds.
WatchdogMeetsNormalEnd gives a second, identical search a watchdog equal to
the watchdog count at its normal end, measured on a first search, and
requires status 2 with both end records within 400 cycles of the watchdog.
AbortAfterNormalEnd runs the search with the watchdog off and requires a
host abort after the normal end to end it with status 1 and both end
records. The planted fault's own checker reports are the only errors
allowed. Both cases failed in both builds on the design before the error
monitor took the watchdog and the host abort in every state: the second
search ended at twice its watchdog with no end records, and the aborted one
did not end.

Limits
------

- A header of length 0 is treated as one word. The checker flags it.
- The ring size is checked against the longest record of the build, not
  of the running job, so a job of short records still needs ``MIN_SIZE``.
- The tail written by the host is not checked for alignment or range.
- The readout ring's shot records come from the readout engine, whose own
  two-record queue also drops records. Those drops are counted in the next
  shot record's auxiliary field and in ``SHOT_DROPS`` (*Readout engine*).
