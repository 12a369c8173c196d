Formal proofs
=============

We use SymbiYosys to prove, at small sizes, the properties that simulation
checks least well: ordering, nothing lost or duplicated, exclusive use and
progress within a bound. Yosys reads the RTL through its built-in slang
front end. That front end takes immediate assertions and single-expression
clocked assertions only, so every proof has a small harness module under
``formal/`` that instantiates the unit, drives its inputs freely under stated
assumptions and writes each property as an immediate assertion in an
``always_comb`` block. Each ``.sby`` file holds one proof, and its tasks run
the proof at different sizes.

``make formal`` runs every task of every ``.sby`` file directly in
``formal/``. Work directories and one log per proof go to ``build/formal/``.
The target prints one line per task with the engine result and the exit
code, and any task with a nonzero exit code (failed, undecided or broken)
fails the target. A bounded task passes only when no assertion fails up to
its stated depth. A reachability task passes only when the engine finds a
trace to its goal, as explained below, so its line shows the engine result
FAIL with exit code 0.

Every harness starts with reset low in the first cycle, because no register
may rely on an initial value. After that cycle reset is free unless the
proof says otherwise, so reset in mid-operation is covered.

Results
-------

The times are wall clock on the development machine with other jobs
running, so they vary by a factor of about two or more. The bin assigner's
tasks were measured after the change to its end rule, alone and in one run
of its five default tasks with ``make -j2 formal-lr_bin_assign``, which
took 101 s and 104 s in two runs while the machine carried a load of about
10 to 17 on its eight cores. A task's time in that run includes its wait for a job slot. The
others were measured one at a time in earlier runs.

The whole target, run with ``JOBS=2`` on two cores while the machine
carried a load of about 28 on its eight cores, took 31 minutes of wall
clock and 16 minutes of processor time. The sweep sequencer's window and
reachability tasks took most of it. Its tasks run side by side under the
job server, so a task's wall clock there includes its wait for a slot.
That run came before the bin assigner's 16-slot tasks, which take about
90 s more of processor time when run alone.

