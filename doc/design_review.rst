Design review
=============

The plan was reviewed by working concrete cases through it: operations that
meet on the same state, full queues, errors and resets in mid-operation, and
the budgets. Each row below is a fault that held for the plan, with the fix
that the design carries and the test or run that covers it. "Not yet
covered" means that no test exists yet, and the row stays open in the
known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A stall on a full trace ring lets points of one slot reach the
       derivative filter on consecutive cycles, so its per-slot
       read-modify-write reads stale state.
     - high
     - Every unit with per-slot state restores the 32-cycle spacing with a
       pacer at its input, and keeps per-slot state in flops or a one-read
       one-write RAM.
     - Top ``test_corners`` TraceRingFullSingleTone and TraceRingFullComb,
       the pacer spacing proof in *Formal proofs*, and the dip detector's
       stall test with its read-after-write assertion
   * - A window re-search of a comb read as a running stream divides by
       another slot's reference entries, and four times the dwell makes the
       magnitude about 12 dB high.
     - high
     - Reference addresses come from the step index and slot position of
       the recording sweep, and extra integration is power-of-two repeats
       taken off the exponent.
     - Top ``test_assign`` AssignResearchFinds for the repeats (window points
       exactly, at the sweep's scale) and CombResearchAcrossBoundary for the
       comb walk across a sub-band boundary with reference division
   * - A re-search at four times the longest dwell with 16 repeats wraps the
       accumulator into a false minimum, and weighted readout integration
       reaches 2^58.
     - high
     - 50-bit accumulators with an overflow assertion, re-search repeats at
       most 16, track windows at most 512 points, lane sums rounded to 24
       bits before the weight multiply.
     - Top ``test_targets`` MaximumDwellFullScale with the accumulator
       overflow assertion, and ``test_pulse_limits`` FullScaleWindow: two
       weighted windows of 1,024 cycles at full-scale weights and ADC rails
       of both signs, integrals at 2\ :sup:`47` per component and within
       0.01% of the bound as a complex value, records exactly as the model
   * - A sequence job on every slot blocks tracking until the experiment
       ends.
     - high
     - The pulse side has priority in time and the sweep side measures in
       quiet time on any slot.
     - Top ``test_pulse`` TrackBesideSequence and TrackBesideReadout: a
       track job ends normally in the free waits and shot gaps of a running
       pulse job of one slot. Top ``test_track_limits``
       TrackBesidePulsesEverySlot: a readout job on every slot leaves its
       shot gaps free, and a track job retunes one of its slots there, with
       every DAC beat as the model
   * - Track windows laid out as a comb and stitched across unrelated
       windows give one slot a phantom dip and declare the next lost.
     - high
     - Track windows are centred on each slot's active frequency and
       measured one slot at a time. Only contiguous comb sub-bands are
       stitched.
     - Top ``test_track`` HoldAndRetune: three distant slots, one with its
       dip in the first 32 points of its window, each retuned or held from
       its own window
       and top ``test_tracking`` TrackHold and TrackRetune
   * - Simultaneous comb tones leak into each other's integrals at -13.7 dB.
     - high
     - Comb spacing on the integrate-and-dump null grid, checked at
       dispatch, single-slot track windows, sweep tones muted while the
       pulse side is busy, and a reference model that demodulates the
       sample stream.
     - Top ``test_corners`` CombBoundaryDip, through a model that
       demodulates the sample stream, and the descriptor checks of
       *Sweep sequencer*. Beside a pulse job, top ``test_pulse``
       TrackBesideSequence, TrackBesideReadout and LongPlayBesideTracking
       compare every DAC beat with the pulse model, which allows a sweep
       tone only in quiet time
   * - Dips in the last 32 points are never decided, and a 16 by 32 comb
       suppresses every dip.
     - high
     - Open crossings are decided at the end of a slot's data as edge
       candidates, combs need 64 points per sub-band, and only sub-bands
       with a contiguous neighbour below suppress their first 32 points.
     - Dip detector tests edge_dips and comb_boundaries, top
       ``test_corners`` CombBoundaryDip
   * - An SLVERR on a shared ring either shows a stale record or stalls the
       other side.
     - high
     - One producing side per ring, the head never passes a failed record,
       cause and address in per-side status registers, sequence numbers,
       and a bus timeout that only reset clears.
     - DMA tests of SLVERR and DECERR on each ring and on reads while the
       other side runs, top ``test_corners`` AxiWriteSlverr,
       AxiWriteDecerr and AxiReferenceReadSlverr
   * - A tone table swap during an acquisition judges an old-frequency
       integral with the new angle and threshold.
     - medium
     - A slot is busy until its last acquisition ends, an acquisition
       captures its angle and threshold when it starts, and pending entries
       become active only after an explicit commit.
     - Top ``test_pulse`` CommitEveryPhase (a commit at each cycle of the
       shot period, with plays, records and feedback from the entry each
       shot started with) and CommitWhilePlaying
   * - Shifting a small per-tone amplitude for a retry gives a gain error of
       -0.06 dB.
     - medium
     - The attenuation shifts the full-precision product before the single
       rounding.
     - Top ``test_corners`` ClippedSegmentJoinsNeighbours
   * - The candidate list, filter taps and detector history exceed 4,096
       bits but are read in parallel.
     - medium
     - These arrays are flops and the detector compares its history in
       parallel.
     - ``make synth``: the only SRAM macros are the segment buffer, the
       head window and the normalizer output buffer
   * - A retune changes the frequency but leaves the discriminator angle
       stale, turning the integral by 90 degrees at 500 ns of delay and
       500 kHz of drift.
     - high
     - A committed retune corrects the angle by the frequency change times
       the delay register in the same entry update.
     - Top ``test_track`` HoldAndRetune and ``test_tracking`` TrackRetune
       check the committed entry and angle against the formula of
       *Interface specification*, ``test_track_limits``
       TrackThresholdBoundary and TrackCaptureBoundary do so at the
       decision boundaries, and ``test_pulse`` RetuneAngleRule checks
       the states of shots after an entry with the corrected angle (the
       entry there comes from a host commit, not from a retune)
   * - Track tones sweep across readout resonators during a circuit's wait
       and ring down into the next readout integral.
     - high
     - Sweep tones sound only in intervals the pulse job marks free, and
       stop a ring-down time before the interval ends.
     - Top ``test_pulse`` TrackBesideSequence (free waits),
       TrackBesideReadout (free shot gaps) and LongPlayBesideTracking, and
       top ``test_track_limits`` TrackBesidePulsesEverySlot (every slot
       plays, one is retuned in the gaps) and TrackRetuneBesideReadout (a
       retune's own commit during the shots, with the sweep sequencer
       checker's quiet-start rule)
   * - A sweep-side commit waiting for a pulse boundary activates a
       half-written host entry.
     - high
     - The host has its own staging entry, copied whole at its commit. The
       sweep side commits whole entries, and the host wins a same-cycle
       commit.
     - Top ``test_review`` ToneStagingAtomic and the tone table checker
       (entries copied whole, host wins), top ``test_assign``
       AssignAllFound, which reads back whole entries committed by the bin
       assigner, and top ``test_tracking`` TrackBehindSearch, in which a
       retune replaces a host entry committed during the job. Top
       ``test_pulse_limits`` CommitMeetsRetune commits from the host one
       cycle before, in and after the cycle of a retune's commit, found by a
       polling run from reset with the same stimulus: the host wins in the
       same cycle. In top ``test_track_limits`` TrackBesidePulsesEverySlot a
       retune's own commit during the shots takes effect whole at the tracked
       slot's next play. The tone table's own unit test ``tests/regs``
       host_wins_same_cycle_commit drives a host commit and a sweep-side
       commit (as the bin assigner or the tracking unit makes it) on one slot
       in the same cycle, for every slot with the slot idle and busy, and in
       4,000 random cycles against a model, and the tone table checker's
       ``host_wins_same_cycle`` property and cover point watch the cycle
   * - The DAC clip flag latched only over the dwell misses clipping of the
       samples that the dwell integrates after the loop delay.
     - high
     - The clip flag is latched from the first settle cycle to the last
       integrated beat.
     - Top ``test_review`` DacClipInSettle
   * - A re-search window across a sub-band boundary reads entries beyond
       the reference trace.
     - high
     - The window walks the recording grid into the next slot position and
       is clipped to the recorded span.
     - Top ``test_assign`` CombResearchAcrossBoundary: the re-search window
       of a missing resonance starts in sub-band 0 and walks into sub-band 1
       with reference division, its points against the model and the sweep
       sequencer checker following the walk of every window point.
       CombResearchRaw runs the same window with raw points. The
       ``comb_windows`` task of the sweep proof in *Formal proofs* proves the
       walk, its carry and the clip for every window on a two-slot comb of
       64 points
   * - A slot stops being busy while its pulse still plays, or a play with
       no acquisition is busy forever.
     - medium
     - Busy is an active play or an issued acquisition that has not ended.
     - Top ``test_pulse`` PlayWithoutAcquisition and
       LongPlayBesideTracking (commits wait for the end of the play, sweep
       tones return with it, and the job ends)
   * - A record longer than its ring minus one word, or longer than half
       an empty ring at an unlucky head, never fits, and a job with the
       watchdog off then hangs, because a host abort after the normal end
       is ignored and a ring init is refused while the side is active.
     - high
     - A ring size below twice the longest record is refused with
       ``pslverr`` (``MIN_SIZE``), a job that starts on a ring left at size 0
       ends with status 6, and a host abort is taken in every state of a job.
     - DMA unit test halt_drops_issued_records, planted-fault test
       ``tests/dma/test_planted.py`` AbortAfterNormalEnd (a comb search whose
       trace ring cannot drain, watchdog off, ended by a host abort with
       both end records). The register refusal is left to the top tests
   * - The watchdog's expiry in the very cycle of a normal end is ignored
       and uses up the one halt at the watchdog, so a job whose rings do not
       drain ends only at twice the watchdog, without end records, and its
       records still on the bus may land after its end.
     - high
     - The watchdog halts a job in every state before its end records, and
       every halt drops the side's records that have not moved the head,
       those already on the bus included.
     - Planted-fault test ``tests/dma/test_planted.py``
       WatchdogMeetsNormalEnd, both builds: fails on the design before the
       fix (the second search ends at twice its watchdog with no end
       records) and passes after it, and the DMA unit test
       halt_drops_issued_records
   * - The last TRACK record of a halted job reports a retune that was not
       made, because its write was already on the bus at the halt.
     - medium
     - A halt drops every record that has not moved the head, and a record
       found in memory in the halt cycle still commits its retune.
     - The tracking unit's checker (commit in the halt cycle exactly when
       the record is found in memory) and the DMA unit test
       halt_drops_issued_records
   * - A search started on reset values takes absolute thresholds of zero,
       so every noise crossing is a candidate, and a spacing of zero lets
       two candidates near the bottom of one dip take two slots. A
       design-list search with the reset tolerance of zero matches no
       candidate and asks for a re-search window for every design index.
     - high
     - ``THRESH_MODE`` resets to the noise thresholds and ``MIN_SPACING``
       to 2\ :sup:`24`. A design-list search is refused with a descriptor
       error while its shadowed ``TOLERANCE`` is zero.
     - Top ``test_reset_search`` CombFromReset (a comb after reset with
       only the rings, probe power, reference and descriptor written) and
       DesignListNeedsTolerance (refused at the reset tolerance, then run
       with a tolerance)
   * - A host load of the envelope or weight memory that meets a row read
       is lost, and the register file's refusal does not cover a load that
       completes in the cycle before a pulse job's dispatch decision.
     - medium
     - The memory's loader holds a word that meets a row read and forwards
       it to reads of its row.
     - Top ``test_load_dispatch`` EnvelopeLoadBeforeDispatch,
       EnvelopeLoadBeforeReadout and WeightLoadBeforeReadout: a load in
       the cycle before the dispatch decision, found from reset by the first
       refused load, lands in the first row that a sequence job or a
       readout job plays or weights. The two envelope cases that were run on
       the design before the fix pass there as well, so the top does not
       reach a load that meets a row read
   * - The done record counts candidates in 8 bits and saturates at 255,
       while a comb search can report more DIP records.
     - medium
     - The header's 16-bit information field carries the count, and body
       bits 15:4 are zero.
     - Top ``test_reset_search`` DoneCountPast255 (more than 255
       candidates), and the environment's assignment and tracking checks,
       which compare the header count with the DIP records of every job
   * - At 16 slots a tone-table commit sequence halted near its start runs
       up to 23 cycles, while the error monitor's drain lasted a fixed 16
       cycles. Only the time that the end records took kept the last
       commits ahead of the job's ``done`` and the next job's start.
     - high
     - The bin assigner reports ``idle`` from a register, and the error
       monitor leaves its drain only when the 16 cycles are over and the
       sweep side's units are idle. A second host abort that meets a busy
       unit is held until it is idle. Every other unit's drain bound is
       given in *Error monitor* and asserted by a bound checker.
     - The bin assigner's unit test halt_early_in_commits (halts 0 to 2
       cycles into a 16-slot sequence), the error monitor's unit test
       drain_waits_for_busy_units, the ownership proof at 16 slots with the
       monitor's end rule and its reach task for a commit 17 cycles after
       the halt, the top checker's assertion that no assigner or tracker
       commit lands after the sweep job's ``done``, and top
       ``test_halt_commit`` HaltInCommits (an abort in the first commit
       cycles with a track job queued behind it)
   * - A comb step whose first beat rounds to the old word's DAC samples
       (steps of 2\ :sup:`18` on the small build) made the testbench's tone
       tracker take the step a beat late, so it fell behind in every slot
       and reported the whole stream as wrong while the DIP records still
       matched.
     - medium
     - The tracker looks back up to 64 beats for the first beat from which
       the next settings explain every beat, and dates the step there.
     - Top ``test_reset_search`` DoneCountPast255 on steps of
       2\ :sup:`18` on the small build, and the tracker's self-tests that a
       2\ :sup:`18` comb is dated to its first beats and that a lane taking
       each word a beat late is still reported
   * - The mutant runner took the unchanged tree's outcome per simulation,
       so an item failing in Python after its simulations passed counted
       as passing, and its mutant as killed.
     - medium
     - Every pytest run records pytest's own outcome of each item, the
       runner judges the unchanged tree and every mutant by it, and a row
       whose item does not pass on the unchanged tree fails the target.
     - ``make mutants``, and the runner's check on copies in *Test plan*,
       section *Mutants*
   * - In a comb whose sub-bands end within the filter's reach of step 32
       (64-point sub-bands with the 7-tap filter), a window opened at steps
       29 to 31 of a sub-band above the lowest was closed by a point of the
       stitch pass and kept, while the stitch pass of the sub-band below
       reported the same dip, so its DIP record came twice. The dip model
       carried the same rule, so bit-for-bit checks agreed with it.
     - high
     - The drop rule is taken from where a window opened: a window reached
       by a stitch point whose step still lies before the end of its
       sub-band counts as opened in the slot's own data.
     - The dip detector's unit test comb_split_short_sub_bands (64-point
       sub-bands, a dip at every step from 24 to 34, filter half-widths 2,
       3 and 7), and top ``test_comb_split`` DipsBeforeSplit (every slot,
       dips from step 26.3 to 33.3), each failing on the old design

