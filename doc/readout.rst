Readout engine
==============

The readout engine (``lr_readout``) turns the feedback sequencer's play and
acquire commands into pulse tones, weighted integration windows and one state
bit per slot. It owns the envelope and weight memories, the discriminator and
the shot records of the readout ring. What it does at the ports, with every
latency and formula, is in *Interface specification*, section *Readout
engine*. This note covers how it is built.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``lr_readout``
     - Command acceptance, busy and ownership, tone entry capture, result
       bookkeeping, feedback output
   * - ``lr_readout_mem``
     - One memory of 1,024 rows with the host loader, instantiated for the
       envelope and for the weights
   * - ``lr_readout_play``
     - Play timing and the amplitude scaling by the envelope
   * - ``lr_readout_acq``
     - Acquisition delay, window and weight rows toward the demodulator
   * - ``lr_readout_rotate``
     - Unit phasor of one slot's angle and the rotation of its integral
   * - ``lr_readout_record``
     - Shot record queue and serializer

The engine has no state machine beyond two counters per command. A play and
an acquisition run side by side, each with its own memory, so neither ever
waits for the other.

Memories
--------

Each memory holds 1,024 rows of ``NUM_SLOTS`` 16-bit values, 256 bits in the
large build and 128 in the small one. A row is read whole in one cycle, so
the memory is four banks of 256 rows behind ``lr_ram_sp``, which maps each
bank to 64-bit wide single-port macros of 256 words (16 macros per memory in
the large build, 8 in the small one). No new macro model was needed.

The host writes 32 bits (two slots) at a time, but the wrapper writes whole
rows, so the loader merges each host word into its row. It reads the row in
the cycle in which the word arrives and writes the merged row in the next
cycle. APB writes come at most every second cycle, so the merge never meets
the next word.

A row read for a play or an acquisition always takes the port, because its
latency is fixed. A host word that meets one waits in the loader, in
registers for its row, pair and data, and the loader fetches the row and
writes it back merged in the next two cycles without a read. If a read takes
the write cycle, the row is fetched again. A play leaves at least four cycles
without an envelope read between its last row and the next play's first, and
an acquisition more than that, so a waiting word is written at the latest
after the last row read of the play or acquisition that it met.

While a word waits, a read of its row takes the word from the loader, and so
does a read in the cycle in which the word arrives. The read registers which
pair to replace, so that only a 2:1 mux per bit follows the bank select on
the macro output. The host word is therefore seen by every read from the
cycle in which it reaches the memory on, whatever the cycle of a pulse job's
dispatch, and the engine's latencies are unchanged.

The loader holds one waiting word. That is enough, because a word can only
wait behind a play or an acquisition, and the register file refuses memory
loads while a pulse job is active. The memory's own checker
(``lr_readout_mem_checker``) flags a word that arrives while another still
waits.

Every bank decodes its own address, chip select and write enable from the
memory's inputs, and synthesis keeps the four copies apart (``dont_touch``).
The row of a play's first read comes from the command in the issue cycle, so
the address is late. With one shared decode, a single weak gate drove the
address pins of every macro of a memory (16 in the large build) at the end of
that path, and the large build missed the clock there by 0.77 ns. With the
copies, no path to these pins comes within 1 ns of the clock in either build.
The copies compute the same values in the same cycle as the shared decode,
which still sets the bank of the read data, and the memory's checker asserts
that they agree in every cycle.

Plays
-----

A play reads one envelope row per cycle from its issue cycle on, with the
first row taken straight from the command. The row data arrive one cycle
later and go through the bank select and the loader's forwarding mux
straight into the operand registers of each slot's multiplier (``lr_mul``),
because the macro's access time (up to 5.3 ns at the slow corner) leaves no
room for more logic behind it. The other operand register
takes the amplitude that the slot's entry copy takes in the same cycle. The
partial products of ``A * E`` are registered in the next cycle, and their sum
with the rounding bias in the cycle after, and only the slot mask follows
that register on the way to ``pulse_tone.amp``. Together with the tone
generator's 8 cycles, row 0 reaches the DAC port 12 cycles after the issue.

The frequency and amplitude of each slot are copied from the active tone
table in every cycle in which the slot is not busy and held while it is.
Because busy rises in the issue cycle itself and the tone table activates a
pending entry only in a cycle without busy, the held copy is the entry active
in the issue cycle.