.. list-table::
   :header-rows: 1

   * - Proof (task)
     - Unit and size
     - Engine
     - Depth
     - Result
     - Time
   * - ``lr_tone_gen_phase`` (``small``)
     - ``lr_tone_gen``, 2 slots, 2 lanes
     - ``smtbmc yices``, k-induction
     - unbounded
     - proved
     - 2 s
   * - ``lr_tone_gen_phase`` (``large``)
     - ``lr_tone_gen``, 2 slots, 4 lanes
     - ``smtbmc yices``, k-induction
     - unbounded
     - proved
     - 10 to 12 s
   * - ``lr_pacer`` (``spacing32``)
     - ``lr_pacer``, 4 slots, spacing 32
     - ``abc pdr``
     - unbounded
     - proved
     - 3 s
   * - ``lr_pacer`` (``spacing4``)
     - ``lr_pacer``, 2 slots, spacing 4
     - ``abc pdr``
     - unbounded
     - proved
     - 1 s
   * - ``lr_fifo`` (``depth2``, ``depth3``, ``depth4``)
     - ``lr_fifo``, 4 bits wide, depth 2, 3 and 4
     - ``abc pdr``
     - unbounded
     - proved
     - 1 to 2 s each
   * - ``lr_stream_fork``
     - ``lr_stream_fork``, 4 bits wide
     - ``abc pdr``
     - unbounded
     - proved
     - 1 s
   * - ``lr_rec_mux``
     - ``lr_rec_mux``, 3 inputs, full record beat
     - ``abc pdr``
     - unbounded
     - proved
     - 90 to 110 s
   * - ``lr_bin_assign`` (``prove``)
     - ``lr_bin_assign``, 8 slots, list of 8
     - ``smtbmc yices``, induction
     - unbounded
     - proved
     - 3 to 18 s
   * - ``lr_bin_assign`` (``reach_two``)
     - same
     - ``smtbmc yices``
     - 40 cycles
     - goal reached at cycle 32
     - 23 to 43 s
   * - ``lr_bin_assign`` (``prove16``)
     - ``lr_bin_assign``, 16 slots, list of 16
     - ``smtbmc yices``, induction
     - unbounded
     - proved
     - 5 to 44 s
   * - ``lr_bin_assign`` (``reach_two16``)
     - same
     - ``smtbmc yices``
     - 40 cycles
     - goal reached at cycle 32
     - 25 to 49 s
   * - ``lr_bin_assign`` (``reach_late16``)
     - same
     - ``smtbmc yices``
     - 45 cycles
     - goal reached at cycle 37
     - 59 to 103 s
   * - ``lr_bin_assign`` (``prove16_list64``), not in ``make formal``
     - ``lr_bin_assign``, 16 slots, list of 64
     - ``smtbmc yices``, induction
     - unbounded
     - proved
     - 14 to 22 s
   * - ``lr_sweep_seq`` (``track``)
     - ``lr_sweep_seq``, 2 slots, 2 lanes, track job of two windows of
       two segments of two points
     - ``smtbmc yices``, induction
     - unbounded
     - proved
     - 10 to 26 s
   * - ``lr_sweep_seq`` (``single``)
     - same, single-tone search of two segments of two points
     - ``smtbmc yices``, induction
     - unbounded
     - proved
     - 10 to 23 s
   * - ``lr_sweep_seq`` (``comb``)
     - same, comb search over 2 slots of 64 points, segments of 16 steps
     - ``smtbmc yices``, induction
     - unbounded
     - proved
     - 12 to 27 s
   * - ``lr_sweep_seq`` (``track_windows``)
     - as ``track``, with re-search windows
     - ``smtbmc yices``, induction
     - unbounded
     - proved
     - 2.5 to 3.5 min
   * - ``lr_sweep_seq`` (``single_windows``)
     - as ``single``, with re-search windows
     - ``smtbmc yices``, induction
     - unbounded
     - proved
     - 33 to 44 s
   * - ``lr_sweep_seq`` (``comb_windows``)
     - as ``comb`` with segments of 2 steps, with re-search windows
     - ``smtbmc yices``, induction
     - unbounded
     - proved
     - 2.8 to 3 min
   * - ``lr_sweep_seq`` (``reach_end``)
     - as ``track``, calm surrounding
     - ``abc bmc3``
     - 400 cycles
     - goal reached at cycle 351
     - 40 s to 3 min
   * - ``lr_sweep_seq`` (``reach_retry``)
     - same, every segment measured twice
     - ``abc bmc3``
     - 700 cycles
     - goal reached at cycle 643
     - 2.5 to 8 min
   * - ``lr_sweep_seq`` (``reach_window``)
     - as ``single_windows``, calm surrounding, every segment measured twice
     - ``abc bmc3``
     - 500 cycles
     - goal reached at cycle 402
     - 1.5 to 4 min
   * - ``lr_sweep_seq`` (``reach_comb``)
     - comb of ``comb_windows``, calm surrounding, every segment measured
       twice
     - ``abc bmc3``
     - 250 cycles
     - goal reached at cycle 170
     - 80 s

Tone generator
--------------

The harness drives both tone sources and ``quiet`` freely. A module bound
into ``lr_tone_gen`` keeps a reference oscillator bank written from the
numeric definition. Each slot takes the word of its owner one cycle after it
is presented (pulse side first, then sweep side, else the old word is held),
the base advances by LANES increments a cycle, and lane k sits k increments
past the base. We prove for every slot and lane:

- the increment register equals the reference owner word,
- every lane phase equals the reference phase,
- lane 0 moves by exactly LANES times the previous increment from one cycle
  to the next, whatever the frequency does (phase continuity),
- lane k is lane 0 plus k times the increment of the beat.

These are proved by k-induction at depth 8, with no bound on the run
length. The sine tables, scaling and DAC sum lie outside the proof.

Pacer
-----

For every slot we prove that two accepts of the slot are at least SPACING
cycles apart, that a point whose slot has been free for SPACING cycles is
taken at once when the sink is ready, and that ``in_ready`` never rises
without ``sink_ready``. The second property is the progress bound: the pacer
never holds a point longer than its own slot's spacing. ``in_slot`` is free,
and at 4 slots every value is a real slot.

FIFO
----

