Bin assigner
============

``lr_bin_assign`` turns the candidates of a search into tone slot
assignments. It watches the candidate stream, keeps the 64 most prominent
candidates in a sorted register list, matches them against the expected count or the
design list when the dip detector reports the end of the pass, asks for
re-search windows around design frequencies it could not find, writes one
ASSIGN record per resonator and commits the new tone table entries. The
rules it implements are in *Interface specification*, section *Resonator
assignment*. This note describes how it is built.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Port
     - Type
     - Use
   * - ``job``
     - ``lr_job_if.unit``
     - Descriptor, shadowed ``TOLERANCE``, ``MIN_SPACING`` and ``DELAY``,
       start and halt
   * - ``cands``
     - ``lr_stream_if.monitor``
     - Candidates, taken on every transfer between the dip detector and
       the DIP record formatter
   * - ``chain_done``
     - input
     - The dip detector's end of pass
   * - ``host_mem_*``
     - inputs
     - Design list writes (``MEM_SELECT`` 3) from the register file
   * - ``windows``
     - ``lr_window_if.requester``
     - Re-search windows to the sweep sequencer
   * - ``tone_table``
     - ``lr_tone_table_if.writer``
     - Active entries in, whole-entry commits out
   * - ``records``
     - ``lr_stream_if.source``
     - ASSIGN records, one input of the report ring's record merge
   * - ``assign_done``
     - output
     - One-cycle pulse at the end of a search's assignment
   * - ``cand_drop``
     - output
     - One-cycle pulse per candidate dropped by the keep rule, driven onto
       ``err_events.cand_overflow`` by the top level
   * - ``idle``
     - output
     - Registered. High when the unit is in no pass, walk or commit
       sequence and its committer has nothing in flight, so that no tone
       table commit can come from it before the next start

End of a search
---------------

In a search job the error monitor no longer sees the dip detector's
``chain_done``. The top level gives it ``assign_done`` instead, and in a
track job it still gets ``chain_done`` itself. A search therefore ends in
this order:

1. the dip detector pulses ``chain_done`` once every candidate of the pass
   has been taken,
2. the assigner matches, and when a design frequency is missing it sends
   the windows and waits for the second ``chain_done`` of the re-search
   pass, then matches again,
3. it writes its ASSIGN records,
4. it makes its tone table commits,
5. it pulses ``assign_done``, and the error monitor writes the error and
   done records after its usual drain.

DIP records of every candidate, re-search ones included, are thus ahead of
the ASSIGN records, which are ahead of the job's end records. A halt drops
the unit back to idle in any step before the commits, so a halted search
never pulses ``assign_done``.