Circle fit
----------

The plan of the circle fit was reviewed in the same way before its design
started, and its review found five faults. The rows below are those, the
lesser points and one fault of the released tracking rule that the fit's
tests showed.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - In a lower-sideband chain the point is the conjugate of ``S21`` at
       ``LO - F``, so the angle about the centre rises in RF order. At
       ``f0`` 6.5 GHz, LO 6.6 GHz and ``Ql`` 10,000 the +90 and -90 degree
       crossings swap and ``Ql`` comes out as -10,000. A downward step word
       does the same.
     - high
     - Each point is conjugated as it is written when the sideband bit is
       set, RF order follows from the sideband bit and the step's sign
       together, and the feedline and reference models conjugate for the
       lower sideband, so a design that only mirrors the frequency fails.
     - Top ``test_fit`` FitSidebands and FitDownwardStep, and the fitter's
       unit items seeded_windows and target_model, which draw both
       sidebands and both step signs
   * - With one landing wait per FIT record, 16 slots at ``P`` of 32 add
       about 1,360 cycles against a stated 640.
     - medium
     - FIT records commit nothing and follow the last TRACK record back to
       back. The bound adds their write time ``T_FIT = 7 K + 10 + T_B``.
     - Top ``test_fit`` FitExtraTime, the job's extra time against the
       formula
   * - The released bound of 0.2 degrees per point becomes about 2 degrees
       about the centre of a circle with ``d`` of 0.2, and a simulated
       ``Ql`` error reached 3.8% at the 95th percentile against a 1%
       target.
     - medium
     - The delay-removed point has its own bound, 0.005 dB and 0.02
       degrees. The released rotation meets it (0.000005 dB and 0.0070
       degrees measured), so it is unchanged.
     - The normalizer's ``test_delay_bound`` z1_bound and fit_word items
   * - At ``d`` of 0.9 and ``phi`` of 0, ``Ql`` 0.1% high and ``|Qc|``
       0.1% low put ``Qi`` 1.9% off against a 0.5% target.
     - medium
     - ``d`` within 0.03%, ``phi`` within 0.02 degrees, and the target on
       ``1/Qi`` (within ``0.001 / Ql``).
     - The fitter's unit item target_model, whose windows reach ``d`` of 0.9
   * - A 48-bit ``LO_FREQ`` in two words is shadowed torn by a job that
       starts between the host's two writes: from 6.0 to 7.0 GHz the job
       takes 5.85 GHz, and every ``Q`` of the job is 16.5% low with no flag.
     - medium
     - One 32-bit register, the LO in units of 2\ :sup:`16` frequency words
       with the sideband in bit 31.
     - Top ``test_fit_limits`` LoFreqBetweenQueuedJobs, and the register
       unit test's write of both registers around the dispatch
   * - Lesser points: the unlock re-measure of a wide window holds ``2P``
       points, the window field must name all four windows, and values from
       an ambiguous crossing must be marked untrusted.
     - low
     - Kind 3 is the wide window's re-measure of ``2P`` points. An
       ambiguous crossing sets its own status beside the values.
     - Top ``test_fit`` FitWideRemeasure, the fitter's unit item statuses
   * - In a track job with a downward step (step word of 2\ :sup:`31` or
       more), the released rule multiplied the candidate's fraction by the
       unsigned step, which adds ``frac * 2^16`` to the word, so a slot
       whose dip lay between two points was declared lost or retuned to a
       wrong frequency. The bin assigner already read the step as signed.
     - medium
     - The tracking rule reads the step as signed, in the specification,
       the tracker and its model.
     - Top ``test_fit`` FitDownwardStep, which fails on the released
       tracker, and the tracking model's own test
   * - The tracking rule left open whether a first window lost by a second
       unlock still gets the wide re-search. The testbench's tracking model
       ran it, while the tracker, its checker rules and the tracker's own
       test model end the slot there. A track job with two unlocks in one
       slot's first windows then disagreed with its model (random fit
       traffic, seeds 37 and 43).
     - low
     - A loss by a second unlock is final, in *Interface specification*,
       section *Tracking decisions*, and in the tracking model. The released
       tracker already behaved so.
     - Top ``test_fit_random`` seeds 37 and 43, the tracking model's own test
   * - The FIT checks compared a saturated ``|Qc|`` with the model's value
       before saturation, so a nearly flat wide window failed a correct
       record (random fit traffic, seed 21).
     - low
     - The checks take the model's ``Ql`` and ``|Qc|`` at the record's
       saturation limit.
     - Top ``test_fit_random`` seed 21
   * - The clip flag of a sweep step opened in its first settle cycle, while
       the DAC port still played the step before it for ``D_TONE`` cycles.
       A retry's first step therefore carried the clip of the louder
       attempt before it, so a comb that clips only at attenuations 0 to 2
       was released clipped at attenuation 3, and a clean segment after a
       clipped one was retried.
     - high
     - ``flag_en`` runs from ``D_TONE`` cycles after the first settle cycle
       to the last integrated beat (*Interface specification*, the
       ``dac_clip`` flag, and *Sample path*), in the sequencer, its checker
       and the sweep model.
     - Top ``test_clip_recovery`` CombCleanAtLowestLevel,
       SingleToneCleanAfterOneRetry and CleanSegmentAfterClipped, top
       ``test_clip_window``, both failing on the old sequencer, and
       ``test_cover`` DacClipEveryLevel
   * - A re-search window of a downward sweep, or of a sweep whose words
       cross 2\ :sup:`31`, took the design word's signed difference from the
       start over the unsigned step, so every such window sat at grid
       points 0 to 63 and the missing resonance was never found.
     - medium
     - The nearest grid index comes from the distance along the sweep,
       modulo 2\ :sup:`32` read as signed and negated for a downward step,
       over the step's magnitude (*Interface specification*, section
       *Window re-search*), in the window planner and both models.
     - Top ``test_research_direction`` DownwardStep and UpwardAcross2To31,
       the bin assigner's unit items for both forms and the rule's edges,
       all failing on the old planner
   * - A checker property with ``$past``, ``$changed`` or a look-back after
       ``|=>`` compared across a reset of one cycle, because ``disable
       iff`` covers only the cycle with ``rst_n`` low. The tone table,
       register file, job queue, readout, FIFO, ring and sweep checkers
       fired on legal ports.
     - low
     - Each such property samples ``rst_n`` in its antecedent or its
       look-back.
     - Top ``test_reset_pulse`` ToneTableThenReset, ResetsInSearch and
       ResetsInReadout, failing on the old checkers
   * - After a reset of exactly one cycle, the DAC port's first beat carried
       the last sample from before the reset (with ``dac_valid`` low),
       because the sums' enable came from a fill register that still held
       its old value at the reset edge.
     - low
     - The DAC sums clear while ``rst_n`` is low.
     - Top ``test_reset_pulse`` DacAfterResetPulse, failing on the old tone
       generator
   * - The sequencer checker required a fetched word to run in the next
       cycle, but a wait that ends at address 255 fetches past the program
       and the job stops on the overrun (status 7).
     - low
     - The fetch rule also ends on a program error.
     - Top ``test_checker_cases`` WaitCyclesAtLastAddress,
       WaitResultAtLastAddress and WaitTriggerAtLastAddress (the old rule
       fires under Verilator only, because the simulator's ``disable iff``
       takes the halt of the same cycle)
   * - The reference read checker summed the prefetch count and the beats in
       flight in 6 bits, so 32 and 32 after a halt with a reference read
       outstanding wrapped to 0 and the bound fired.
     - low
     - The sum is one bit wider.
     - Top ``test_checker_cases`` ReferenceAbortInFlight and
       ReferenceTimeoutInFlight, failing on the old checker
   * - The sweep checker's verdict handshake rule was disabled in the halt
       cycle only, while the error monitor acks a request it saw in that
       cycle one cycle later, after the sequencer withdrew it.
     - low
     - The rule accepts that ack, and the checker's verdict model counts an
       ack only with its request.
     - Top ``test_halt_verdict``, with host aborts scanned over the ends of
       the first two segments, failing on the old checker
   * - The small build's NoiseLevelsSpan20dB item was an expected failure on
       any ``AssertionError``, so a missed dip, a wrong record, a checker
       assertion, a build error or a time-out passed as its known level
       miss.
     - medium
     - Only the noise level miss, posted as its own failure and raised as
       ``LevelMissed``, is expected.
     - ``test_unattended`` NoiseLevelsSpan20dB, shown failing with a planted
       wrong expected dip
   * - Every unit's layout gave each input and output a maximum delay of 0.3
       of the period, so a path across a boundary could take 1.4 periods
       and more through a unit that passes a handshake on, and synthesis
       passed at any slack.
     - high
     - Port budgets under ``syn/budgets`` put each boundary at one fraction
       of the period, the driver's output delay the rest and the
       receiver's input delay that fraction, with rising fractions along
       every chain through a feedthrough and a tenth of the period for the
       top level's idle gate. ``make synth`` fails on negative or
       unreadable slack.
     - ``make pnr-UNIT`` of every unit of both builds on the budgets
       (*Layout*), and ``make synth``