The FIFO proof follows one item, chosen freely among all pushes, from its
push to its pop. The harness counts the items ahead of it and requires that
it leaves exactly when that count reaches zero, with its own data. Since the
item and its position are arbitrary, this proves that nothing is lost,
duplicated or reordered. We also prove that ``count`` equals pushes minus
pops, stays within the depth, and that ``in_ready`` and ``out_valid`` follow
it exactly. Flush is free.

Stream fork
-----------

The source holds valid and data until its transfer, except across a flush.
We prove that each output carries every finished input transfer exactly
once, that an input completes only after both outputs took it, that an
output is never offered the same input twice, that both outputs always carry
the current input and that the fork never stalls when both outputs are
ready.

Record merge
------------

Each source names itself in the top two data bits and numbers its beats in
the low four bits, and holds valid, data and ``last`` until its transfer.
The merge routes data without looking at it, so this tagging loses no
behaviour. We prove:

- ``in_ready`` goes to at most one input, and only to the owner while a
  record is open,
- every beat at the output comes from a real input and carries the next
  number of that input, so beats leave once each and in order,
- at most two beats are inside the merge, and whenever one is inside, the
  output is valid,
- a record leaves whole, with no beat of another input inside it,
- an input waiting to start a record sees at most one record start of each
  other input (INPUTS - 1 in all), which bounds its wait in records,
- the merge takes a beat whenever its output buffer has room.

Sweep sequencer
---------------

This proof has no bound. It follows one sweep point, chosen freely, from
the dump that measures it to the cycle it leaves on the point stream, as
the FIFO proof follows one item. Every point of the sweep is that point in
some run of the proof, so the properties hold for all of them.

The harness (``formal/lr_sweep_seq_fv.sv``) runs ``lr_sweep_seq`` with 2
slots and 2 lanes. The sizes come from the unit's own parameters:
``NUM_SLOTS`` and ``SEGMENT_STEPS``, the steps of a full segment (16 in the
chip, where the top leaves it at its default). Each task fixes the
descriptor, with slot mask 3, dwell 64 and settle 0 (34 cycles a step):

.. list-table::
   :header-rows: 1

   * - Task
     - Job
     - Segments
   * - ``track``
     - track job, ``P`` = 4, ``SEGMENT_STEPS`` = 2
     - two windows (slots 0 and 1) of two segments of two points
   * - ``single``
     - single-tone search, ``P`` = 4, ``SEGMENT_STEPS`` = 2
     - two segments of two points
   * - ``comb``
     - comb search over slots 0 and 1, ``P`` = 64 (the least comb),
       ``SEGMENT_STEPS`` = 16
     - four segments of 16 rows of two points
   * - ``track_windows``, ``single_windows``
     - as ``track`` and ``single``, then re-search windows
     - as above, then each window's own segments
   * - ``comb_windows``
     - as ``comb`` with ``SEGMENT_STEPS`` = 2, then re-search windows
     - 32 segments of two rows, then each window's own segments

Reset is low in the first cycle and high after it. A job may start whenever
none is active and may be halted at any time while it is active, and every
halt clears the unit, so each job starts from the same state. These inputs
stay free in every cycle:

- ``quiet`` and ``lo_locked``,
- the verdict acknowledge, while a verdict is requested, and its code: any
  of the eight codes of three bits at every segment, so release, release
  clipped or with a gap, measure again 6 dB lower, measure again after a
  missing beat, wait for lock, abort and the unused code 7,
- ``ready`` of the point, record and plan streams,
- the ``adc_over``, ``dac_clip`` and ``gap`` flags and a token in the
  mantissa of every dumped point,
- in the window tasks, the re-search requests: when they come, how many,
  and their slot, points, first point, repeats and ``last``. The requester
  holds a request until it is taken, asks for 1 to ``64 * SEGMENT_STEPS``
  points (the segment index of the window), at most 4 as
  ``repeats_log2``, a slot below ``NUM_SLOTS`` and, in a search, a first
  point inside the recorded span.

A small model stands in for the demodulator. After each dump it returns one
point for every requested slot, in ascending slot order, one a cycle,
starting two cycles later.

The harness numbers the steps from the ports alone: a measurement starts at
the first step of its segment and each dump measures the next step. A
release moves on to the next segment, after the last one of a track window
to the next window, and after the own sweep to each taken re-search window.
A verdict that measures again starts the segment over. The followed point
is chosen at the start of the job in the own-sweep tasks, and in the window
tasks as a point of a window chosen freely when it is taken. It is measured
by the dump of its step, and its dumped point is the one of its slot from
that dump. The first verdict after that dump decides it: a release, a new
measurement or a stop. We prove in every cycle:

- the demodulator is never asked for a dump while it still sends one, and
  no step is dumped beyond its segment, after the end or after a stop,
- a verdict is requested only after every step of the segment is dumped and
  all its points arrived, and names the segment being measured,
- the points of the job's own sweep leave in sweep order, each once, every
  one inside the sweep, with ``last`` and ``sweep_last`` where the sweep
  shape puts them, and nothing leaves after ``sweep_last`` (own-sweep tasks),
- in the own-sweep tasks, every point before the followed one in sweep
  order leaves before it, and every point after it leaves after it, so no
  point is skipped, repeated or lost between segments or track windows,
- the followed point leaves exactly once and only after a release verdict
  on its latest measurement, with that measurement's token and flags. It
  carries ``retried`` exactly when it was measured more than once,
  ``flagged`` exactly when it was released clipped or with a gap, and
  ``unlock`` whenever its segment had a ``WAIT_LOCK`` verdict and only when
  that verdict came or ``lo_locked`` was low between the release verdict
  before its segment and its own,
- after the own sweep every point belongs to a taken window, and the
  followed point's window leaves whole and in order, after every unit
  taken before it: its points walk the
  recording grid from the window's first point, carrying into the next comb
  position after step ``P - 1`` in a search, clipped to the recorded span,
  with ``last`` on the final point only and ``sweep_last`` only there and
  only with the request's ``last``.

The engine is induction (``smtbmc yices``, k-induction of depth 1). The
properties alone are not inductive, so the harness also states, as
assertions that are proved with them, how the unit's state stands to the
harness: the setup's
shift-and-add, the step timer against the demodulator model, the rows
written against the dumps, the two banks and the drain walk against the
released segments, the output FIFO's entries, and where the followed point
and its window are (measured, in a bank, in the read stage, in the FIFO or
gone). Together they hold in the first cycle and are kept by every
cycle, so they hold in every reachable state. Each invariant is an
assertion of the task, so a wrong one fails the proof. The abc ``pdr``
engine did not close the bare properties in ten minutes, because the steps
of 34 cycles and the spacing of 32 cycles make its frames deep.

A proof without a bound could hold because its goals are out of reach, so
four bounded tasks run the same harness in a calm surrounding (one job,
always quiet and locked, every stream ready, each verdict at once, a fixed
pattern of verdicts and one fixed window request). The engines used here prove safety only, so
each goal is stated as an assertion that it never happens, and its task
expects that assertion to fail. The task passes only when the engine
returns a trace to the goal within the bound:

- ``reach_end`` reaches the release of the last point of the track sweep,
  every segment released at once,
- ``reach_retry`` reaches it when every segment of the track sweep was
  measured twice and released flagged,
- ``reach_window`` reaches the followed point of a re-search window leaving
  retried and flagged, after a single-tone sweep whose segments were all
  measured twice, with a window request that the search clips to one point,
- ``reach_comb`` reaches a point of comb position 1 leaving retried, in the
  comb sweep of ``comb_windows`` (segments of two steps).

Bin assigner
------------

The harness runs ``lr_bin_assign`` at the slot counts of both builds: 8
slots with a list of 8 entries, and 16 slots with a list of 16. Every input
is free in every cycle except for these rules, which the block keeps:

- a job starts only when none is active,
- a job ends with ``assign_done``, or after a halt once ``END_GUARD`` (16)
  cycles have passed and the unit's ``idle`` output is high. This is the
  end rule of the error monitor's drain (*Error monitor*, section
  *Abnormal end*),
- the descriptor and the configuration are taken at the start and held,
- the step is 256 and the delay 0, so the fraction and angle multipliers
  reduce to wiring. Candidate words, design frequencies, tolerance,
  spacing, mask, expected count and design-list use stay free.

The list depth takes part in slot choice only through the entries that the
walk reads. With 16 entries the walk can fill every one of 16 slots, so
every set of used slots, and with it every commit sequence, is in reach.
The chip's list of 64 entries adds only candidates that find no free slot.
The non-default task ``prove16_list64`` runs the proof with the list of 64.