Ownership at the tone generator is the busy mask delayed by one register.
The slot is thus owned for a few cycles of zero amplitude before the first
row and one cycle after the last, and it keeps the pulse frequency for the
whole acquisition, so the demodulator mixes a window with the frequency of
the slot's own entry even when a sweep job owns the slot otherwise.

Acquisitions
------------

The acquisition counts its delay down from the cycle after its issue, then
reads one weight row per cycle. The row data and the window controls are
registered together onto ``lr_acq_if``, so the first window beat is three
cycles plus the delay after the issue. ``dump`` is driven on every slot with
the last beat, which makes the demodulator return a result on every slot even
for an empty slot set, so the end of an acquisition never depends on its
mask.

The engine does not look at ``adc_valid``. The demodulator takes every beat
of the window, clears the integrator on the first one whatever its
``adc_valid``, and weights a beat without ``adc_valid`` by zero. A window
without a single valid beat therefore returns zero.

Discriminator
-------------

The demodulator holds a window's integrals for one cycle only, in the cycle
of its ``result_valid``, eight cycles after the last beat. Each slot's
``lr_readout_rotate`` loads them in that cycle, together with the slot's
unit phasor, into the operand registers of its four multipliers
(``lr_mul``) and then:

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Cycle
     - Work
     - Adders
   * - 9
     - integrals and phasor held in each multiplier's operand registers
     - none
   * - 10
     - ten partial products per product, an 11-bit part of the integral
       by a 9-bit part of the unit, each with its sign or zero bit
     - none
   * - 11
     - four 66-bit products, each the sum of its partial products
     - one tree, 66 bits
   * - 12
     - ``v_re`` and ``v_im``, bits 64:33 of the 67-bit sums
     - one, 67 bits
   * - 13
     - comparison with the threshold, ``result_valid``
     - one, 32 bits
   * - 14
     - ``fb_mask`` and ``fb_valid``
     - none

The cycles count from the last window beat on the ADC port. The unit cosine
and sine of each angle come from the tone generator's own lane module
(``lr_nco_lane``) with the angle in the upper 16 phase bits. Two such lanes
serve all slots, one slot each per cycle from the cycle after the issue, so
the last phasor is held from cycle ``NUM_SLOTS / 2 + 3`` after the issue
(11 in the large build). The shortest acquisition needs it in cycle 11, when
the operand registers take its one-beat window's integrals. Each lane's
angles are loaded into a shift register at the issue, so the sine table of
a lane reads a register rather than a selection among the slots. A lane per
slot would cost 32 quarter-wave tables in the large build instead of 4.

An integral stays below 2\ :sup:`48` in magnitude within the window limits
(the rounded lane sum is below 2\ :sup:`22.5`, the weight below
2\ :sup:`15` and the window at most 2\ :sup:`10` beats), so the rotated value
stays below 2\ :sup:`30` after the scaling and the dropped top bits only
repeat the sign.

Feedback latency
----------------

The feedback output follows the last window beat by 14 cycles: 8 in the
demodulator and 6 in the engine. The specification's limit is 24, which
leaves 10 cycles for register stages that may be added to the demodulator's
mixing path or to the rotation, because the engine starts from the
demodulator's ``result_valid`` rather than from a fixed count. Each stage
added to the rotation costs the budget one cycle, and the rotation has none
added so far (see *Timing*). The top-level tests measure
the latency cycle by cycle on both builds (see *Tests*).

Shot records
------------

The record queue holds two whole records (about 1,100 bits each, in flops)
and a serializer that sends the head one word per cycle. A record enters the
queue in the cycle of the result, so an acquisition is never held up by the
ring. With the shortest acquisitions a result comes every 17 cycles and a
record of 16 slots is 18 words long, so two entries are needed to ride
through back-to-back shots. A record that finds the queue full is dropped in
the engine and counted in the auxiliary field of the next record that gets
in. The engine also pulses ``shot_drop`` for each such record, and the DMA
counts these pulses in ``SHOT_DROPS`` together with the records that the
readout ring drops, so the register holds every dropped shot record.

The readout ring has a two-input record mux in front of it, for the shot
records and the error monitor's end records of the pulse job. Both are
flushed by the pulse side's halt.

Timing
------

We time the engine in the full-design run of ``make synth`` at the slow
corner (1.08 V, 125 C) with the 10.42 ns clock, by the static timing of the
unplaced netlist. Synthesis builds the netlist for a 7.0 ns period of its
own and trades the slack that its own layout estimate shows for area.