A halt in a commit sequence lets the sequence run to its end, which takes
up to ``NUM_SLOTS`` + 7 cycles (23 at 16 slots, longer than the error
monitor's 16-cycle guard). ``idle`` covers it. It is a register that is
high when the unit is in no pass, walk or commit sequence and its committer
is empty, and it rises one cycle after both hold. The error monitor's
drain waits for it (*Error monitor*, section *Draining units*), so the
job's end records and ``done`` follow the last commit. ``idle`` falls in
the cycle after a start.

Structure
---------

The unit is split into four modules.

- ``lr_assign_sort`` holds the 64 entries in flops. Each entry carries the
  rounded candidate frequency word (the key), the candidate fields, the
  prominence and a re-search bit. A new entry is compared with all entries
  at once. Without a replacement, every entry above the insertion point
  moves up one place in the same cycle. With one, the entries between the
  insertion point and the replaced entry move one place towards the
  replaced entry, and the new entry takes the place left free next to the
  insertion point. No search loop is involved.
- The least prominent entry is found by a comparator tree over the list
  flops. Each leaf is the entry's re-search bit above its prominence, so
  entries of the job's own sweep come first, and of two equal keys the
  lower entry wins. The tree has six levels, registered after the third
  and the sixth, so its result lags the list by two cycles. Inserts are at
  least four cycles apart, because the dip detector sends one candidate per
  four-beat DIP record, and the result is therefore always current at an
  insert. The bound checker asserts the spacing.
- The input pipeline of ``lr_bin_assign`` takes a candidate (stage 0),
  multiplies its fraction by the step in an ``lr_mul``, rounds the product
  into the frequency word (stage 3), and for the re-search pass forms the
  distance to every design frequency in parallel (stage 4) before the
  insert. The multiplier's operand registers take the fraction and the step
  in the same cycle as stage 0, beside the candidate register, and load
  only while a candidate is offered, so synthesis cannot merge them with
  the candidate register or with another unit's copy of the step. The six
  partial products are in stage 1 and their sum in stage 2, so the product
  meets its candidate in stage 3 and a candidate reaches the list five
  cycles after its transfer.
- The match scan walks the list once per design frequency. Stage A reads
  one entry and forms both signed differences, stage B takes the magnitude
  and keeps the nearest usable entry within the tolerance. A pass costs
  one cycle per entry and design frequency, at most 1,024 cycles. The
  result per design index is its candidate index, a found bit and a
  shared bit, and a taken and a shared bit per entry mark the owners and
  the merged candidates.
- ``lr_assign_window`` plans one window at a time. The distance of the
  design frequency from the sweep start and the step word are registered
  first, and both are negated for a downward step in a cycle of their own,
  so that neither negate is chained with the subtraction or the descriptor
  input. A bit-serial restoring divider then finds the nearest grid
  index (32 cycles), a four-step one finds the slot position and step of
  the first point, and a shift-and-add loop forms the start frequency. A
  window takes about 56 cycles, which does not matter next to the
  measurement of the window.
- The grid size ``G = K P`` comes from a second ``lr_mul``, whose operand
  registers take the slot count and the point count at the job start.
  ``G`` is ready three cycles after the start. The planner reads it first
  when it clips a window, which is at least four cycles after the start (a
  pass that ends in the cycle after the start, then one cycle each of
  matching and planning), so no read has to be held off. The bound
  checker asserts that ``G`` is ready in every busy cycle of the planner.
- The record walk visits the design indices and then the list, or only the
  list without a design list. Each step takes two cycles, and a step that
  writes a record stops for three more. In the first cycle the item's list
  entry and the match flags indexed by it (found, shared, researched and
  taken) are registered, and in the second the walk decides on them, hands
  out the slot and loads the record words. The fetch cycle keeps the wide
  list read out of the spacing test and the slot writes, a path that set the
  clock of the large build in the full-chip synthesis. It costs one cycle
  per step, at most 83 cycles with a design list and 194 without (about
  2 µs at 96 MHz). Slots come from a register of masked slots not yet
  handed out, lowest first, and each assignment sets the slot's used bit
  and stores its frequency word.
- ``lr_assign_commit`` then feeds every used slot, in ascending order,
  through a five-stage pipeline that reads the active entry, forms the
  frequency change, multiplies it by the delay (the shared pipelined
  multiplier ``lr_mul``: operand registers of its own, registered partial
  products, then their registered sum), rounds the rotation and writes the
  whole entry on the commit port.

The design list is ``NUM_SLOTS`` words of flops written by the register
file. The unit has no RAM.

Notes and limits
----------------

- The keep rule decides at the insert. A full list takes a candidate of
  the own sweep only when it is more prominent than the tree's entry, and a
  re-search candidate always when the tree's entry is from the own sweep.
  Either way one candidate is dropped and ``cand_drop`` pulses once.
- ``w_min`` is updated at every insert and never raised, so a replaced
  entry's width still counts, as the interface specification defines it.
- A re-search candidate that is not near a design frequency missing after
  the first pass is not inserted, so a resonance found twice (once in the
  sweep, once in a window) is counted once.
- Of two owners closer than ``MIN_SPACING`` the lower one is kept. The
  spacing test runs after matching, so an unmatched candidate never takes
  a slot from a matched one.
- The wide flag compares a candidate's width with the narrowest usable
  candidate of the job. Loaded Q varies by a factor of ten between
  resonators, so the flag is only a hint, and it changes no assignment.
- In this branch the sweep sequencer has no window mode yet and the top
  level holds ``ready`` low, so a search that needs a re-search window
  waits for its watchdog. The unit testbench plays the sequencer instead.
- The ``pslverr`` for design list writes during a sweep job belongs to the
  register file and is not in this branch. Until it is, a write during a
  search changes the list that the search uses.

Synthesis
---------

We synthesized the unit alone at the slow corner (1.08 V, 125 C) with the
project's constraints and its layout wrapper as the boundary, which is the
synthesis step of ``make pnr-bin_assign`` run on its own (unit synthesis).
The keep rule, both ``lr_mul`` products and the record walk's fetch cycle
are included. The layout estimate is taken against the 7.0 ns synthesis
build period.

=========  =======  =========  ==========  =====================================
Build      Cells    Registers  Slack       Latest path
=========  =======  =========  ==========  =====================================
Large      103,937  13,693     +0.09 ns    ``TOLERANCE`` to the list entries
Small      96,502   12,831     +0.02 ns    ``entry_insert`` to the list entries
=========  =======  =========  ==========  =====================================

The window planner's paths have at least 0.9 ns to spare against the
96 MHz clock in the static timing report of both builds.

Before the fetch cycle, whole-block synthesis of the large build (``make
synth``) had its latest path in the record walk, from ``phase`` through the
list read and the spacing test to ``slot_freq``. It no longer appears among
the latest paths of the whole block. The layouts of the unit are given in
*Layout*, section *Results*.

Every multiplier of the unit follows the project's multiplier rule. The
fraction product, the grid size and the angle correction are ``lr_mul``
instances, each with operand registers of its own, registered partial
products and then their registered sum, and nothing but wiring lies
between an operand register and its partial products.

Verification
------------

The unit testbench (``dv/tests/bin_assign``) drives the unit through a
flat-port wrapper. The test plays the dip detector (candidates at least four
cycles apart with random further gaps and a random ready on the monitored stream, then ``chain_done``), the
sweep sequencer (window ready at random, re-search candidates after the
last window) and the tone table (random active entries). A Python model
written from the specification computes the windows, the ASSIGN records
and the commits, and every job is compared word for word. The test also
checks the number of ``cand_drop`` pulses against the model's count of
dropped candidates, that every record is three beats long, that no slot is committed
twice, that the commits follow the last record and that ``assign_done``
follows the commits and is pulsed once.

Directed cases:

- every design frequency found, in a comb over all slots,
- one missing, found by its re-search window, with a re-found neighbour
  that must be dropped,
- three really absent, with their windows and nothing found,
- every design frequency missing after an empty first pass that ends in
  the cycle after the start, so that the planner starts as early as it
  can,
- extra, merged (two design frequencies on one candidate), wide,
  unreliable and too close in one job,
- two matched design frequencies closer than ``MIN_SPACING``,
- spacing exactly at ``MIN_SPACING`` (kept) and one word below (left out),
- two candidates at the same distance from a design frequency,
- no design list with an expected count, spacing, extra and unreliable,
- more resonances than masked slots, and missing records,
- 64 candidates with no count limit,
- 90 candidates with repeated prominences, of which the 64 most prominent
  must be kept, with 26 drop pulses and every candidate above the
  repeated values kept,
- a design list whose first pass fills the list with 71 candidates, where
  the re-search candidate of the missing design frequency, less prominent
  than every kept one, must still get a place and be matched,
- a design list longer than the mask, with windows clipped at both ends of
  the span,
- a downward sweep, and an upward one that crosses 2\ :sup:`31`, each
  with the resonance at step 110 of 128 found only by its window at steps
  64 to 127,
- windows of upward and downward sweeps at half a step (rounded up), one
  word below it, beyond the last point (clamped), at a distance of
  -2\ :sup:`31` and 2\ :sup:`31` - 1, and behind the start, and windows
  of a step word of 2\ :sup:`31` and of a step of 0, where the planner's
  nearest grid index is compared with the model as well,
- an empty pass, and a track job, which the unit must leave alone,
- a halt while records are being written, then a clean job,
- a halt at the first commit (every commit must still follow, with no
  ``assign_done``),
- a halt 0, 1 and 2 cycles into a commit sequence over every slot, where
  every commit must follow, ``idle`` must stay low until the last commit
  and rise after it, and no commit may follow its rise (at 16 slots the
  last commit comes 17 to 19 cycles after the halt),
- a halt while a re-search window is offered (it must be withdrawn and
  none may follow), then a clean job.

Twenty-five random jobs follow, with and without a design list, random
masks, comb and single-tone grids, tolerances and spacings. The test
fails unless the random jobs produce every outcome flag and at least one
re-search window.

A reset in the middle of the records, followed by a job that starts in
the first cycle after reset, is the last directed case.

``pytest tests/bin_assign`` runs both builds (16 and 8 slots). We ran it
under both simulators, and all four tests passed in both builds. Four more
seeds with 60 random jobs each also passed under Verilator. We also
applied four faults to a copy of the RTL (no rounding in the angle, a
strict spacing test, the later of two equal distances, no rounding of the
nearest grid index). All four failed the unit test after the two directed
boundary cases were added.

The bound checker ``lr_bin_assign_checker`` asserts that no slot is
assigned or committed twice in a job, that every commit is to a masked
slot, that the list stays sorted, the keep rule (a replacement only on a
full list, the replaced entry the least prominent, the decision to replace
as the rule gives it, candidates at least four cycles apart), that the
grid size is ready while the planner runs, that no
commit happens while a record is pending, that ``assign_done`` is one cycle long
and nothing follows it, and the handshakes of the record and window
streams. With a fault applied to a copy that never takes a slot off the
free slots, its ``slot_assigned_once`` assertion stopped the unit test. The proof ``lr_bin_assign`` in *Formal proofs* shows the slot
properties for any input sequence.