We prove, with no bound on the run length:

- no slot is committed twice in one job,
- every commit goes to a masked slot below ``NUM_SLOTS``,
- the record walk never assigns a slot whose used bit is set,
- no commit lands once ``idle`` has been high in the job, nor between the
  end of a job and the next start.

Three bounded tasks show that the goals are in reach. ``reach_two`` and
``reach_two16`` expect a job that commits two slots, which shows that the
commit path lies inside the proof. ``reach_late16`` expects a commit that
lands more than ``END_GUARD`` cycles after its halt, the case that a fixed
guard of 16 cycles would have cut off.

The engine is induction (``smtbmc yices``, depth 1). As in the sweep proof,
the harness states how the unit stands to the slots committed so far, as
assertions that are proved with the properties:

- between jobs, and in the cycle of ``assign_done``, the unit is in its
  idle state and not halted, and outside the commit sequence its commit
  pipeline is empty,
- before the walk no slot is used or committed, and in the walk the used
  slots are off the free slots and, like them, inside the job's mask,
- in the commit sequence every committed slot and every slot in the
  pipeline lies below the sequence's position, and the pipeline holds used,
  uncommitted slots that fall from its input to the commit port,
- a halted unit is in its commit sequence or its finish step and its job
  is still active, the unit is never halted in its idle state, and once
  ``idle`` is high the unit stays in its idle state until the next start.

The same invariants close both sizes. The earlier harness ended a halted
job after the guard alone, as the error monitor's old fixed drain did, and
needed an invariant that the guard time left covers the rest of the
sequence. A halted commit sequence takes up to ``NUM_SLOTS`` + 7 cycles to
drain, which fits 16 cycles at 8 slots but not at 16, where that
induction failed (undecided in 4 s). ``reach_late16`` finds such a run: a
job halted as its commit sequence starts, with slot 11 its only used slot,
commits 17 cycles after the halt.

The abc ``pdr`` engine closed the bare properties at 4 slots, but took 6
to 22 minutes on one core, and in one run beside the other proofs it had
not finished after 10 minutes of processor time (33 minutes of wall clock).
It has to find these invariants itself through the candidate path, whose
multipliers and sorted list lie in the cone of the walk's decisions.

The non-default tasks ``search`` and ``search16`` run the same harness
without the invariants (``INVARIANTS=0``) as bounded searches of 60 cycles
(``abc bmc3``). They are used to check the harness on planted faults.

Circle fit window store
-----------------------

The harness (``formal/lr_circle_fit_fv.sv``) runs ``lr_fit_store`` and
``lr_fit_results`` with 2 slots and banks of 4 or 8 entries (the store's
``BANK_DEPTH``). The arithmetic is cut out: a stand-in datapath in the
harness replaces ``lr_fit_datapath``. It takes an offered window at a free
moment but at the latest ``ACCEPT_WAIT`` (2) cycles after the offer, asks
for full and two-entry passes at free moments while no pass is under way
or in the cycle of a pass's last entry, and finishes at a free moment with
``result_valid`` and ``window_done`` in the same cycle, at the latest
``FIT_MAX`` cycles after it took the window. ``FIT_MAX`` is
``3 (BANK_DEPTH + 5) + 4`` (31 cycles at depth 4, 43 at depth 8 and 67 at depth 16), and a pass
is asked for only while it can end before then. The result carries the
window's slot, kind and ``N``, and the point words are zero.

Reset is low in the first cycle and free after it. The other inputs are
free in every cycle, within these rules:

- a job starts only when none is active, and a halt comes only in an
  active job. The job's kind, fit bit, sideband bit and step sign are free
  and held for the job,
- a job ends at any time after a halt. Without a halt it ends only while
  ``idle`` is high and no window point is open or taken on the stream, as
  the tracker ends a fit job after its FIT records,
- ``valid`` and ``ready`` of the point stream are free. A point of step 0
  begins a window, also over an open one, and any other point continues the
  open window. A window has 2 to ``BANK_DEPTH`` points, and its slot is
  free among 0 to 3, so slots at or above ``NUM_SLOTS`` are included,
- after a halt the rest of the interrupted window may still arrive, and a
  window begun after the halt never gets its last point, because the
  sequencer and the normalizer stop at the halt.