Every multiplier of the engine is the shared pipelined multiplier
``lr_mul``. Neither build has a failing endpoint in the engine in
``make synth`` on this version. The rotation's partial products are the
latest paths of the large build:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Path
     - Large build
     - Small build
   * - Rotation, operand register to a partial product
     - +0.29 ns
     - +0.65 ns
   * - Play, operand register to a partial product
     - +0.88 ns
     - +0.54 ns
   * - Before the shared multiplier, rotation partial products
     - -0.48 ns
     - -0.17 ns

Each 50 x 16 product is cut into ten partial products of an 11-bit part of
the integral by a 9-bit part of the unit, and each 9-bit part of the unit
feeds five of them. Copies of the operands for every partial product, or for
every two, were tried and taken back, because in both runs synthesis found
its own period out of reach and the whole design missed the clock (*Tools*,
section *Synthesis*).

The memory macros give their read data 5.15 to 5.3 ns after the clock edge
at the slow corner, so the engine places no arithmetic behind them. When the
play still multiplied the envelope data in the cycle they arrived, that path
could not meet the shorter period synthesis builds for, and synthesis
relaxed the clock of the whole design. With the row data registered first,
the paths through the macro outputs were these (static timing against the
10.42 ns clock, the synthesis script of ``make synth-0`` and ``make synth-1``
with reports through the macro outputs added), measured before the row data
went straight into the play multipliers' operand registers and not read
again since. The register at the macro output is the same in both forms.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Path
     - Slack
     - Run
   * - Envelope macro to the play's row register
     - 4.57 ns (small), 4.41 ns (large)
     - ``make synth``
   * - Weight macro to ``lr_acq_if`` weight register
     - 4.43 ns (small), 4.41 ns (large)
     - ``make synth``

The loader's forwarding mux (a 2:1 mux per bit with a registered select)
now follows the bank select on both paths. We timed them again in the unit
synthesis step of ``make pnr-readout`` with the same reports added, static
timing of the unplaced netlist against the 10.42 ns clock, and in the large
build also the version without the mux in the same way:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Path
     - Without the mux
     - With the mux
   * - Envelope macro to a play multiplier's operand register
     - 4.58 ns (large)
     - 4.18 ns (large), 4.24 ns (small)
   * - Weight macro to ``lr_acq_if`` weight register
     - 4.45 ns (large)
     - 4.23 ns (large), 4.17 ns (small)

The row compare that sets the mux select is the latest path of the unit's
own layout estimate in the large build, which still meets the 7.0 ns build
period with 0.34 ns to spare (0.32 ns without the mux). ``make synth`` has
not been run on this version.

Assertions
----------

``lr_readout_checker`` is bound to ``lr_readout`` and
``lr_readout_mem_checker`` to each ``lr_readout_mem``.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Assertion
     - Rule
   * - ``busy_covers_play``, ``busy_covers_acquisition``
     - every slot of an active play or acquisition is busy
   * - ``busy_from_issue``, ``busy_has_cause``
     - busy rises in the issue cycle and never without a command
   * - ``ownership_follows_busy``
     - ``pulse_tone.on`` is the registered busy mask
   * - ``amplitude_only_when_owned``
     - no pulse amplitude on a slot the pulse side does not own
   * - ``one_acquisition_outstanding``, ``one_result_per_acquisition``
     - one result for each accepted acquisition, never more
   * - ``acquisition_ends_with_result``, ``result_ends_acquisition``
     - an acquisition ends exactly with its result, or with a halt
   * - ``acc_only_in_window``, ``first_only_with_acc``
     - no ``acc_en`` outside an acquisition or its slots
   * - ``dump_in_acquisition``
     - ``dump`` only within an acquisition and on every slot
   * - ``angle_stable_in_acquisition``
     - captured angles and thresholds hold during an acquisition
   * - ``play_refused``, ``acquisition_refused``, ``overlap_has_cause``
     - ``overlap`` exactly for refused commands
   * - ``no_load_during_pulses``, ``reads_only_when_active``
     - host loads never meet a play or an acquisition, and rows are read
       only by an active play or acquisition or in a play's issue cycle
   * - ``load_written``, ``merge_of_fetched_row``
     - an accepted host word is written to its row by the second of two
       cycles without a row read, merged into the row's data as fetched
       (``lr_readout_mem_checker``)
   * - ``no_stale_read``
     - a read of a row whose word waits, or arrives in the read's cycle,
       returns that word (``lr_readout_mem_checker``)
   * - ``one_word_waiting``
     - a host word never arrives while an earlier one waits
       (``lr_readout_mem_checker``)
   * - ``record_held``, ``shot_record_type``
     - record beats are held until taken and start with a shot header
   * - ``records_idle_waits``
     - ``records_idle`` is low while a record is still to come
   * - ``feedback_follows_result``
     - ``fb_valid`` is the registered result

