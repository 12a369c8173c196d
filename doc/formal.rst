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
running, so they vary by a factor of about two. The whole target took 3 to 3.5
minutes before the bin assigner's proof was added, and 16 minutes with it
when run with ``JOBS=2`` while other jobs shared the machine.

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
     - ``lr_bin_assign``, 4 slots, list of 4
     - ``abc pdr``
     - unbounded
     - proved
     - 4.5 to 7.5 min
   * - ``lr_bin_assign`` (``reach_two``)
     - same
     - ``abc bmc3``
     - 60 cycles
     - goal reached at cycle 28
     - 15 to 21 s
   * - ``lr_sweep_seq`` (``one_point``)
     - ``lr_sweep_seq``, 2 slots, 2 lanes, one point
     - ``abc bmc3``
     - 100 cycles
     - no failure up to the bound
     - 45 to 120 s
   * - ``lr_sweep_seq`` (``reach_end``)
     - same
     - ``abc bmc3``
     - 100 cycles
     - goal reached at cycle 60
     - 10 to 15 s
   * - ``lr_sweep_seq`` (``reach_retry``)
     - same
     - ``abc bmc3``
     - 100 cycles
     - goal reached at cycle 99
     - 60 to 100 s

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

This proof is bounded. A full proof of the sequencer would need many
hand-written invariants on its segment, buffer and release state, and an
unrolled search over a whole sweep is too slow beyond a few hundred cycles.
We therefore fix the descriptor per task and restrict the job to one start
right after reset, with no further reset. The unit holds no state between
reset and start, so a later start gives the same behaviour shifted in time. Within the job, these
inputs stay free in every cycle:

- ``halt``, at any time while the job is active,
- ``quiet`` and ``lo_locked``,
- the verdict acknowledge and its value (any defined verdict, but only while
  a verdict is requested),
- ``ready`` of the point, record and plan streams,
- the ``adc_over``, ``dac_clip`` and ``gap`` flags of every dumped point.

A small model stands in for the demodulator. After each dump it returns one
point for every requested slot, in ascending slot order, one a cycle,
starting two cycles later. Its mantissas are zero, because the sequencer
only stores and forwards them.

The descriptor is a single-tone search of one point with slot mask 3, dwell
64 and settle 0 (32 cycles a step). We check these properties in every
cycle up to the bound:

- every point leaves in sweep order (step and position), so none is lost or
  sent twice,
- no point leaves before a release verdict covers it,
- nothing is offered after the point that carries ``sweep_last``,
- ``sweep_last`` comes with exactly K times P points, and ``last`` and
  ``sweep_last`` are set exactly where the sweep shape puts them.

A bounded check says nothing if the bound ends before anything happens.
The engines used here prove safety only, so each reachability goal is stated
as an assertion that the goal never happens, and its task expects that
assertion to fail. The task passes only when the engine returns a trace
to the goal within the bound. ``reach_end`` reaches the release of the
sweep's last point at cycle 60. ``reach_retry`` reaches the release of the
last point after a re-measured segment at cycle 99, so the retry path is
inside the bound of 100 cycles. The reachability tasks use the same bound as
the safety task, so a design change that moves a goal past the bound fails
``make formal``, and the depth must then be raised.

Bin assigner
------------

The harness runs ``lr_bin_assign`` with 4 slots and a list of 4 entries.
Every input is free in every cycle except for these rules, which the block
itself keeps:

- a job starts only when none is active, and it ends with ``assign_done``
  or ``END_GUARD`` (16) cycles after a halt, as the error monitor's drain
  guarantees,
- the descriptor and the configuration are taken at the start and held,
- the step is 256 and the delay 0, so the fraction and angle multipliers
  reduce to wiring. Candidate words, design frequencies, tolerance,
  spacing, mask, expected count and design-list use stay free.

We prove, with no bound on the run length, that no slot is committed twice
in one job, that every commit goes to a masked slot below ``NUM_SLOTS``,
and that the record walk never assigns a slot whose used bit is set. The
task ``reach_two`` expects the engine to find a job that commits two slots,
which shows that the commit path lies inside the proof.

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
- sweep sequencer: a measured segment released without a verdict,
- bin assigner: a slot handed out without being taken off the free slots.

Longer sweep check
------------------

``formal/long/`` holds proofs that are too slow for ``make formal``. They
are run by hand from that folder, for example::

   sby -f --prefix ../../build/formal/long lr_sweep_seq_two_points.sby

``lr_sweep_seq_two_points.sby`` runs the sweep properties on a two-point
sweep to a depth of 135 cycles, with the same reachability check for the end
of the sweep. On the development machine the end was reached at cycle 126
and the bounded check found no failure, in about 4 minutes for both tasks
together.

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
- Sweeps of more than two points, comb sweeps (at least 64 points), track
  windows and sweeps of more than one segment lie beyond any bound that
  finishes in a few minutes. Simulation covers them. The two-point sweep is
  checked only by the longer proof above, outside ``make formal``.
- The tone generator's sine tables, amplitude scaling and DAC sum are not
  part of the phase proof.
- The readout engine and the feedback sequencer have no proofs. Their
  properties run as concurrent assertions in simulation only.
- The sweep proof uses a demodulator model rather than ``lr_demod``.
- The sweep proof never requests a re-search window (the request's
  ``valid`` is tied low), so the window mode is checked only in simulation,
  by the sequencer's checker and the top-level track tests.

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