A reference model in the harness follows the windows from the stream and
the hand-off alone, by the rules of the *Circle fitter* note, section
*Window store*. A window keeps its points when its first point finds a
free bank (a bank whose ``window_done`` comes in that cycle counts as free)
or restarts the open window, is stored with its last point and joins a queue of stored
windows in the order stored. The banks are seen only through the write and
chip-select enables of the two RAMs. The first write of a window names its
bank. We prove, with no bound on the run length:

- every kept point is written exactly once, into one bank, in the cycle
  after it is taken, and nothing else is written,
- no point is written into a bank whose window is waiting or being fitted,
  and the later points of a window go to the bank of its first point,
- a bank is read only while its window is being fitted,
- a window is offered only while a stored window waits and none is being
  fitted, and the offered window is the oldest stored one, with its ``N``
  and slot,
- every stored window is taken by the datapath within ``FIT_MAX + 2
  ACCEPT_WAIT + 2`` cycles of its last point,
- no result comes between a halt and the next job start,
- every pass starts exactly 4 cycles after its request and delivers the
  fitted window's entries one per cycle with no gap, positions 0 to
  ``N - 1`` or only 0 and ``N - 1``, with ``last`` on the final one. The
  addresses behind the positions and the reversed order are not checked,
- the result table reads back, one cycle after the address, the latest
  result of the slot since the job started, ignoring a result in a halt
  cycle, and ``no result`` otherwise,
- ``idle`` is low from the cycle after a kept window's first point until
  its result is in the table.

Together these give one result per stored window. The datapath gives one
result per window it takes, every stored window is taken once and in
order, a window that loses its bank to a halt, a job start or a restart is
never stored, and a halt empties the queue.

Five bounded tasks at depth 4 show that the cases are in reach, stated as
assertions that never hold, as in the sweep proof:

- ``reach_overlap``: the last point of a window written while the previous
  window is fitted (cycle 6),
- ``reach_halt``: a halt after the second point of a kept window (cycle 4),
- ``reach_two_waiting``: two stored windows waiting (cycle 6),
- ``reach_no_room``: a window whose first point finds no free bank
  (cycle 6),
- ``reach_second_result``: a result written to a table that holds one,
  while another window waits (cycle 8).

.. list-table::
   :header-rows: 1

   * - Task
     - Size
     - Engine
     - Depth
     - Result
     - Time
   * - ``depth4``
     - 2 slots, banks of 4
     - ``abc pdr``
     - unbounded
     - proved
     - 9 to 11 s
   * - ``depth8``
     - 2 slots, banks of 8
     - ``abc pdr``
     - unbounded
     - proved
     - 21 s
   * - ``depth16``, not in ``make formal``
     - 2 slots, banks of 16
     - ``abc pdr``
     - unbounded
     - proved
     - 69 s
   * - ``reach_overlap``, ``reach_halt``, ``reach_two_waiting``,
       ``reach_no_room``
     - 2 slots, banks of 4
     - ``abc bmc3``
     - 30 cycles
     - goal reached
     - 1 to 2 s each
   * - ``reach_second_result``
     - same
     - ``abc bmc3``
     - 40 cycles
     - goal reached
     - 1 to 2 s

The seven default tasks took 22 s of wall clock and 31 s of processor time
when run alone with a load of about 15 on the eight cores, and 42 s of wall
clock in ``make formal JOBS=2`` beside the other proofs. ``depth16`` was
run once by hand under the same load.

We planted six faults, each in its own copy of ``rtl/``, and ran
``depth4`` and ``depth8`` on the copy. Every fault failed both tasks:

- a window started whatever the banks hold, so that it is written into a
  waiting bank: a point written that the reference drops, and a write into
  a waiting bank, at cycle 8,
- a waiting window offered while another is fitted, at cycle 6 (depth 8)
  and 8 (depth 4),
- of two waiting windows the younger offered first, at cycle 7,
- the halt left out of the store's flush: a point taken in the halt cycle
  and written, at cycle 3,
- windows in bank 1 never offered: the acceptance bound, at cycle 44
  (depth 4) and 55 (depth 8),
- the result table written in a halt cycle: the table read, at cycle 7.