Tests
-----

The top-level tests are in ``test_readout.py`` and run on both builds. The
feedline there is a loopback (the ADC beat is the DAC beat five cycles
earlier), and every expected value comes from a model written from the
interface specification: the DAC beats of every play, the integrals, rotated
values and states, the shot records and the feedback timing.

- ``LoopbackDiscrimination``: a readout job of four shots with the envelope
  and weight rows wrapping at the end of the memories.
- ``PlayWithoutAcquisition``: a sequence job that only plays, a tone commit
  during the play that waits for the pulse boundary, and a second play with
  the new entry.
- ``FullReadoutRing``: a readout ring with room for three shot records, with
  drops counted and the feedback timing unchanged.
- ``ResetMidShot``: a reset in the middle of a window, an APB access in the
  first cycle after it, and a job afterwards that relies on the memories
  having kept their contents.
- ``WindowWithGaps``: missing ADC beats inside a window and at the start of
  the next one, which must not add to the first window's integral.
- ``PlayOutlastsAcquisition``: a play of 600 rows with a 40-beat
  acquisition, and a commit that stays pending until the play ends rather
  than the acquisition.
- ``OverlapRefused``: a shot period shorter than the play, so the second
  play is refused and the job ends with the overlap error.
- ``ShortestAcquisition``: a window of one beat three cycles after the
  issue on every slot, which needs the last angle phasor in time.
- ``SlowBusRecordDrops``: AXI ready and valid held low on 97% of cycles
  for 24 shots of 40, so that the engine's queue fills. Every record that
  gets through carries the exact number dropped before it, ``SHOT_DROPS``
  equals the sum of those numbers, and the shots keep their timing.
- ``WindowWithoutValidBeat``: every beat of the second window has
  ``adc_valid`` low, so its integrals are zero and its states follow from
  the thresholds alone.
- ``WatchdogEndsStalledBus``: the AXI write address channel is held off
  from before the job until after its end, with the bus timeout off. The
  job's records cannot drain, so it ends on its watchdog without end records
  and with status 2 in ``PULSE_RUN``. The next job ends normally.
- ``WatchdogEndsUnfitRecord``: a readout ring of four words, which takes no
  shot record and no end record. Every shot record is counted in
  ``SHOT_DROPS``, the job ends on its watchdog with status 2, and a job after
  the ring is set up again ends normally.

The memory has a unit test of its own, ``dv/tests/readout_mem``, on both
builds' slot counts. It checks every row read against a model of the host
loads in which a read sees every load of its own or an earlier cycle, with
the memory's checker bound:

- ``load_around_first_read``: a host load in every cycle from six before to
  nine after the first read of an eight-row burst, into the burst's first
  row, a later row of it or a row read only by the next burst, after a
  stream of loads every second cycle. Bursts cross a bank border and the
  wrap of the row address.
- ``load_in_read_stream``: single loads at random cycles of 200-row bursts,
  each read again by a second burst four cycles later.
- ``random_loads_and_reads``: 4,000 cycles of random reads of six rows at
  densities from none to every cycle, with a load in half of the cycles in
  which the loader can take one.

Against the memory before the loader held waiting words, with its checker
left out, the first case loses the load at offsets -1 to 7 (27 of its 48
scenarios), and the other two cases fail as well, on both slot counts.
``test_planted.py`` applies the deliberate test bugs of ``planted.tsv`` to
copies of the tree and requires both the model and the checker to report
each of them on both slot counts: a word dropped when a read meets its
arrival (p101) or its merge (p102), which is what the loader did before, and
no forwarding (p103).

The sweep side's DAC tracker follows only planned sweep tones, so these tests
skip its check and compare every beat of their plays with their own model.
The first beat that a slot is owned may or may not have advanced the phase
by the new frequency, which the tone generation rules leave open, so the
model tries both for the first play on a slot and requires one to explain
every beat.

Known limits
------------

- Shot records dropped by a halt or a reset are not counted in
  ``SHOT_DROPS``. The done record reports the abnormal end instead.
- The rotation uses four 50 x 16 multipliers per slot. A shared rotator for
  the imaginary parts, which only the records need, would save a quarter of
  the engine's multipliers at the cost of a longer record path.
- The rotation's partial products meet the clock with 0.29 ns to spare in
  the large build (see *Timing*), the least of the design.