The proof leaves out the point values, the conjugation, the common scale,
the window kind and flags and the datapath itself. They are covered in
simulation by the fitter's tests and its checker. The bound on acceptance is
the stand-in datapath's, and that the real datapath ends a fit within
``4 N + 512`` cycles is checked in simulation only. The sizes are those of
the tasks, and the banks of 1,024 entries were not run.

Checking the harnesses
----------------------

A proof that cannot fail proves nothing, so we planted one fault at a time
in a copy of the RTL and ran the matching task. Every fault below made its
task fail:

- tone generator: the base phase cleared whenever the owner word changes,
- pacer: the wait count loaded with one cycle less than the spacing,
- FIFO: the count not decremented on a simultaneous push and pop, and a
  push to entry 0 dropped,
- stream fork: ``in_ready`` given when either output is done, and an output
  offered again after it took the input,
- record merge: the lock never set inside a record, and the round-robin
  search order reversed,
- sweep sequencer, each fault in its own copy, with the proof task
  (``track``, or ``single_windows`` for the window) and a bounded search of
  the same harness in the calm surrounding of the reachability tasks
  (every segment measured twice for the first three), with the induction
  invariants off (``INVARIANTS=0``), so that its trace breaks a property
  rather than an invariant. A failed induction alone could be a missing
  invariant, and the trace shows a real run. The proof task ends undecided
  (its induction fails), which fails ``make formal``:

  - a point lost across a retry: the bank write dropped while the segment
    is measured again, so the released point keeps the data of the
    measurement before. The proof fails, and the search finds the followed
    point leaving with the old measurement's token at cycle 167,
  - a retried segment's points lost: ``RETRY_LOWER`` also moves the
    segment index on. The proof fails, and the search finds the verdict
    request of the measurement again naming the next segment at cycle 163,
  - a measured segment released without a verdict. The proof fails, and
    the search finds the followed point leaving unreleased at cycle 93,
  - a re-search window not clipped to the recorded span. The proof of
    ``single_windows`` fails, and the search finds the window measuring a
    step past its clipped end at cycle 242,
- bin assigner, with the rows of ``formal/faults/faults.tsv``, which
  ``make formal-faults`` applies, each to its own copy of ``rtl/``, before
  it runs the row's proof and search tasks on that copy. f001 and f002 name
  the 8-slot tasks, and we ran them on the 16-slot tasks by hand on the
  same copies. The times are from single runs on the shared machine:

  - f001, a slot handed out without being taken off the free slots. The
    proof ends undecided after 3 s and the search finds the walk assigning
    a used slot at cycle 15 after 13 s. At 16 slots the proof ends
    undecided after 4 s and the search finds the same at cycle 15 after
    20 s,
  - f002, the finish state going back to the walk, so the commit sequence
    runs again. The proof ends undecided after 3 s and the search finds a
    slot committed twice in one job at cycle 38 after 50 s, a commit that
    also lands after the job has ended with ``assign_done``. At 16 slots
    the proof ends undecided after 5 s and the search finds the second
    commit at cycle 46 after 153 s,
  - f003, ``idle`` also raised in the commit sequence whenever the
    committer is empty, which would let a halted job end before its last
    commit. Its row names the 16-slot tasks. The proof ends undecided after
    7 s and the search finds a commit after ``idle`` was high at cycle 26
    after 49 s. The 8-slot tasks catch it as well (undecided after 4 s, and
    the same trace at cycle 26 after 20 s).

Surviving mutants
-----------------

A deliberate test bug that no test kills (*Test plan*, section *Mutants*)
is accepted only when it is proved equal to the unchanged RTL.
``formal/mutants/prove.py <id>`` copies ``rtl/`` twice, applies the row to
the second copy and runs the row's eqy job, or its Yosys script where eqy's
partitions did not close. Wrappers in ``formal/mutants/`` put every
interface member on a flat port, and the SRAM macros stay black boxes in
both designs. ``make mutant-proofs`` runs
every recorded proof again, and ``formal/mutants/proofs.tsv`` records the
results that ``make mutants`` takes.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Method
     - Result
   * - m003
     - normalizer ramp angle taken one bit wider
     - eqy, SAT on every partition
     - equal
   * - m004
     - normalizer reference delay chain built 72 bits wide
     - eqy, SAT, delay chain unmatched
     - equal on the shorter chain at depth 10, the run on the 12-stage
       chain did not finish (waived)
   * - m012
     - DMA ring's ``burst_last`` reset to one
     - Yosys ``equiv_induct`` over two cycles
     - equal
   * - m017
     - absent fourth ring's busy bit tied high
     - eqy, SAT, register file at 4 slots
     - equal
   * - m026
     - segment record retry field written one bit wider
     - eqy, SAT, segment state at 4 slots
     - equal

What is not proved
------------------

- The bin assigner proof leaves out the values of the records, the
  windows and the committed entries. The unit testbench checks them
  against the model.
- The harness takes the error monitor's end rule as an assumption. That
  the monitor keeps it (its drain waits for ``sweep_units_idle``) is
  asserted by the monitor's checker in simulation, not proved.
- The harness leaves out the end paths that end a halted job without the
  drain: a second host abort, which the monitor holds until ``idle``, and
  the late end at ``2 W``, which comes at least ``W`` cycles after the
  halt at ``W`` (*Error monitor*, section *Late end*). The top's checker
  asserts in simulation that no commit of a sweep-side job lands after its
  ``done``, and the proof says nothing about those paths.
- The sweep proof is proved at the sizes of its tasks only: 2 slots, the
  descriptors of the table above, segments of 2 steps (16 in the comb
  task), and windows of up to ``64 * SEGMENT_STEPS`` points on the grid of
  those sweeps. The invariants do not depend on the sizes, but larger
  sizes were not run.
- The sweep proof is a safety proof. It shows that no point is lost,
  repeated, reordered or left with stale data, and that every point has
  left once ``sweep_last`` has, but not that a sweep ends: halts, verdicts,
  ``quiet`` and the streams' ``ready`` are free, so a run may stall or
  measure a segment again forever.
- The sweep proof leaves out the frequency words, the tone outputs, the
  segment records, the reference plans and the spacing of the point
  stream. The sequencer's checker covers them in simulation.
- The tone generator's sine tables, amplitude scaling and DAC sum are not
  part of the phase proof.
- The readout engine and the feedback sequencer have no proofs. Their
  properties run as concurrent assertions in simulation only.
- The sweep proof uses a demodulator model rather than ``lr_demod``.
- Each sweep task fixes one descriptor and its window tasks one kind of
  job, so descriptor fields stay out of the proof.

Bound assertions
----------------

Every property proved here also exists as concurrent SVA in a checker bound
to the unit, so it runs in every simulation. Most are in the unit's own
checker under ``rtl/checkers/``. The rest are in ``rtl/checkers/formal_props/``:

.. list-table::
   :header-rows: 1

   * - File
     - Unit
     - Properties
   * - ``lr_tone_gen_owner_props.sv``
     - ``lr_tone_gen``
     - the increment follows the owner's word, or holds with no owner
   * - ``lr_pacer_stall_props.sv``
     - ``lr_pacer``
     - no stall once the slot is free, no ``in_ready`` without the sink
   * - ``lr_fifo_order_props.sv``
     - ``lr_fifo``
     - the head is the oldest pushed item, and nothing is hidden
   * - ``lr_stream_fork_props.sv``
     - ``lr_stream_fork``
     - each input leaves once on each output, outputs carry the input, no
       extra stall
   * - ``lr_rec_mux_props.sv``
     - ``lr_rec_mux``
     - beats leave once and in the order taken, no more beats inside than
       the output buffer holds, nothing hidden, a beat is taken whenever
       there is room, each input waits at most one round
   * - ``lr_sweep_seq_end_props.sv``
     - ``lr_sweep_seq``
     - nothing is offered after the point that ends the sweep

The sweep sequencer's own checker, ``lr_sweep_seq_checker``, holds the
properties of the point proof. Simulation cannot choose one point freely,
so the checker follows every point: ``a_verdict_steps`` and ``a_beat_row``
number the dumped points of each measurement as the harness numbers the
steps, a release queues the segment's points with the words of the released
measurement and the segment's marks, and ``a_point_released``,
``a_point_word`` and ``a_point_marks`` take the next queued point for every
point that leaves. ``a_point_order``, ``a_sweep_count``, ``a_last_flags``
and the window walk assertions give the order.
