Test plan
=========

The top-level testbench drives ``lr_vna_top`` through its ports only. A
cocotb 2.1 environment built on pyuvm holds an APB agent on cocotbext-apb,
an AXI memory on cocotbext-axi, a sample loop and a scoreboard. Every
expected value comes from the NumPy model in ``dv/model``, which is written
from *Interface specification* and *Register map*, never from the RTL.

Environment
-----------

We close the sample loop in the testbench. Each cycle the loop reads the DAC
beat, and a tone tracker predicts it with the exact integer tone formulas of
*Interface specification*, section *Tone generation*. A beat that neither
the current settings nor the next settings of the job explain is a DAC
mismatch and fails the test. The tracker's per-slot tones then pass through
the feedline model, which is quasi-static:

- each resonator is a notch, S21 = 1 - (Ql/Qc) e^(j phi) / (1 + 2j Ql (f - f0)/f0),
  at an LO of 6 GHz plus the tone's baseband frequency,
- a complex gain and a cable delay are applied,
- seeded Gaussian noise is added per quadrature,
- the sum is rounded to 16 bits, and a lane outside the range sets ``adc_over``,
- the ADC beat of cycle c answers the DAC beat of cycle c - L (L is 4).

The loop also drops ``adc_valid`` and ``lo_lock`` on chosen cycles and can
force ``adc_over``. Every fed beat is logged under the cycle in which it is on
the ADC port, so the model demodulates the same stream and predicts leakage
between tones instead of assuming none. The model mixes the ADC beat of cycle
c with the phasor of the DAC beat of cycle c, as *Interface specification*
requires.

New settings are dated to their first beat on the DAC port, because the
model's phasors and step windows start there. A small frequency step can give
the same DAC samples as the old word for a beat or more. On the small build a
step of 2\ :sup:`18` turns lane 1 of its first beat by 2\ :sup:`18` only, often
less than one count of the sum, while lane 0 is unchanged. So when the current
settings fail, the tracker looks up to 64 beats back (since the last change)
for every start from which the next settings explain all beats up to the
current one, and dates the change to the latest such start. The other starts
are kept until a later beat rules them out, and one that outlasts the taken
start replaces it. The clip flags and feedline tones of the re-dated beats are
corrected where the feedline has not used them yet.

The model groups the tracker's step events into segment attempts, applies
the verdict table, converts the released accumulators to block floating
point and predicts the trace records, segment words, flags and the job's end
records. A step's DAC clip flag is taken from the cycle its own tones reach
the DAC port, the tone latency (8) after its first settle cycle, or from its
first integrated beat when the settle is shorter, to its last integrated
beat. Normalization is computed in double precision. The floating-point dip
positions come from SciPy's ``savgol_filter`` and the zero crossings of its
derivative, and ``find_peaks`` gives an independent check of the model's
dip detector.

When raw points differ from the model, the scoreboard also tries window and
phasor offsets of up to three cycles and reports the offsets, if any, under
which the model reproduces the design exactly. The report is a diagnosis and
never turns a failure into a pass.

The AXI memory checks every burst (INCR, size 3, at most 16 beats, no 4 KB
crossing, cache, lock and protection values), applies random backpressure on
all five channels, answers chosen address ranges with SLVERR or DECERR, and
is reset with the block.

Model self-tests in ``dv/model/tests`` check the tone tables against their
formulas, the tracker against a reference tone generator (single tone with
an unknown amplitude, comb with a retry, a small-build comb with steps of
2\ :sup:`18` whose every step must be dated to its first beat, and the same
comb with lane 1 taking each new word one beat late, which must be
reported), the loop's log against absolute cycles, descriptor rules, block
floating point, ring walking, the Savitzky-Golay coefficients against SciPy
and the float dip detector against ``find_peaks``. The assignment and tracking models are
checked against independent arithmetic: the angle correction against a
floating-point phase, the candidate frequency word against exact fractions,
and the re-search grid index against NumPy rounding for any start and
step word and against the nearest grid word found by brute force modulo
2\ :sup:`32`. Hand-worked cases cover merge, spacing, extra, missing and
re-search outcomes, the re-search windows of a downward step and of sweeps
up and down across 2\ :sup:`31`, and the tracking boundaries of *Tracking
decisions*. The clip window is checked against the step timing of both
builds: it opens with the step's first DAC beat, closes after its last
integrated beat, and back-to-back steps never share a beat.
For the pulse side they check the instruction and memory
layouts, the descriptor rules, the play amplitude, the angle rule, an
integral and its rotation against floating point, the shot record, the
ring capacity, the instruction timing of every opcode and program error,
quiet intervals, the tone table's activation, ownership and the dispersive
shift. One chain test starts the loop in cycles 0, 1 and 7 and
expects the same points, because a log read one cycle off adds a phase of
``LANES`` times the tone's phase increment to every point. The self-tests
run with the rest of the suite.

Pulse side
~~~~~~~~~~

For pulse jobs the tone tracker is replaced by a lockstep model of the pulse
side (``dv/env/pulse.py`` over ``dv/model/readout.py``, ``sequencer.py`` and
``pulse_side.py``). It runs the sequencer's instruction timing, the busy and
ownership rules, the tone table with its pulse-boundary activation, the
oscillators and the play amplitudes, and predicts every DAC beat exactly.
Acquisitions are computed from the logged ADC stream with the rounded lane
sum, the weights, the 50-bit integral, the rotation and the threshold, so
``fb_valid`` and ``fb_mask`` are checked in every cycle, and so is
``trigger_out``. A branch takes the model's own mask of the latest ended
acquisition.

The cycle from a push to the job's start is not specified, so the model
fixes the start cycle from the job's first port event (the first play beat,
``trigger_out`` or ``fb_valid``) and checks every later event against it.
That start must not precede the push, and the random program tests require
the same push-to-start delay for programs with different ring-down times,
which checks the lead of ``R`` cycles.
Where the specification leaves open whether the first beat of a new
frequency word has advanced by the old or the new word, the model follows
both and keeps the one that explains the port.

Each resonator of the feedline can carry a qubit. While its state is 1 the
resonance moves up by a dispersive shift (1 MHz in the tests). The states
are drawn per acquisition from the test's seed and set when the acquisition
is issued. Each slot probes between the two resonances, and its angle and
threshold are computed from the feedline response, so the model's states
are checked against the drawn states as well as the design's against the
model's.

Beside a pulse job the model accepts a sweep tone only on a beat whose cycle
minus the tone latency (8) is quiet by the model's rules. Such beats reach
the feedline at the sweep slot's frequency. Every other beat must equal the
pulse prediction, so a sweep tone outside quiet time is a DAC mismatch.
After a job's normal end every cycle counts as quiet, because the end of its
error and done records is not visible at the ports, so a sweep tone during
those records would go unnoticed.

The tracking limit tests (``test_track_limits``) take the sweep tones beside
a pulse job further. A sweep beat goes to the feedline at the word of the
track window grid nearest to the phase step between its lanes, so the
window sees the tracked resonance and the decision can be checked. The
sweep side runs a tracked slot's oscillator at words that no port shows
while its tones are muted, so when the pulse job also plays that slot, the
slot's phase is found again from the first beat of each of its plays (every
base phase that reproduces the beat with the other slots' exact sums) and is
checked on every later beat. Only that phase is taken from the port. The
frequency, amplitude and envelope of the tracked slot's plays, and every
beat of the other slots, are predicted.

A pulse job that follows a search or a track job meets the same unknown
phase, because a slot keeps the phase that the sweep side's last words
reached (*Interface*, section *Tone generation*). ``test_halt_commit``
finds each played slot's phase from the first beat of its first play, which
is also the beat that places the job. No sweep job runs then, so the phases
found are kept through the gaps between plays, and every later play of the
slot must follow from them.

Drifts at the exact boundaries of *Tracking decisions* come from start
candidates. A resonance half a step after a window's first point is reported
only by the detector's start window, at step ``h - 1`` with no fraction, so
the drift is exactly ``floor(P / 2) - h + 1`` steps whatever the noise. The
tests set ``RETUNE_THRESHOLD`` and ``CAPTURE_RANGE`` one word either side of
that drift. The float dip model in ``dv/model/start_window.py`` adds the
start window to the detector's rules, so these candidates are checked like
any other.

Features and tests
------------------

Every top test runs on both builds (``SMALL_BUILD`` 0 and 1).

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Feature or corner
     - Test
     - Checks
   * - ``ID``, ``BUILD``, reset value of every register
     - ``test_apb`` IdentificationAndResetValues
     - Each register against *Register map*
   * - Access types, strobes, ``SG_TAPS`` limits, W1C
     - ``test_apb`` AccessTypes
     - RW read-back with stored bits, RO writes refused, WO reads zero
   * - ``pslverr`` cases and queue full
     - ``test_apb`` ErrorResponses
     - Unmapped, slots above ``NUM_SLOTS``, push to a full queue, ring
       ``BASE`` and ``SIZE`` during a sweep, abort with flush
   * - Access in the first cycle after reset, reset during traffic
     - ``test_apb`` ResetBehaviour
     - ``pready`` low in reset, zero-wait first access, reset values
   * - Single-tone search, raw trace
     - ``test_search`` SingleToneRawSearch
     - DAC stream, raw points exactly, segment, error and done records,
       dips within 0.1 step of the model, done interrupt
   * - Single-tone search with reference division
     - ``test_search`` SingleToneDividedSearch
     - Normalized points within the normalization target, dips
   * - Overrange in the middle of a dwell
     - ``test_corners`` OverrangeMidDwell
     - Segment retried 6 dB lower, points flagged retried
   * - Near-zero reference point
     - ``test_corners`` NearZeroReference
     - Clamp flag on exactly the zeroed entries
   * - Two resonances closer than one step
     - ``test_corners`` CloseResonances
     - One dip, at the model's position
   * - Reset during an AXI burst
     - ``test_corners`` ResetDuringBurst
     - No AXI valid and no ``pready`` in reset, clean search afterwards
   * - Resets of one cycle in the middle of traffic
     - ``test_reset_pulse`` ToneTableThenReset, ResetsInSearch,
       ResetsInReadout
     - ``rst_n`` low for exactly one clock edge (checked at the ports),
       then every register read back at its reset value. Resets after host
       commits to four slots, in the setup phase of an APB write; zero to
       four cycles after a search's push, in its sweep, and while a write
       beat or a write burst waits under backpressure; in the window of a
       shot and in the cycle of its result, with no ``fb_valid`` after it.
       A search or a readout job after them as the model
   * - DAC port after a reset of one cycle
     - ``test_reset_pulse`` DacAfterResetPulse
     - A reset of one cycle in a sweep: ``dac_valid`` low and the DAC
       samples zero for the first 8 cycles after it (*Sample path*)
   * - LO unlock in the middle of a segment
     - ``test_corners`` LoUnlockMidSegment
     - Segment measured again after relock at the same level, unlock flag
   * - Missing ADC beats in one attempt, and in both
     - ``test_corners`` AdcGapRemeasured, AdcGapReleasedFlagged
     - Segment measured again once, then released or released flagged
   * - Bus time-out
     - ``test_corners`` BusTimeout
     - Bus fault in ``STATUS`` and ``IRQ_STATUS``, end status 5 for this
       and later jobs, cleared by reset
   * - SLVERR and DECERR on writes, SLVERR on reference reads
     - ``test_corners`` AxiWriteSlverr, AxiWriteDecerr,
       AxiReferenceReadSlverr
     - Only the issuing job ends (status 4), ``SWEEP_ABORT``,
       ``SWEEP_FAIL_ADDR``, interrupt, next job clean
   * - Trace ring held full mid-sweep
     - ``test_corners`` TraceRingFullSingleTone, TraceRingFullComb
     - Sweep stalls, raw points unchanged after the ring is freed
   * - Dip on a comb sub-band boundary
     - ``test_corners`` CombBoundaryDip, and the dip detector's own
       comb_split_offsets
     - One dip, stitched by the lower sub-band (fails until the stitch pass
       is built). In the unit test, one dip at every offset from -4 to +4
       steps around the 32-point split of every inner boundary, each
       reported once and within 0.1 step of the float model
   * - Dip just below the split of a 64-point comb sub-band
     - ``test_comb_split`` DipsBeforeSplit, and the dip detector's own
       comb_split_short_sub_bands
     - A comb of 64 points over every slot, on a feedline without noise,
       with one resonance per sub-band spread from step 26.3 to 33.3. Windows
       of the own data from step 29 on are decided by stitch points. One
       DIP record per sub-band, each within 0.1 step of the float model. In
       the unit test, one dip from step 24 to 34 of every inner sub-band
       with ``h`` of 2, 3 and 7, each reported once, bit for bit against
       the integer model
   * - Readout job while the pulse side is not built
     - ``test_corners`` PulseJobRefused
     - Descriptor error on the readout ring, ``PULSE_RUN``, interrupt,
       feedback and trigger outputs low
   * - Host abort and watchdog
     - ``test_corners`` HostAbort, Watchdog
     - End status, error cause, next job clean
   * - Host abort with a segment record held back
     - ``test_corners`` HaltWithSegmentRecordWaiting
     - A report ring of 16 words that the host leaves full holds a segment
       record at the sequencer for 200 cycles, then the host aborts. Abort
       status, no segment record after the error record, the sequencer
       checker's idle rule after the halt, next job clean
   * - Clipped segment retried three times
     - ``test_corners`` ClippedSegmentJoinsNeighbours
     - Three retries, normalized points within the target
   * - DAC clip in the settle cycles only
     - ``test_review`` DacClipInSettle
     - Two in-phase comb tones just above full scale with a long settle.
       The flag window runs over the step's own beats, from the tone latency
       after its first settle cycle to its last integrated beat, so the
       first settle cycles, which still show the tones before the step, are
       not counted. Every attempt whose flag window clipped, settle
       included, is measured again one level lower, segment words
       (retries, attenuation, verdict) and the ``dac_clip`` and ``retried``
       flags of every released point agree, and at least one attempt
       clipped in its settle only
   * - A segment released clean after clipped attempts, with the clip flag
       over each step's own beats
     - ``test_clip_window`` CombClipsToAttenuation3,
       SingleToneClipsAtAttenuation0
     - Comb tones at full amplitude (four slots on the large build, three
       on the small one) and one tone at full amplitude. Each attempt's own
       beats must clip the DAC below the release level (3 for the comb, 1
       for the tone) and never at it, else the item fails as not reached.
       Every segment is played at attenuation 0 up to that level and
       released clean there: SEGMENT words with as many clip retries,
       verdict 0 and clipped seen, and every point retried, with none of
       ``adc_over``, ``dac_clip``, ``gap``, ``unlock`` or ``flagged``
   * - The same, against the sweep model
     - ``test_clip_recovery`` CombCleanAtLowestLevel,
       SingleToneCleanAfterOneRetry
     - A comb whose tone sum can saturate the DAC at attenuations 0 to 2
       and never at 3 (four slots at full amplitude on the large build,
       all eight at half amplitude on the small one), and one tone at full
       amplitude, which can saturate it at attenuation 0 only. Every
       segment is released clean at the first level that the DAC sum keeps
       within range, after as many retries, with every point retried and
       without ``dac_clip``, ``adc_over`` or ``flagged``. Segment words, raw
       points and the error record against the sweep model. A step at that
       level must have clipped only in the tone latency before its first
       DAC beat, else the item fails as not reached
   * - A clean segment after a clipped one
     - ``test_clip_recovery`` CleanSegmentAfterClipped
     - A single tone 0.6 dB above full scale that sweeps through zero
       frequency in segment 1, so its phase turns slowly and it saturates
       the DAC only near an axis. Segment 0 is released at attenuation 1
       after one retry, and segment 1 clean at attenuation 0 with no point
       flag, its verdicts from the DAC stream and the records against the
       sweep model. Segment 1's first step must have clipped only in the
       tone latency before its first DAC beat, else the item fails as not
       reached
   * - Tone staging and commit
     - ``test_review`` ToneStagingAtomic
     - Staged fields stay inactive until ``TONE_COMMIT``, all four fields and
       ``TONE_PENDING`` switch in the same cycle, a later partial staging
       write and a commit of unbuilt slots change nothing active
   * - Comb descriptors refused
     - ``test_review`` CombDescriptorRefused
     - Comb spacing, ``P`` below 64 and a dwell of 24: error and done records
       only (status 3, descriptor cause), no trace record, silent DAC port,
       ``SWEEP_RUN``, ``SWEEP_ABORT``, interrupt
   * - Track job: hold, retune, retune on a dip in the first 32 points of
       a window, a slot outside the job
     - ``test_track`` HoldAndRetune
     - TRACK records bit for bit, active entries (frequency, amplitude,
       corrected angle, threshold) read back, the other slot untouched,
       records before error and done, windows on the DAC port
   * - Track job: dip found only by the wide re-search, drift beyond the
       capture range, no dip at all
     - ``test_track`` LostAndWide
     - Windows of ``P`` then ``2P`` points, retune from the wide window,
       two final losses, TRACK records and entries
   * - LO unlock during tracking, once and twice
     - ``test_track`` UnlockDuringTrack
     - One slot re-measured after relock and retuned, the other lost after
       its re-measure also held an unlocked point
   * - Host abort during a wide re-search
     - ``test_track`` AbortDuringWideWindow
     - End status 1 with the abort cause, no TRACK record, every entry
       unchanged and nothing pending
   * - Maximum dwell and repeats at full scale (long)
     - ``test_targets`` MaximumDwellFullScale
     - Raw points exactly, so no accumulator overflow
   * - Random jobs with backpressure and random initial state
     - ``test_random`` RandomSeedA, RandomSeedB on two fixed seeds
     - Single tones, combs and refused combs against the model
   * - Search with a design list, every resonance found
     - ``test_assign`` AssignAllFound
     - Raw points, DIP records against the float model, ASSIGN records and
       tone table commits (frequency, kept amplitude and threshold, corrected
       angle) read back over APB, all against the assignment model fed with
       the reported candidates. The tone tracker follows every window on
       the DAC port, and the tracking tests check their decisions the same
       way, pass by pass, against the tracking model
   * - Extra resonance, merged pair, spacing violation
     - ``test_assign`` AssignExtraResonance, AssignMergedPair,
       AssignSpacingViolation
     - As above, with the extra, merged and spacing outcomes and the slots
       left unassigned
   * - Search without a design list, more resonances than slots and fewer
       than expected
     - ``test_assign`` AssignExpectedCount
     - Counted, no-slot and missing records, commits of the two slots
   * - Resonance missed by the first pass (a segment measured while
       unlocked) and found by its re-search window
     - ``test_assign`` AssignResearchFinds
     - The window on the DAC port, its points exactly at four times the
       integration, its segment records, the re-search DIP records against
       the float model, and the researched and from-research outcome
   * - Absent resonance
     - ``test_assign`` AssignAbsentFlagged
     - Window measured, the re-search candidate outside the tolerance
       dropped, the design index missing and researched, its slot left
       unchanged
   * - Re-search windows of a downward step and of a sweep across
       2\ :sup:`31`
     - ``test_research_direction`` DownwardStep, UpwardAcross2To31,
       UpwardStep, and the bin assigner's own research_downward,
       research_across_half_turn, window_downward_edges,
       window_upward_edges, window_half_turn_step and window_zero_step
     - A design-list search of 128 points on four slots with design words
       20.3, 20.55, 45.4, 70.2 and 110.4 steps along the sweep, no
       resonance at 70.2, and two ADC beats of each of steps 104 to 117
       dropped in the job's own sweep, so that the resonance at 110.4 is
       found only by its window. It steps down below 2\ :sup:`31`, steps up
       across it (the words from step 31 on are negative), and steps up
       below it.
       Windows, trace, DIP and ASSIGN records and commits against the
       models, the windows starting at grid points 64 and 38 as
       *Interface specification*, section *Window re-search*, gives, the
       hidden design index matched from its re-search and the absent one
       missing and researched. In the unit test, a downward sweep and an
       upward sweep across 2\ :sup:`31` whose resonance at step 110 only a
       window finds, and missing design words at the rule's edges: half a
       step and one word less, beyond the last point, behind the start,
       distances of -2\ :sup:`31` and 2\ :sup:`31` - 1, a step word of
       2\ :sup:`31` and a step of 0. Windows and the planner's nearest
       grid index against the model and the rule
   * - Track drift below the retune threshold, and a retune
     - ``test_tracking`` TrackHold, TrackRetune
     - Windows centred on each slot's entry one slot at a time, raw window
       points, TRACK records, and the retuned entry with its corrected angle
       read back over APB
   * - LO unlock during a track window
     - ``test_tracking`` TrackLoUnlock
     - The same window measured again after relock, the decision taken
       from it, the unlock re-measure bit
   * - Track job queued behind a search, host commit of the tracked slot
       during the job
     - ``test_tracking`` TrackBehindSearch
     - Both jobs against their models, the window centred on the entry
       taken at the job's start, and the retune replacing the host's entry
   * - Drift one word below, equal to and one word above
       ``RETUNE_THRESHOLD``
     - ``test_track_limits`` TrackThresholdBoundary
     - Three jobs on a start candidate: hold, retune, retune, with the
       TRACK records, the drift, the committed entry and the window points
       against the models
   * - Drift equal to ``CAPTURE_RANGE`` and one word beyond it
     - ``test_track_limits`` TrackCaptureBoundary
     - Retune at the range. One word beyond, lost after exactly one wide
       window of ``2P`` points, whose candidate lies further out
   * - Candidate-drop rule, 64 candidates and 65
     - ``test_track_limits`` TrackCandidatesAtLimit, TrackCandidatesPastLimit
     - Two slots of 148 points with dips 4 steps apart. The keep rule acts
       only in a search, so at 64 and at 65 candidates every candidate gets
       its DIP record, the error record counts no dropped candidate, and the
       hold and the retune stand
   * - Host abort and watchdog while TRACK records wait for ring space
     - ``test_track_limits`` TrackAbortInRecords, TrackWatchdogInRecords
     - A report ring that holds the first two TRACK records of four. The
       records already written, their commits, no further record or commit,
       the abort or watchdog end records, and a normal job after it
   * - Tracking retune beside a readout job on other slots
     - ``test_track_limits`` TrackRetuneBesideReadout
     - The retune's own commit lands during the shots. Every DAC beat and
       shot record of the three readout slots as the model, the TRACK record
       and entry as the tracking model, the idle slot's entry active with
       no pending time, and the sweep sequencer checker's quiet-start rule
   * - Readout job on every slot beside a track job that retunes one of
       them
     - ``test_track_limits`` TrackBesidePulsesEverySlot
     - Every DAC beat as the model, the tracked slot's plays at the old
       entry up to its last window and at the retuned entry from the first
       play after its TRACK record, exactly one change, shot records,
       feedback and both jobs' records
   * - Readout job on every slot with discrimination
     - ``test_pulse`` ReadoutAllSlots
     - 12 shots with random qubit states on every slot. DAC beats, feedback
       in every cycle, shot records with integrals, end records, and the
       model's states against the drawn states
   * - Feedback latency
     - ``test_pulse`` FeedbackLatency
     - The window is located from the integrals (random weights), and
       ``fb_valid`` is counted from its last ADC beat. Target in *Targets*
   * - Mid-circuit measurement with a branch and ``trigger_out``
     - ``test_pulse`` SequenceBranch
     - A loop of 8 measurements of two slots, each followed by a branch on
       one slot's state to a conditional play and trigger. Both ways taken
   * - Trigger waits
     - ``test_pulse`` TriggerWaits
     - An edge inside a timed wait is forgotten, an edge in a trigger
       wait's first cycle counts, and a free trigger wait adds the
       ring-down, seen on the DAC port cycle by cycle
   * - Illegal instruction
     - ``test_pulse`` IllegalInstruction
     - Status 7 and the illegal cause, nothing played after it,
       ``PULSE_RUN`` and ``PULSE_ABORT``
   * - Refused acquisition
     - ``test_pulse`` AcquisitionOverlap
     - Overlap cause and status 7, no result and no shot record of the
       acquisition cut by the halt, silent DAC port, no checker error
   * - Host abort during an acquisition
     - ``test_pulse`` AbortMidAcquisition
     - Status 1 and the abort cause, records and feedback of the ended
       shots only, done record counting them, no checker error
   * - Play without an acquisition
     - ``test_pulse`` PlayWithoutAcquisition
     - A 600-cycle play with a commit during it: ``TONE_PENDING`` set, the
       entry active when the play ends, the next play with the new entry
   * - Host commit while another slot plays
     - ``test_pulse`` CommitWhilePlaying
     - The idle slot's entry is active at once and the playing slot's at
       its pulse boundary, and the playing tone is unchanged
   * - Commits at every phase of a shot
     - ``test_pulse`` CommitEveryPhase
     - Pulses of 16 cycles and a period of 48, so that each shot holds a
       play, an acquisition and a quiet gap. One commit per shot at each of
       the 48 cycles of the period. Plays, records and feedback follow the
       entry that each shot started with
   * - Discrimination after a retune with the angle rule
     - ``test_pulse`` RetuneAngleRule
     - 500 ns of cable delay and a 500 kHz drift. The host commits the new
       frequency with the angle from the rule and ``DELAY``, and the states
       stay right
   * - Host commit of a new threshold and angle during an acquisition
     - ``test_pulse`` HostCommitMidAcquisition
     - A readout job of 5 shots of 48 beats every 160 cycles on one slot,
       with the qubit in state 0. The new entry turns the angle by 1/64
       turn and puts the threshold half the state separation below state
       0, so state 0 reads 0 with the old entry and 1 with the new one
       (checked on the model's integral of every shot, with either the
       other threshold or the whole other entry). The commit's access
       cycle must lie inside the third shot's window, else the item fails.
       ``TONE_PENDING`` shows the slot pending during that acquisition, the
       shot in flight reads 0 and every later shot 1, and the records
       equal the model's. Because the entry cannot change while the slot
       is busy, a threshold read at the comparison instead of captured at
       the issue gives the same states, and the item does not tell the two
       apart
   * - Discrimination across a retune's own commit
     - ``test_track_limits`` TrackRetuneShotStates
     - A readout job of 8 shots with integrals on the slot that a track job
       retunes by 14 steps, with 400 ns of cable delay, so the angle turns
       by nearly half a turn and the old angle would give the wrong state in
       every shot after the commit (checked on the model's integrals). The
       commit cycle is taken from the TRACK record's last write response.
       Shots issued up to it play and discriminate with the old entry, and
       shots issued 8 or more cycles after it with the retuned entry and
       the rule's angle. States and integrals of every shot record, and
       after the commit the states equal the drawn qubit states. The DAC
       port leaves the low bits of the tracked slot's phase open, so an
       integral is matched against every phase that explains its play
   * - A retune's own commit inside an acquisition
     - ``test_track_limits`` TrackRetuneMidAcquisition
     - The same scenario with 6 shots of 96 beats every 980 cycles, so that
       the commit and the 8 cycles after the TRACK record's last write
       response lie inside one window of the tracked slot (the sweep runs
       in the shot gaps, so the period moves the commit too). The item fails when they do
       not. The shot in flight plays, mixes and discriminates with the old
       entry and its angle, its state follows the old angle on the model's
       integral, ``TONE_PENDING`` shows the slot pending at every poll
       inside the rest of its acquisition and clear after it, and every
       later shot has the retuned entry and the drawn qubit state
   * - Full readout ring
     - ``test_pulse`` ReadoutRingFull
     - Shot records dropped and counted in ``SHOT_DROPS``, feedback timing
       unchanged, end records after the host frees the ring
   * - Reset in mid-shot
     - ``test_pulse`` ResetMidShot
     - APB access in the first cycle after reset, feedback cleared, no
       further output of the cut job, memories kept for the next job
   * - Refused pulse descriptors
     - ``test_pulse`` PulseDescriptorRefused
     - Lengths 0 and 1,025, no shots, a period of 0, no slot in the build
       and a sequence without a slot: error and done records only
       (status 3), then a good job
   * - Watchdog in a trigger wait
     - ``test_pulse`` WatchdogInTriggerWait
     - A free trigger wait that never ends: status 2 and the watchdog
       cause, nothing played
   * - Memory loads during a pulse job
     - ``test_pulse`` MemoryLoadDuringJob
     - ``pslverr`` and ``MEM_ADDR`` unchanged for the envelope, weight and
       program memories, and the job's later play unchanged
   * - Random programs
     - ``test_pulse`` RandomProgramsA, RandomProgramsB
     - Five programs each of random blocks (measurements, plays,
       acquisitions with and without records, triggers, waits, forward
       branches and nested loops) with random slot fields, rows, start
       address and ring-down, every port event against the model, and the
       same push-to-start delay for every ring-down
   * - Tracking beside a sequence or a readout job
     - ``test_pulse`` TrackBesideSequence, TrackBesideReadout
     - No sweep tone outside the model's quiet time, sweep tones inside the
       free waits or shot gaps, readout integrals as the model, both jobs
       end normally
   * - Pulse job starting in a sweep step's first cycle
     - ``test_sequence`` PulseStartAtStep
     - Sequence jobs pushed so that they start in cycle 0 of the fifth step
       of a search and one cycle either side, the step found from the first
       sweep beat on the DAC port. The start lands where aimed, no sweep
       tone during the job, the search ends normally with every point, and
       the sweep checker's ``a_quiet_start`` sees no step start outside
       quiet time
   * - Long play with an earlier acquisition, beside tracking
     - ``test_pulse`` LongPlayBesideTracking
     - A 600-cycle play whose acquisition ends 440 cycles after the issue.
       Sweep tones stay muted until the play ends, a commit waits for the
       same boundary, and the next play takes the new entry
   * - Full-scale weighted window of 1,024 cycles
     - ``test_pulse_limits`` FullScaleWindow
     - Two windows of 1,024 beats on two slots with weights of -32,768 and
       32,767 and ADC lanes on the rails, first pushing both lane sums
       negative, then positive. Each slot runs at a quarter (half in the
       small build) of the sample rate, so every lane keeps one phasor on an
       axis and the I and Q integrals reach 2\ :sup:`47` together, the
       complex integral within 0.01% of the bound of *Readout engine*.
       Rotated values in the shot records and ``fb_mask`` exactly as the
       model
   * - Windows without a valid ADC beat and with gaps
     - ``test_pulse_limits`` EmptyAndGappedWindows
     - Seven windows on two slots: a window with ``adc_valid`` low
       throughout integrates to zero on both slots after windows with
       non-zero integrals, gaps at the first and last beat, in the middle
       and on every beat but the last, then one slot alone with no valid
       beat. Shot records and feedback as the model
   * - Shot records dropped in the engine, on a slow bus
     - ``test_pulse_limits`` SlowBusDrops
     - AXI write address and data held not ready for the first 24 of 48
       shots with records of every slot. Every written record's auxiliary
       field counts the shots dropped since the record before it,
       ``SHOT_DROPS`` counts every record not written, records and feedback
       as the model
   * - Shot records dropped on a full ring
     - ``test_pulse_limits`` RingFullFastBus
     - A ring with room for three records that the host leaves full.
       ``SHOT_DROPS`` from the ring model, auxiliary fields zero
   * - Full ring behind a slow bus
     - ``test_pulse_limits`` RingFullSlowBus
     - Room for two records and a stall, so the record that carries the
       engine's drop count is itself dropped by the ring. Two records
       written, ``SHOT_DROPS`` counts the other 22
   * - Random pulse traffic beside sweep jobs
     - ``test_pulse_limits`` RandomTrafficA, RandomTrafficIllegal,
       RandomTrafficReset
     - On fixed seeds a random readout job and two random programs on one
       slot pair, with a track and a search job on another slot queued
       between them so that each runs beside a pulse job, and 30% random
       backpressure on every AXI channel. One seed ends its last program on
       an illegal instruction, one resets the block in the middle of a
       program and runs a readout and a track job afterwards. Every DAC beat,
       ``fb_mask``, ``trigger_out``, shot and end record of the pulse jobs
       as the model. The sweep jobs are checked for their normal end only
   * - Host commit in the cycle of a retune's commit
     - ``test_pulse_limits`` CommitMeetsRetune
     - A track job retunes one slot. A first run polls the active entry to
       find the retune, three more from reset with the same stimulus commit
       from the host one cycle apart around it and read the active entry in
       the next cycle, which pins the retune's commit cycle. The host's
       entry wins in that cycle and later, the retune's when the host
       commits a cycle earlier, and the TRACK record reports the retune in
       every run
   * - Dip accuracy and detection (long)
     - ``test_targets`` DipTargetsSweep1 to DipTargetsSweep12
     - 12 sweeps of 512 points with 4 seeded resonators each, one sweep per
       item
   * - Normalization over 60 dB (long)
     - ``test_targets`` NormalizationTarget
     - A 20 dB notch at feedline levels of 0, -20 and -40 dB

Job ends and ring limits
------------------------

``test_job_end`` and ``test_end_limits`` drive every end path of a job on
both sides and check the rings as a host reads them. A port monitor logs
every AXI write burst with its data and the cycles of its address and
response, so a record that reaches memory after its job's done record is
seen even where the host would never read it. The memory model holds back
write responses to keep records on the bus, and answers chosen words once
with SLVERR or DECERR. A hang is decided by a cycle limit in the test, never
by the wall clock. Every job's records must lie together in push order and
end with its error and done records, and the ring walk checks the sequence
numbers across all jobs of a run.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Feature or corner
     - Test
     - Checks
   * - Every end path of a search
     - ``test_job_end`` SweepEndPaths
     - Normal end, descriptor error, host abort, abort with a queue flush
       (the flushed job leaves nothing), watchdog, SLVERR and DECERR on the
       report ring's next word, then a normal job: end records, ``RUN``,
       ``ABORT``, ``FAIL_ADDR``, ring order and sequence numbers, no record
       and no trace record written after its job's done record
   * - Every end path of a pulse job
     - ``test_job_end`` PulseEndPaths
     - Normal end, descriptor error, host abort, program error, watchdog in
       a trigger wait, SLVERR and DECERR on the second shot record, then a
       normal job, with every DAC beat and shot record as the pulse model
   * - Watchdog with records on the bus
     - ``test_job_end`` SweepWatchdogOnBus, PulseWatchdogOnBus
     - Write responses held from late in the job. Released between ``W``
       and ``2 W``: status 2 with end records, and only the records
       answered before the hold land. Held past ``2 W``: the job ends there
       without end records, and nothing of it lands once the bus answers.
       The next job's records follow with the next sequence numbers
   * - Ring minimum size, rings not set up
     - ``test_job_end`` RingMinimumSize
     - ``MIN_SIZE`` of each ring, ``SIZE`` writes below it refused (also
       through byte strobes), jobs of both sides with rings of size 0
       (status 6, no record), a search with only the report ring (end
       records only, cause bit 46, no tone), and a search through trace and
       report rings of exactly their minimum size
   * - Jobs waiting on a ring, watchdog off
     - ``test_job_end`` RingWaitAborted, BusHangAborted,
       ReadoutRingWaitAborted
     - A report ring that the host leaves full: a job stalled on its own
       record survives one abort and ends on the second, a job whose error
       record waits ends on an abort with a flush. Write responses that
       never come, with ``BUS_TIMEOUT`` 0: two aborts end the job and none
       of its held records lands. A readout job whose end records wait for
       a full readout ring ends on an abort, with ``SHOT_DROPS`` counting
       the shots the ring dropped
   * - Abort of a job halted by its own cause
     - ``test_job_end`` AbortAfterCause
     - Write responses held with ``BUS_TIMEOUT`` 0, so that the halted job
       waits for its rings before its first end record: a search halted by
       its watchdog, a refused search behind the held writes of the one
       before, a divided search whose first reference read gets SLVERR, and
       a sequence job stopped by an illegal instruction with its shot record
       on the bus. A host abort ends each within 8 cycles (seen 4, at the
       ``irq`` pin), without end records and with the cause's status in
       ``RUN`` and ``ABORT``, and none of the held records lands. A normal
       job of each side follows. Then a bus fault (``BUS_TIMEOUT`` 1,500)
       ends a sequence job that waits after its program error, with status
       7 and no record
   * - Host abort at a segment's end, in the verdict handshake
     - ``test_halt_verdict`` SearchHaltAtVerdict, TrackHaltAtVerdict
     - A single-tone search of 40 points (settle 52, dwell 16) and a track
       job of 19 points on three slots, each first run to its end. The job
       is run again and aborted once in each cycle from 10 before to 19
       after the dump of the last step of its first two segments, 60 runs
       per item, so that one abort meets the verdict request in its halt
       cycle. Every run ends with status 1, the abort cause and
       ``SWEEP_ABORT``, the sweep sequencer checker watches the verdict
       handshake throughout, and a job run to its end follows
   * - Program waits that end at address 255
     - ``test_checker_cases`` WaitCyclesAtLastAddress,
       WaitResultAtLastAddress, WaitTriggerAtLastAddress
     - A counted wait of 7 cycles, a wait for the result of an acquisition
       at 254, and a trigger wait whose edge comes, each at address 255.
       The program counter runs off the end: status 7 with the overrun
       cause alone, triggers and plays as the sequencer model, nothing of
       address 0 (a trigger kept there as a sentinel), the abnormal-end
       interrupt, ``PULSE_RUN`` and ``PULSE_ABORT``. The wait's last fetch
       is followed by the program error instead of a run, and the sequencer
       checker must allow it. A checker fault there shows under Verilator
       only, because the simulator masks it with the job's halt. The items
       pass under both
   * - Reference reads in flight at a halt
     - ``test_checker_cases`` ReferenceAbortInFlight,
       ReferenceTimeoutInFlight
     - A divided search of 64 points whose memory answers each read burst
       20 or 300 cycles after its address, so that two bursts of 16 beats
       fill the prefetch space before any data returns, and the halt's
       cause must come before the first beat, else the item fails as not
       reached. A host abort then ends the job with status 1 and its error
       and done records alone (abort cause only, no trace record), with
       the ring order and no late write checked, and the next divided
       search divides every point by its own entry. A bus timeout of 10 or
       100 cycles ends it with status 5, the interrupt within the timeout
       and 8 cycles of the first read address, the bus fault in ``STATUS``
       and ``IRQ_STATUS``, no record, ``SWEEP_RUN`` and ``SWEEP_ABORT``, and
       all 32 beats still return. After a reset a divided search runs
       normally
   * - Shot records dropped in the engine
     - ``test_job_end`` ShotDropsAtJobEnd, ShotDropsPastSaturation
     - Writes stalled until after the last of 40 shots, so no later record
       carries the engine's count, and stalled for 282 shots of a 36-cycle
       period, so the next record's auxiliary field saturates at 255.
       ``SHOT_DROPS`` counts every record not written
   * - Memory loads during plays
     - ``test_job_end`` MemoryLoadDuringPlays
     - Envelope loads in the cycles right after the push, then envelope,
       weight and program loads back to back in both cycle parities until
       the job ends: ``pslverr`` and ``MEM_ADDR`` unchanged for every load
       during the job, every DAC beat and shot record as the pulse model
   * - Halt with a TRACK record on the bus
     - ``test_end_limits`` TrackAbortRetuneOnBus, TrackAbortLastOnBus,
       TrackWatchdogRetuneOnBus
     - The response to the first or the last TRACK record (both retunes)
       is held while a host abort or the watchdog halts the job. That
       record never lands and its retune is not made, every record in
       memory agrees with the active entry, and the end records follow
   * - Retune threshold above the capture range, both limits zero
     - ``test_end_limits`` TrackThresholdAboveRange, TrackLimitsAtZero
     - Start candidates at exact drifts: a hold at ``|d| = CR < RT`` and at
       ``RT = CR + 1``, a final loss one word beyond ``CR``, and a final
       loss at ``RT = CR = 0``
   * - Match tolerance and the re-search drop rule
     - ``test_end_limits`` AssignToleranceBoundary
     - A design frequency 32 steps above an ordinary candidate, beyond the
       tolerance, gets a re-search window that reports the resonance as a
       start candidate with an exact frequency word. One word inside and
       exactly at ``TOLERANCE`` it joins the list and is assigned, one word
       beyond it is dropped and the design index stays missing. The first
       candidate is extra in every case
   * - Host load in the cycle before a pulse job's dispatch decision
     - ``test_load_dispatch`` EnvelopeLoadBeforeDispatch,
       EnvelopeLoadBeforeReadout, WeightLoadBeforeReadout
     - A pulse job pushed to an idle side is dispatched in the cycle after
       its ``PUSH``, so here it waits behind a refused search, which waits
       for a search of silent tones on a feedline without noise, and the
       dispatch falls in the same cycle in every run from reset. A probe
       run loads a scratch row back to back until a load is refused. Three
       runs from reset each load the job's first row once, one cycle apart:
       the first refused load marks the dispatch cycle, the job starts
       (from its first DAC beat) in the cycle after it, and the load one
       cycle before it is accepted and lands. The first envelope row on
       the DAC port (a sequence job and a readout job) or the first weight
       row in the shot records' integrals are as the pulse model, which
       takes every accepted load. The large sequence-job case and the small
       readout-job case also pass on the design before the memory loader
       held a waiting word, so the load of this cycle does not meet a row
       read at the top, and that meeting is not reached here
   * - Halt of a search in its tone table commits, with a track job queued
     - ``test_halt_commit`` HaltInCommits
     - A comb over every slot with one resonance per sub-band and no design
       list commits every slot. A probe run reads the lowest slot's active
       entry every two cycles until its commit shows. The cycles from the
       assigner's commit to the active entry are not given, so runs from
       reset abort the search up to 16 cycles before that read and find by
       bisection the earliest abort that keeps the commits, which halts the
       assigner in the first cycles of its sequence. One more run aborts
       three cycles later. An abort leaves either every commit or, before
       the sequence, no commit, and a part is a failure. The ASSIGN records
       in memory are a prefix of the model's, the search ends with status 1
       and the abort cause, after a kept sequence the ``irq`` of its done
       and the track job's first window beat come after the last commit
       shows, and the track job's windows and TRACK records follow the
       tracking model on the entries left by the search. After the last run
       a readout job of
       eight shots plays the lowest slot, which the track job also ran, and
       a second one the next slot, which only the comb ran. Each slot's
       phase is found from its first play, every later beat and every shot
       record is as the pulse model, and the shot records' integrals are
       matched against every phase that the port leaves open
   * - Candidates beyond the list's 64 places in a search
     - ``test_end_limits`` AssignCandidatesDropped
     - 66 resonances 4 steps apart in a search of 288 points without a
       design list: all 66 of the float model reported, the error record
       counting the 2 that the keep rule drops with the overflow cause, and
       the ASSIGN records of the 64 kept (two assigned, the rest with no
       slot) as the model

Targets
-------

Every cocotb test at the top runs as its own pytest item on each build, so
the suite spreads over the workers. ``test_targets`` is marked ``long``,
is handed out first and can be left out with ``-m "not long"``. Every other
top test keeps to about a minute of simulation. The target tests print one
line per target, starting with ``TARGET`` and the test's name. A miss fails
the test.

The 12 dip sweeps run as 12 items per build, so that no run comes near the
runner's time limit (section *CI time*). Each sweep must meet the figures on
its own 4 resonators. Sweeps that all meet a share also meet it together,
so the split never relaxes the target. It is stricter for dip accuracy,
where one inaccurate dip fails a sweep but the 48 dips of a build allow
two.

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
   * - Dip accuracy
     - Within 0.1 step of the floating-point model on at least 95% of cases
   * - Detection
     - At least 98% found, at most 1% false
   * - Normalization
     - At most 0.05 dB and 0.2 degrees against double precision over 60 dB
   * - Feedback latency
     - ``fb_valid`` at most 24 cycles after the last ADC beat of the window

Circle fit
----------

A fit job is a track job with the fit bit set. Its FIT records are checked
against the double-precision fit of ``dv/model/circle_fit.py``, written from
*Interface specification*, section *Circle fit*, applied to the point words
of the very window the record names. At the top the windows' words come
from the trace ring, which a fit job in these tests fills with normalized
points (with division off these are the delay-removed points ``z1``). The
seeded resonators of the feedline model give the second comparison, and an
independent least-squares fit of the full notch model (SciPy's
``least_squares``, no circle fit inside) is printed beside it. The
feedline model conjugates the response for the lower sideband and places
the resonator at ``2^16 Lo - F``, so a design that only mirrors the
frequency fails.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Feature or corner
     - Test
     - Checks
   * - A search, then a fit job on its assigned slots
     - ``test_fit`` FitAfterSearch
     - TRACK records as without the fit bit, then one FIT record per
       masked slot in ascending order, then the error and done records,
       every FIT record against the model
   * - Both sidebands, a downward step
     - ``test_fit`` FitSidebands, FitDownwardStep
     - Positive ``Ql``, the same ``f0`` and quality factors within the
       seeded targets, records against the model
   * - Unlock re-measure, wide re-search and its re-measure
     - ``test_fit`` FitUnlockRemeasure, FitWideResearch, FitWideRemeasure
     - The FIT record names window kind 1, 2 or 3 and describes that
       window
   * - Flagged points, a window with no resonance
     - ``test_fit`` FitFlaggedAndFlat
     - ``flagged points`` after an unlock in the wide window and its
       re-measure, ``no crossing`` with the circle's fields only
   * - A masked slot above ``NUM_SLOTS``
     - ``test_fit`` FitMaskBeyondSlots
     - Slot 15 gives a FIT record in the large build only
   * - Host abort in mid-fit
     - ``test_fit`` FitHaltMidFit
     - Status 1, no FIT record after the halt, the next job normal
   * - The fit job's extra time
     - ``test_fit`` FitExtraTime
     - Same track job with and without the fit bit, difference of the
       ``done`` times within ``4 N + 512 + T_FIT``
   * - ``P`` of 31 refused, 32 runs
     - ``test_fit_limits`` FitPointsLimit
     - Descriptor error with end records only, and a normal fit job
   * - ``LO_FREQ`` changed between queued fit jobs
     - ``test_fit_limits`` LoFreqBetweenQueuedJobs
     - Each job's ``Ql`` follows its own shadowed ``f_RF(f0)``, a zero
       ``LO_FREQ`` gives ``no LO frequency`` with zero quality factors
   * - ``FIT_RESIDUAL_LIMIT``
     - ``test_fit_limits`` ResidualLimit
     - A limit of 0 flags every slot, the reset value flags no clean window
   * - Reset in mid-fit, access in the first cycle after
     - ``test_fit_limits`` ResetMidFit
     - Reset values read with no wait state, no write after the reset, a
       following fit job normal
   * - New registers, shadow at dispatch
     - ``test_apb``, ``tests/regs`` regs_setup
     - Reset values, masks, strobes, and writes from three cycles before
       to three after the dispatch
   * - The delay-removed point's own bound
     - ``tests/normalizer`` test_delay_bound z1_bound and fit_word
     - Within 0.005 dB and 0.02 degrees of the double-precision rotation,
       and ``fit_word`` in both trace modes

The FIT statuses that no item above gives are made at the top by
``test_fit_cover``, one fit job per item on both builds, checked as in
``test_fit``. FitOvercoupledAndDoubleDip fits a resonator with
``Ql / |Qc|`` of 1.3 in slot 0, so ``1 - d cos(phi)`` is negative
(``Qi not positive``), and two resonances 12 steps apart in slot 1, whose
two loops cross every level twice (``ambiguous crossing`` and
``residual high``). FitNoLoZeroLimit fits a clean resonator with
``LO_FREQ`` and ``FIT_RESIDUAL_LIMIT`` both zero, and FitDegenerate a
feedline with no resonator, so the slot is lost and its wide re-search
holds no circle (``degenerate``). Each item also checks that its scene gave
the outcome, window kind and status bits it was built for.

``test_fit_random`` runs constrained-random fit traffic at the top, one
item per seed and build, seeds 3 and 8 in the per-landing set and 14, 21,
29, 37 and 43 in the full regression. Each item draws AXI back-pressure,
ring sizes, feedline gain and cable delay, and then a run of track jobs
with and without the fit bit on random masks (some above ``NUM_SLOTS``),
``P`` of 32 to 128, steps of either sign, both sidebands, zero or wrong
``LO_FREQ``, random ``FIT_RESIDUAL_LIMIT``, ``RETUNE_THRESHOLD`` and
``CAPTURE_RANGE``, resonances that hold, retune, sit at the window's edge,
lie only in the wide window, far away, not at all or twice. It adds LO
unlocks (some again in the re-measure), host aborts anchored on the push, a
window's last step, the first TRACK write or the first FIT write, writes to
every shadowed register during a job, and a second fit job pushed behind a
running one. A job that ends normally is checked as in ``test_fit``. Of a
halted job, the landed TRACK and FIT records must be an ascending prefix of
the normal ones and match the models, commits follow landed retunes only,
and no report or trace write is answered after the job's done record. The
item's last job is a fit job that ends normally. Resonances are kept away
from window positions where the floating-point dip model and the detector
can decide differently (``judged_exactly`` in ``dv/env/fit_random.py``),
because the model has no start window and reads a dip's history from the
first point.

The fitter has a testbench of its own (``tests/circle_fit``), because its
numerics need far more windows than the top can run. It drives
``lr_circle_fit`` through its ports with 16 and 8 slots: points at least 32
cycles apart, one slot's window at a time, and results read through the
tracker's read port. Its items are seeded windows over ``Ql`` 5,000 to
50,000, ``d`` 0.2 to 0.9 and ``|phi|`` up to 0.5 rad in both sidebands and
step directions (seeded_windows), every status (statuses), a window of
1,024 points (wide_window), full-scale and near-zero data (extreme_scale),
back-to-back windows of ``P`` 32 at the least spacing (back_to_back), a
later window replacing a slot's result (replacement), halts in mid-window
and mid-fit (halt_and_restart), ``idle`` and jobs without the fit bit
(idle_and_other_jobs) and the end of each fit against ``4 N + 512``
(fit_latency). The window store has a unit test as well
(``tests/fit_store``), which plays the datapath's side of the handshake and
checks every pass entry against a model of the store's conversion.

The six rows of the circle fitter in the mutant table (m031 to m036) were
drawn by ``scripts/mutants/draw.py`` over ``rtl/fit``. Row m035 (a first
guess of the square root that is half its value) survived the items statuses, seeded_windows and target_model of
the fitter's testbench. By our estimate three Newton steps still bring the
residual within 3 x 10\ :sup:`-4` of itself, inside the testbench's own
bound. It got a new item, residual_precision, which holds the residual of
noisy windows to 10\ :sup:`-4` of itself (the unchanged design shows at
most 1.8 x 10\ :sup:`-5`) and kills it.

The fit's targets are measured by the fitter's testbench, each in its own
item on both slot counts:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Figure
     - Item
   * - Against the double-precision fit of the same point words
     - ``f0`` 0.01 step, ``Ql`` and ``|Qc|`` 0.1%, ``d`` 0.03%, ``phi``
       0.02 degrees, ``1/Qi`` within ``0.001 / Ql``
     - target_model
   * - Against the seeded resonator, without noise
     - ``Ql`` and ``|Qc|`` 1%, ``f0`` 0.02 linewidth
     - target_seeded
   * - Against the seeded resonator, 0.1% noise
     - ``Ql`` and ``|Qc|`` within 2% on 95% of cases
     - target_noise

Cover points
------------

The cover points are written with cocotb-coverage, and each test run leaves
``coverage.yml`` in its build folder.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``top.job.*``
     - Job type crossed with end status (0 to 5, and 7 for a program error)
       for every job. For search and track jobs that ran: comb, division,
       normalized trace, repeats, points and dwell
   * - ``top.apb.*``
     - Read or write, register group, ``pslverr``, and their cross
   * - ``top.axi.*``
     - Direction crossed with OKAY, SLVERR and DECERR
   * - ``top.segment.*``
     - Final verdict, clip retries 0 to 3, unlock seen, gap seen
   * - ``top.point.flag``
     - Each point flag and none
   * - ``top.event``
     - Ring wrap, full trace ring, full queue, host abort, watchdog, reset
       during APB and AXI traffic, LO unlock, ADC gap, near-zero reference,
       close resonances, bus fault, and the track outcomes hold, retune,
       lost, wide re-search and re-measure after an unlock
   * - ``top.fit.*``
     - Each FIT status bit and a record with none set, the window kind 0 to
       3, the sideband and the step direction

A job monitor in the environment samples the job points in every test,
whichever scoreboard checks the job. It takes each descriptor from the APB
writes to ``DESC0`` to ``DESC7``, byte by byte under ``pstrb``, and from
``PUSH``. It takes each end from a done record read from the side's ring or
from a new tag and status read in the side's ``RUN`` register. The register
is the only trace of a job whose records cannot be written, such as one
ended by a bus fault. An end belongs to the oldest pushed job of its side
with the same tag, and older jobs of that side are dropped, because a side
ends its jobs in order and a lost job has no end. A reset empties the
monitor. The descriptor fields are sampled only for search and track jobs
that ran, not for refused descriptors.

A flush removes the queued jobs that have not started (*Register map*,
section *Identification and control*), and the monitor drops them at the
flush, so a later job of the same side and tag gets its own descriptor. The
ports do not show a dispatch, so the monitor replays the queue's rules at
the flush. The head starts once its side is idle and nothing overtakes it,
and a side is taken as busy until the memory has answered the write of its
job's done record. A job that the replay starts less than 16 cycles before
the flush is kept and marked doubtful. An end that could belong to a
doubtful job or to a later job of the same tag is not sampled and is counted
in the monitor's ``unattributed``. A job that ends without a done record (a
bus fault, a second abort, the watchdog's second limit) leaves its side busy
in the replay until an end is read from ``RUN``, so a flush after it drops
the jobs behind it even if one had started. Accesses driven by hand with
``raw_access``, which a few tests use, pass the monitor by.

``test_cover`` FlushedTagReused checks the monitor. A job is pushed behind a
running search and flushed, and a job of the same tag with other points,
dwell and repeats is pushed after the flush. A third job is staged with
byte 2 of ``DESC1`` written alone. The item checks the done records and
that the monitor sampled each end with the descriptor that ran. Against the
earlier monitor, which matched by side and tag alone and took every
descriptor word whole, the item fails on both builds. It sampled the
flushed descriptor (16 points, dwell 16) for the second end and 1,320
points for the third.

The search and window scoreboards sample the segment words and the flags
of every trace point they compare, raw or normalized. Events are sampled by
the tests that make them.

The fit points are sampled in ``dv/env/fit.py`` once a FIT record has been
compared with the model's fit of the window it names, and only when every
check of that record passed, so a record that disagrees with the model
reaches no bin. The sideband is bit 31 of the ``LO_FREQ`` value written
before the job was pushed, which the job shadows at its dispatch, and the
step direction is bit 31 of the descriptor's step. ``test_fit_limits``
checks its FIT records against the seeded resonators without this
scoreboard, so its records are not sampled.

The ``no result`` status cannot be reached at the top and is listed in
``dv/cover_waivers.tsv``. FIT records are written only by a fit job that
ends normally, and in such a job every masked slot below ``NUM_SLOTS`` has a
fitted window (*Interface specification*, section *Circle fit*). Every
other fit bin is reached by these items:

.. list-table::
   :header-rows: 1

   * - Bins
     - Reached by
   * - No status bit, first window, upper sideband, upward step
     - ``test_fit`` FitAfterSearch and most other fit items
   * - Lower sideband, downward step
     - ``test_fit`` FitSidebands, FitDownwardStep
   * - Window kinds 1, 2 and 3
     - ``test_fit`` FitUnlockRemeasure, FitWideResearch, FitWideRemeasure
   * - ``flagged points``, ``no crossing``, ``residual high``
     - ``test_fit`` FitFlaggedAndFlat (``residual high`` beside ``no
       crossing`` in the window with no resonance)
   * - ``Qi not positive``, ``ambiguous crossing``
     - ``test_fit_cover`` FitOvercoupledAndDoubleDip
   * - ``no LO frequency``
     - ``test_fit_cover`` FitNoLoZeroLimit
   * - ``degenerate``
     - ``test_fit_cover`` FitDegenerate

We ran ``test_fit``, ``test_fit_limits`` and ``test_fit_cover`` on both
builds under the simulator on commit da479ef, 34 items, all passing.
``dv/common/cover_points.py`` over their folders found 16 of the 17 fit
bins at their goal on each build, with ``no result`` listed as missed. The
coverage subset of ``make coverage`` was chosen before the fit points
existed. In these runs its three fit items reached only 6 of the 17 fit
bins, so the subset must be chosen again before ``make coverage`` passes.

Per-landing set and full regression
-----------------------------------

CI runs the per-landing set with ``make test``. It holds, on both builds:

- the directed items of every unit and top-level test file, and the model
  self-tests,
- one sweep of each target measurement (``test_targets`` DipTargetsSweep1,
  NormalizationTarget and MaximumDwellFullScale),
- the dip detector's measurements once each, on the small build: the
  near-noise detection, the detection row at 20 dB with the reset settings,
  the noise threshold span and the level beside deep dips,
- every planted fault of ``tests/dma/test_planted.py`` and every item that a
  row of ``dv/mutants/mutants.tsv`` names,
- the random traffic of ``test_random`` on seed 11 (RandomSeedA),
- the random fit traffic of ``test_fit_random`` on seeds 3 and 8.

``make formal`` runs beside it. The items left out are repeats of a
measurement already in the set. They carry the pytest marker ``regress``,
which ``dv/conftest.py`` sets from the patterns of ``dv/regress.txt`` (a node
id from ``dv/`` per line, ``*`` standing for any text), so that the list
lives in one place and not in the test files. The list holds 46 items:

.. list-table::
   :header-rows: 1

   * - Items
     - Why they are repeats
   * - ``test_targets`` DipTargetsSweep2 to DipTargetsSweep12, 22 items
     - The search of DipTargetsSweep1 on other seeded resonators
   * - ``test_dip_detect`` detection_row at 6 and 10 dB, 4 items
     - The detection measurement at the reset settings, which the 20 dB
       row makes. Both are expected failures
   * - ``test_dip_detect`` detection_row at 20 dB, near_noise,
       noise_thresholds and level_beside_dips of the large build, 4 items
     - The same measurements of the small build, which differ in the slot
       count only. They were moved out of CI to keep its two-core run
       within its budget
   * - ``test_random`` on seed 23, 4 items
     - The random traffic of seed 11 on another seed
   * - ``test_random`` RandomSeedB on seed 11, 2 items
     - A second random scenario beside RandomSeedA, moved out of CI for
       its two-core budget
   * - ``test_fit_random`` on seeds 14, 21, 29, 37 and 43, 10 items
     - The random fit traffic of seeds 3 and 8 on further seeds

A full collection (no paths given to pytest) fails when a pattern matches
no item, so the list cannot go stale, and when it would mark an item that a
mutant row names or that runs a planted fault, because ``make mutants``
reads those items' outcomes from ``make test``.

``make regress`` runs outside CI. It runs every item of both builds under
the simulator, repeats included, and then the coverage run of every item
under Verilator with the checks of ``make coverage`` (section *Line and
branch coverage*).

Line and branch coverage
------------------------

Line and branch coverage is measured under Verilator and merged with lcov.
The checkers and the SRAM models are left out. The target is 90% of the
lines and of the branches. Code is excluded only where it cannot run by
design, between ``// verilator coverage_off`` and
``// verilator coverage_on`` with the reason written above it. The
exclusions are the elaboration-only functions of ``lr_pkg`` and of the RAM
wrappers, and the default arm of the DMA read engine's state machine, whose
four states fill its register.

In CI, ``make coverage`` runs a subset of the per-landing set, the items
listed in ``scripts/coverage_subset.txt``. ``make regress`` runs the same
target over every item. ``scripts/coverage_subset.py`` chooses the subset
from the data of a full run, which keeps the pytest item of every
simulation (``pytest_item.txt``), its Verilator coverage file and its
``coverage.yml``. The script counts lines and branches as
``verilator_coverage --write-info`` and lcov do, and adds items greedily by
new lines, branches and cover point bins per second of Verilator run time,
a model's build counted once. It stops when the subset is within two
points of the full run's lines and branches (and never under 90%) and
reaches every bin that the full run reached, then drops every item that the
others make redundant. Items marked ``regress`` are never chosen, nor are
items that failed, or whose simulation failed while the log does not show
them as expected failures. The script writes the subset and the bins
that the full run reached, ``scripts/coverage_reached.tsv``, and both files
name the run they came from. They are chosen again when the tests change
much, because the tests keep changing while the subset stays as written.

Lines and branches are counted as lcov counts them. A line is hit when
any point on it is hit. A line with more than one point counts every point
as a branch, and Verilator keeps the points of each model apart, so the
branches of a run depend on the models that it builds. A subset that builds
fewer models has fewer branches than the full run.

Each distinct model is built once and shared by the tests that use it. The
tests of a model all wait for its build, so the build is given every job
slot of the run. The tests start longest first as in ``make test``, by
``dv/durations-verilator.txt``, which holds the Verilator times of the full
run.

The same target merges the ``coverage.yml`` files of every test with
cocotb-coverage's own merge and checks each bin of every cover point and
cross of section *Cover points* against its goal, cocotb-coverage's
``at_least``, which is one hit for all of them. A bin under its goal fails
the target unless it is listed with its reason in ``dv/cover_waivers.tsv``
(cover point, bin and reason, separated by tabs), and a listed bin that is
hit fails the target too, so that the list stays current. Every bin of
``scripts/coverage_reached.tsv`` must be in the data and at its goal, so a
cover point that no test of the subset samples fails the target. The runs
of ``tests/dma/test_planted.py`` simulate a copy of the design with a
planted fault, so their bins are not counted, and the subset script leaves
them out too.

Up to the last full CI run only the search scoreboard sampled the job
points, and that run reached 113 of the 144 bins then defined. With the job
monitor, status 7, the tests of ``test_cover`` and the fit's cover points
there are 166 bins. Six are listed, because no stimulus within the register
map and the interface specification can reach them:

- reads and writes of unmapped addresses, and writes of the read-only status
  registers, always get ``pslverr`` (*Register map*),
- a search or a track job never ends on a program error, which only a pulse
  job can have (*Interface specification*, section *Errors and job end*),
- a FIT record with ``no result``, because FIT records are written only by
  a fit job that ends normally, and then every masked slot below
  ``NUM_SLOTS`` has a fitted window (*Interface specification*, section
  *Circle fit*).

Every other bin must be hit. The bins that the old sampling missed are
reached by the tests below.
``dv/common/cover_points.py`` over the folders of 46 runs of these and other
tests (the small build, and every ``test_cover`` item of the large build)
counted 144 of the 149 bins at their goal, the five listed ones missed and
none failing. The count over the whole
suite comes from the next ``make coverage`` run.

.. list-table::
   :header-rows: 1

   * - Bins
     - Reached by
   * - Track job ended by a descriptor error, an AXI error and a bus fault
     - ``test_cover`` TrackAbnormalEnds
   * - Readout and sequence jobs ended by an AXI error and a bus fault
     - ``test_cover`` PulseAbnormalEnds
   * - Sequence job ended normally, by a host abort, the watchdog, a
       descriptor error and a program error. Readout job ended normally, by
       a host abort, the watchdog, a descriptor error and a program error
     - The job monitor in ``test_sequence`` TriggerWaitsAndLoops,
       ProgramErrors and HangsAndRefusals, ``test_readout``
       LoopbackDiscrimination and WatchdogEndsStalledBus, ``test_pulse``
       AbortMidAcquisition
   * - Search job ended by a bus fault
     - The job monitor in ``test_corners`` BusTimeout (``SWEEP_RUN``)
   * - More than 512 points and a dwell of 8 samples
     - ``test_cover`` SearchOver512Points
   * - A dwell of 128 samples, 2, 4 and 8 repeats
     - ``test_cover`` SearchRepeats
   * - Read answered with DECERR
     - ``test_cover`` ReferenceReadDecerr
   * - Read of the memory load window answered with ``pslverr``
     - ``test_cover`` UnalignedMemoryWindow
   * - Clip retries 2, verdict 2 (released clipped), point flag ADC
       overrange
     - ``test_cover`` OverrangeRetries
   * - Point flag DAC clip
     - ``test_cover`` DacClipEveryLevel (large build), ten comb tones at
       full amplitude that clip on their own beats at every attenuation, so
       every segment is released clipped after three retries
   * - Point flag clamp
     - ``test_corners`` NearZeroReference, now that normalized points are
       sampled

The last full CI run measured 99.3% of 4,412 lines and 98.8% of 12,981
branches over both builds, with every test of the suite then, 327 tests
passing and the two near-noise measurements failing as expected under
Verilator. Its tests took 16 minutes 13 seconds on eight cores.

The committed subset comes from a full coverage run of every item
(``make coverage COVERAGE_TESTS=``, the coverage half of ``make regress``)
on a fresh clone of commit 0099079, which holds the design of release 1.1
and its tests but for the last changes of the random fit items, the
tracking model's rule for a second unlock and the FIT checks' saturation,
with five workers on six cores shared with layouts and synthesis. It took
83 minutes for its 586 items: 577 passed and 9 failed as expected. lcov
counted 96.2% of 5,696 lines and 96.9% of 20,007 branches, and the cover
point check found 160 of the 166 bins at their goal, the other 6 listed as
unreachable, none failing. The script, which counts branches without
lcov's duplicates, gives 96.0% of 5,696 lines and 98.4% of 12,573 branches
for the same data. The subset holds 58 items, 1,205 seconds of Verilator
run time in that run and four models, and by the script's count reaches
95.3% of the lines, 96.8% of the branches and every one of the 160 bins.
A first choice from the same data named a random fit item that had since
moved to the regress list, because the script read the list of the run's
tree. It was chosen again with the current list.
Its ``make coverage`` figures are those of the CI run in the README
(section *CI time*).

The table below is from the full run before the last one, one commit
before the error monitor's late-end count was changed, with the same totals
but 4,409 lines. The uncovered lines and branches have not been read one by
one.

.. list-table::
   :header-rows: 1

   * - Unit (``rtl/``)
     - Lines
     - Branches
   * - Register file and job queue (``regs``)
     - 98.0% of 293
     - 97.4% of 545
   * - Tone generator (``tone``)
     - 100% of 363
     - 100% of 224
   * - Sweep sequencer (``sweep``)
     - 98.6% of 559
     - 98.3% of 1,198
   * - Demodulator (``demod``)
     - 100% of 187
     - 100% of 390
   * - Normalizer (``norm``)
     - 100% of 272
     - 100% of 1,086
   * - Derivative filter and dip detector (``dip``)
     - 100% of 667
     - 99.7% of 2,948
   * - Bin assigner (``assign``)
     - 98.9% of 474
     - 98.4% of 2,010
   * - Tracking (``track``)
     - 98.3% of 295
     - 97.5% of 686
   * - Readout engine (``readout``)
     - 100% of 291
     - 100% of 666
   * - Feedback sequencer (``fbseq``)
     - 98.3% of 287
     - 97.3% of 666
   * - DMA engine (``dma``)
     - 100% of 401
     - 97.0% of 1,706
   * - Error monitor (``err``)
     - 100% of 211
     - 98.4% of 63
   * - FIFOs, RAM wrappers, pacer, fork (``common``)
     - 100% of 72
     - 100% of 781

CI time
-------

CI runs ``make -k -j$JOBS lint elab``, then ``make -k test``, ``make -k
mutants`` and ``make -k coverage`` one after the other, with ``make -k
formal`` beside them. The requirements aim it at half an hour on eight
cores, and it must finish within 100 minutes on two. Only the per-landing
set runs, and ``make coverage`` only its subset (sections *Per-landing set
and full regression* and *Line and branch coverage*), because ``make
test`` of every item took 42 minutes on eight cores in the last full CI
run and the full coverage run as long again. The estimates of each target
are in the README, section *CI time*.

The runner stops a simulation at a wall-clock limit of 900 seconds (times
``TIMEOUT_SCALE``), so a test that comes near the limit can fail CI on a
slower or busier machine alone. Every pytest item is kept to a few minutes
of wall time under the simulator. Under Verilator with coverage counters on
the shared machine, at a load average of about 28 on eight cores and seven
workers, ``test_track`` LostAndWide of the large build and ``test_targets``
MaximumDwellFullScale of the small build reached the limit in the full
coverage run, and ``test_unattended`` DeepBesideShallow of the large build
took 841 seconds.

In the last full CI run the dip target sweeps of the large build ran as
two halves of six sweeps and took 684 and 741 seconds. They now run one
sweep per item (section *Targets*). The 24 items were measured in one run
of two workers beside the other work of the machine, at a load average of
about 20 to 25 on eight cores, with the processor time of each simulator
process read from the kernel:

.. list-table::
   :header-rows: 1

   * - Items
     - Wall time
     - Processor time of the simulation
   * - ``test_targets`` DipTargetsSweep1 to DipTargetsSweep12, large build
     - 105 to 323 s
     - 53 to 79 s
   * - ``test_targets`` DipTargetsSweep1 to DipTargetsSweep12, small build
     - 159 to 287 s
     - 51 to 66 s

Items of two sweeps, tried first, took 122 to 139 seconds of processor
time in the large build, so a sweep costs about a minute and the start of
a simulation about 20 seconds. The halves of the last full run, about 380
seconds of processor time each by the same count, took 1.8 times that in
wall time. At that ratio a large-build sweep takes about 2 minutes in CI,
an estimate that the next full run will check.

``test_cover`` adds 15 items. Its longest, SearchOver512Points,
took 212 to 323 seconds of wall time in three runs in the same conditions,
and 54 (small build) and 63 seconds (large build) of processor time.

Mutants
-------

We test the tests with deliberate test bugs. ``dv/mutants/mutants.tsv``
holds 36 one-line faults in the RTL, one to six per unit, each with the one
pytest item (one build) that should catch it. ``make mutants`` applies each
row to its own copy of the tree under ``build/mutants/<id>`` and runs only
that item. The design never carries a mutant.

A row is killed when pytest reports its item failed: a scoreboard or model
check, a bound assertion, the testbench's cycle watchdog or a check in
Python after the simulations. The DMA unit tests stop at a cycle watchdog
set to ten to fifty times the cycles they take on the unchanged design, and
every wait of theirs fails at its own limit. A failed item is no kill where
one of its simulations did not build or reached the simulator's wall-clock
limit, or where it failed before any simulation ran. Such a row fails the
target, and so does a run that reaches the runner's limit of 15 minutes,
an item that pytest reports as an error or skipped, and a run that leaves
no outcome. So does a row whose line is no longer found, unless it is
listed with its reason in ``dv/mutants/gone.tsv`` (empty now). A row that
survives is accepted only with a passing equivalence proof recorded in
``formal/mutants/proofs.tsv`` (*Formal proofs*, section *Surviving
mutants*) or as one of at most two waivers in ``dv/mutants/waivers.tsv``.

A kill means something only where the same item passes on the unchanged
tree. Every pytest run in ``dv/`` records pytest's outcome of each item it
runs (passed, failed, error, skipped, xfailed or xpassed) and the simulator
in ``item.txt``, in the item's folder under ``build/test/``. Under
pytest-xdist the controller writes the records from its workers' reports,
once the item's teardown is reported, and removes an item's old record
when the item starts, so an interrupted item leaves none. The target takes
the record that ``make test`` left for the row's item when it is newer than
every file of ``rtl/``, ``dv/`` (the mutant tables left out) and ``tools/``
and names the same simulator. Otherwise it runs the item on an unchanged
copy. A row whose item does not pass on the unchanged tree is printed as
``baseline`` with the outcome and its source, and fails the target. This
covers a unit whose own test fails in ``make test``, so both targets fail
then.

We checked the runner on rows m004 (waived), m012 (recorded proof), m013
and m016 (killed) after ``make test`` had run only their items, with every
unchanged outcome taken from the records, and again with the records older
than a source, when the items ran on unchanged copies. Three checks used
deliberate test bugs on copies only:

- a row on a copy of ``test_fifo.py`` that asserts after the simulation of
  ``test_fifo[16-3]`` was read as killed, with every simulation passing,
- a row that breaks the syntax of ``lr_fifo.sv`` was read as a build error
  and failed the target,
- on a copy of the tree whose ``test_fifo[16-3]`` has the same assertion,
  ``make test`` failed the item and row m016 was read as ``baseline fail``,
  both from the record and from a rerun, and failed the target.

The runner before the item records took that last baseline from the
simulation's outcome, as a pass, and counted m016 as killed.

Rows run longest first, in the order of ``dv/mutants/seconds.tsv``. Every
run leaves that file in ``build/mutants/``, and ``--write-seconds`` writes
it to ``dv/mutants/``. The committed one is from the run below.

The results below are from one ``make mutants`` with ``JOBS=4`` on the
shared 8-core machine, right after the named items had run on the
unchanged tree, as ``make test`` runs them before it in CI. It took 6
minutes and 25 seconds. 24 rows were killed, 4 survivors were accepted on
their recorded proofs and 2 were waived. None was skipped, timed out or
gone. The times are each row's wall clock, copy and build included. The
full CI run that followed the last merges gave the same result for every
row in 162 seconds with 8 jobs, taking the unchanged tree's outcomes from
its own ``make test``.

Row m020 now names ``test_corners[1-PulseJobRefused]``, which fails on it
at once because the refused readout job ends without its error and done
records, where ``OverrangeMidDwell`` took 183 s. Its time above is from a
later run of every row but the dip detector's, with one job while the
machine carried a load of about 28, after ``make test`` had run their items
as part of the per-landing set. It took 758 s, every row took its
unchanged outcome from ``make test``, and every row gave the result above.

Row m021 now names ``test_job_end[1-AbortAfterCause]``, where
``test_corners[0-BusTimeout]`` took 182 s and caught it only at the cycle
watchdog. In the other end-path items a job that waits after its halt was
halted by a host abort, or had already handed its error record to the ring,
so none of them meets this case. On the mutant an abort does not end a job
halted by a cause: the job is still active after it and writes its end
records once its rings drain. Nor does a bus fault end such a job. Each of
the item's five cases fails on it on its own. We ran that on copies of the item, outside the tree, with the
cases before the one under test removed, or for the watchdog's search left
to end at ``2 W``. The time above is from
``scripts/mutants/run.py --jobs 1 --recorded-proofs m021``, the command of
``make mutants`` for that row alone, on the shared machine and with the
unchanged outcome taken from a run of the item just before. The large
build's item kills it too (74 s, the same script with the row pointed at
it).

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Fault (file)
     - Test item
     - Result
     - Time
   * - m001
     - normalizer
     - divisor range test one bit lower (``lr_norm_divisor.sv``)
     - ``normalizer/test_normalizer.py::test_normalizer[8]``
     - killed
     - 12 s
   * - m002
     - normalizer
     - result pointer counts down (``lr_norm_buffer.sv``)
     - ``normalizer/test_normalizer.py::test_normalizer[8]``
     - killed
     - 10 s
   * - m003
     - normalizer
     - ramp angle taken one bit wider (``lr_normalizer.sv``)
     - ``normalizer/test_normalizer.py::test_normalizer[8]``
     - survived, recorded proof
     - 10 s
   * - m004
     - normalizer
     - reference delay chain 72 bits wide (``lr_normalizer.sv``)
     - ``normalizer/test_normalizer.py::test_normalizer[8]``
     - survived, waived
     - 8 s
   * - m005
     - dip_detect
     - stage F valid set on reset and flush (``lr_dip_detect.sv``)
     - ``dip_detect/test_dip_detect.py::test_dip_detect[0]``
     - killed
     - 122 s
   * - m006
     - dip_detect
     - stage B valid set on reset and flush (``lr_dip_detect.sv``)
     - ``dip_detect/test_dip_detect.py::test_dip_detect[1]``
     - killed
     - 96 s
   * - m007
     - dip_detect
     - slot state reset test inverted (``lr_dip_detect.sv``)
     - ``dip_detect/test_dip_detect.py::test_dip_detect[1]``
     - killed
     - 63 s
   * - m008
     - dip_detect
     - derivative slot loop runs one slot too far (``lr_deriv_filter.sv``)
     - ``dip_detect/test_dip_detect.py::test_dip_detect[0]``
     - killed
     - 166 s
   * - m009
     - dip_detect
     - decision loop skips slot 0 (``lr_dip_detect.sv``)
     - ``dip_detect/test_dip_detect.py::test_dip_detect[1]``
     - killed
     - 205 s
   * - m010
     - dip_detect
     - stage 6 sum written to the wrong lane (``lr_deriv_filter.sv``)
     - ``dip_detect/test_dip_detect.py::test_dip_detect[1]``
     - killed
     - 62 s
   * - m011
     - dma
     - error event reset test inverted (``lr_dma.sv``)
     - ``dma/test_dma.py::test_dma``
     - killed
     - 19 s
   * - m012
     - dma
     - ``burst_last`` resets to one (``lr_dma_ring.sv``)
     - ``dma/test_dma.py::test_dma``
     - survived, recorded proof
     - 11 s
   * - m013
     - dma
     - ``awvalid`` ORed with reset (``lr_dma_write.sv``)
     - ``dma/test_dma.py::test_dma``
     - killed
     - 4 s
   * - m014
     - dma
     - halt keeps the record active (``lr_dma_ring.sv``)
     - ``dma/test_dma.py::test_dma``
     - killed
     - 17 s
   * - m015
     - dma
     - free-space check subtracts the record (``lr_dma_ring.sv``)
     - ``dma/test_dma.py::test_dma``
     - killed
     - 33 s
   * - m016
     - common
     - pointers clear only on reset and flush together (``lr_fifo.sv``)
     - ``common/test_fifo.py::test_fifo[16-3]``
     - killed
     - 2 s
   * - m017
     - regs
     - absent fourth ring reported busy (``lr_regs.sv``)
     - ``top/test_apb.py::test_apb[1]``
     - survived, recorded proof
     - 12 s
   * - m018
     - regs
     - job queue reset test inverted (``lr_job_queue.sv``)
     - ``top/test_apb.py::test_apb[1]``
     - killed
     - 11 s
   * - m019
     - regs
     - command and memory registers decoded as unmapped (``lr_regs.sv``)
     - ``top/test_apb.py::test_apb[1]``
     - killed
     - 9 s
   * - m020
     - err_mon
     - done beat test inverted (``lr_err_side.sv``)
     - ``top/test_corners.py::test_corners[1-PulseJobRefused]``
     - killed
     - 31 s
   * - m021
     - err_mon
     - halted flag cleared on a cause (``lr_err_side.sv``)
     - ``top/test_job_end.py::test_job_end[1-AbortAfterCause]``
     - killed
     - 62 s
   * - m022
     - sweep
     - record unit flushed only on flush and start together (``lr_sweep_seq.sv``)
     - ``top/test_corners.py::test_corners[0-HaltWithSegmentRecordWaiting]``
     - killed
     - 76 s
   * - m023
     - sweep
     - record ``pending`` set on reset (``lr_sweep_record.sv``)
     - ``top/test_corners.py::test_corners[0-OverrangeMidDwell]``
     - killed
     - 27 s
   * - m024
     - sweep
     - ``step_first`` set on reset (``lr_sweep_timer.sv``)
     - ``top/test_sequence.py::test_sequence[0-QuietBesideSearch]``
     - killed
     - 37 s
   * - m025
     - sweep
     - attenuation steps down (``lr_sweep_segment.sv``)
     - ``top/test_corners.py::test_corners[0-OverrangeMidDwell]``
     - killed
     - 41 s
   * - m026
     - sweep
     - retry field written one bit wider (``lr_sweep_segment.sv``)
     - ``top/test_corners.py::test_corners[0-OverrangeMidDwell]``
     - survived, recorded proof
     - 39 s
   * - m027
     - bin_assign
     - sorter inserts only when full (``lr_assign_sort.sv``)
     - ``bin_assign/test_bin_assign.py::test_bin_assign[8]``
     - killed
     - 6 s
   * - m028
     - bin_assign
     - design item never takes its slot (``lr_bin_assign.sv``)
     - ``bin_assign/test_bin_assign.py::test_bin_assign[8]``
     - killed
     - 4 s
   * - m029
     - readout
     - bank register loaded without a read (``lr_readout_mem.sv``)
     - ``top/test_readout.py::test_readout[0-LoopbackDiscrimination]``
     - survived, waived
     - 11 s
   * - m030
     - fb_seq
     - shot period loaded two cycles long (``lr_fb_seq.sv``)
     - ``top/test_sequence.py::test_sequence[0-ReadoutShots]``
     - killed
     - 30 s

Unattended search
-----------------

The noise thresholds, the topographic prominence and the bin assigner's
keep rule are checked at the top by ``test_unattended`` and in the dip
detector's testbench by the detection rows. Every DIP record of a job's own
sweep at the top is compared bit for bit with the integer dip model. The
model's input comes from the normalized trace: each point's magnitude is
rounded from its trace word, whose mantissas are the ones the normalizer's
magnitude uses. The magnitudes are scaled to about 2\ :sup:`13`, so the
CORDIC error that *Normalizer* allows (below 2\ :sup:`-20`) moves a
rounding in about one point in a hundred. Such a point is tried at both
roundings when the nearest one does not match, and the log gives how many
were.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - AbsoluteThresholds
     - ``THRESH_MODE`` 0 with host thresholds, four dips, DIP records bit
       for bit, every true minimum found, positions next to ``find_peaks``
   * - NoiseLevelsSpan20dB
     - Three searches at 0.005, 0.016 and 0.05 rms noise per quadrature
       with every detector register at reset but ``THRESH_MODE`` 1, four
       dips each, at least 10 times the measured noise of one point deep.
       Bit for bit, every dip found with no false candidate, positions next
       to ``find_peaks`` minima of the same prominence, median reported
       level 0.8 to 1.25 times 1.95 times the measured noise
   * - DeepBesideShallow
     - Four shallow dips (about 14 times the noise) alone, then the same
       with a narrow deep dip 10 to 14 steps beside each. Both searches bit
       for bit, all dips found, no false candidate, and the median level
       with the deep dips 0.8 to 1.25 times the median without them, each
       over the noise measured in its own search. The two searches see
       different noise samples, so this comparison is statistical. The
       level on the same noise with and without deep dips is compared in
       the dip detector's testbench (``test_dip_level_beside_dips``, see
       *Known failures*)
   * - ManyNoiseCandidates
     - Noise multiples 0 and 0x10 fill the list with noise candidates
       ahead of three deep dips. DIP records bit for bit, ASSIGN records
       against the assigner model with the keep rule, every deep dip among
       the kept candidates, the dropped count in the error record, its
       cause bit and ``CAND_DROPS``
   * - FullListResearch
     - More than 64 small dips fill the list, an unlock makes one of three
       design resonances unreliable, and its re-search window's candidate takes
       the place of the least prominent entry. Own sweep and window DIP
       records bit for bit, window points, ASSIGN
       records, tone table commits and the dropped count against the models

``THRESH_MODE`` now resets to the noise thresholds and ``MIN_SPACING`` to
2\ :sup:`24`. The environment's threshold helper (``write_config`` in
``dv/env/scenario.py``) writes ``THRESH_MODE`` 0 together with
``HYSTERESIS`` and ``PROMINENCE``, so every search of the other top tests
that sets absolute thresholds selects them, as before. ``test_unattended``
writes ``THRESH_MODE`` for each of its searches. The searches whose ASSIGN
records are checked write ``TOLERANCE`` and ``MIN_SPACING`` themselves, and
each of their design-list searches has a tolerance above zero. The searches
that set no threshold and are checked for their end only
(``test_pulse_limits`` RandomTraffic, ``test_sequence`` QuietBesideSearch
and PulseStartAtStep) run with the reset settings.

Search from reset values
~~~~~~~~~~~~~~~~~~~~~~~~

``test_reset_search`` runs comb searches in which the host writes only the
rings, the probe power of the swept slots (their tone table amplitude, which
resets to zero), a reference trace in its own memory and the descriptor.
Every other register keeps its reset value, so the detector takes its
thresholds from each slot's noise level and the assigner a spacing of
2\ :sup:`24`. The reference is flat at 2\ :sup:`13` times the through,
because with ``MAG_SHIFT`` at 0 this puts the magnitudes near
2\ :sup:`11`, where few points lie within the normalizer's error of a
rounding edge. The DIP records of the comb, its stitch pass included, are
compared bit for bit with the integer dip model fed from the normalized
trace (``stitched_input`` of the dip detector's model), and the ASSIGN
records and commits with the assigner model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - CombFromReset
     - A comb on every slot, 64 points per sub-band, dwell 64, one resonance
       per sub-band between steps 36 and 52, 2.5 to 4 steps wide, and the
       expected count set to the number of resonances. Every dip at least
       10 times the noise of one point deep (checked on the measured noise),
       found within 2 steps with no false candidate, DIP records bit for
       bit, every slot assigned and committed with its amplitude kept, ASSIGN
       records and commits as the model, the done record's candidate count,
       and the untouched registers read back at their reset values
   * - DesignListNeedsTolerance
     - The same kind of comb with the resonances as the design list. With
       ``TOLERANCE`` at reset the search is refused as every descriptor
       error is: error and done records only, status 3, only the descriptor
       cause, zero counters and candidates, no trace record, no DAC beat,
       ``SWEEP_RUN``, ``SWEEP_ABORT`` and the abnormal-end interrupt. With
       ``TOLERANCE`` at two steps the same descriptor runs, with DIP records
       bit for bit, every design index matched, and ASSIGN records and
       commits as the model
   * - DoneCountPast255
     - A comb of 2,048 points (128 per sub-band on the large build and 256
       on the small one, with a dwell of 64, so steps of 2\ :sup:`19` and
       2\ :sup:`18`) on a feedline of noise only, with noise multiples 0
       and 0x10 and magnitudes near 2\ :sup:`10`, so that nearly every noise
       crossing is a candidate. More than 255 candidates, DIP records bit
       for bit, the done record's header count equal to the model's, its
       body bits 15:4 zero, and the keep rule's drops in the error record
       and ``CAND_DROPS``

The assignment and tracking checks of the environment compare the done
record's count, now read from the header, with the job's DIP records. This
checks the count past 64 candidates in ``test_unattended``
ManyNoiseCandidates and ``test_end_limits`` AssignCandidatesDropped as well.

The detection rows of the dip detector's testbench use the stimulus of
*Dip detector*, section *Dips 3 dB above the noise*: 20 jobs of 16 slots
or 40 jobs of 8, 128 to 512 points, one notch shape per job, with the
noise solved from the depth. Each row is its own pytest item and every
candidate is checked bit for bit against the integer model. The 3 dB row
takes noise thresholds set for the dips sought (``h = 4``, hysteresis twice
the rms derivative noise, prominence the dips' depth, both as multiples of
the expected level, 0x22 and 0xB9). The other rows run every detector
setting at its reset value with ``THRESH_MODE`` 1, as an unattended search
does. The target of every row is the requirement's, at least 98 % found
and at most 1 % false.

.. list-table:: Detection rows on the merged design (``make test``, dip detector testbench, one seeded run)
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Dips above the noise
     - Found, 16 slots
     - False, 16 slots
     - Found, 8 slots
     - False, 8 slots
   * - 3 dB (settings for the dips sought)
     - 108 of 616 (17.5 %)
     - 1,246 of 1,354 (92.0 %)
     - 94 of 608 (15.5 %)
     - 1,084 of 1,178 (92.0 %)
   * - 6 dB (reset settings)
     - 0 of 612 (0 %)
     - 0 of 0
     - 0 of 634 (0 %)
     - 1 of 1
   * - 10 dB (reset settings)
     - 4 of 631 (0.6 %)
     - 2 of 6
     - 10 of 612 (1.6 %)
     - 1 of 11
   * - 20 dB (reset settings)
     - 627 of 629 (99.7 %)
     - 0 of 627 (0 %)
     - 632 of 632 (100 %)
     - 2 of 634 (0.3 %)

The 20 dB row meets both targets on both builds. The 3, 6 and 10 dB rows
miss them and run as expected failures of the measured target. With the
reset multiples the prominence threshold is 3.5 times the level, about
6.8 times the rms noise of one point, so dips 2 and 3.2 times the noise
deep (6 and 10 dB) are rejected by design, and the few candidates left
are mostly noise. An unattended search therefore finds dips from about
20 dB above the noise of one point. The 3 dB row found 17.5 % and 15.5 %
of the dips, against 12.8 % and 20.2 % with the earlier absolute
thresholds. That is the best figure so far on the 16-slot build, while the
8-slot build's best stays 20.4 %, from before the start window.

Unit testbenches
----------------

Three units changed by the reset values, the candidate count and the
memory loader have testbenches of their own, because the cases they need
are too long or too finely timed for the top. Each runs with both builds'
slot counts and compares against counts or rows that the test keeps
itself.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``tests/err_mon``
     - Jobs of 0, 255, 256, a few hundred and the build's largest number
       of candidates, done record's information field against the test's
       own count, body bits 15:4 zero
   * - ``tests/regs`` regs_setup
     - Register reset values, every case of the design-list refusal, and a
       ``TOLERANCE`` write from three cycles before to three after the
       dispatch decision, against the shadow rule of *Register map*
   * - ``tests/regs`` regs_access
     - A ring ``BASE`` write, a design-list load and a ``PUSH``, each from
       two cycles before to two after its side ends or a job is
       dispatched, so that the setup cycle and the access cycle see
       different state. ``pslverr`` and the write's effect must follow the
       state of the access cycle
   * - ``tests/readout_mem``
     - A host word in every cycle from 6 before to 9 after the first row
       read of a burst, single words in long bursts, and random traffic,
       every row read against the test's own memory. Its planted-fault
       items (deliberate test bugs on copies: a word dropped on arrival, a
       word dropped at its merge, no forwarding) must each be caught

Known failures
--------------

Every top-level test that earlier ran as an expected failure for a design
fault now passes: the comb re-search (``test_assign``
CombResearchAcrossBoundary, CombResearchRaw) after the trace packer learnt
to pack window points one to a record, the wide track windows and window
changes (``test_tracking`` TrackLostWide, TrackLostOutOfRange,
TrackWindowTones) after the tracking fixes and a model correction, because
track windows walk no grid, and ``test_pulse_limits`` RandomTrafficIllegal
(small build) after the sweep sequencer learnt to withhold the first beat of
a step whose first cycle meets a pulse job's start (``test_sequence``
PulseStartAtStep). The dip detector's ``detection_near_noise`` and its
6 and 10 dB rows measure a missed target and run as expected failures
(see *Unattended search*).

``test_dip_level_beside_dips`` runs the dip detector's
``noise_level_with_deep_dips`` case as an expected failure: the level with
deep dips reached 1.28 (16 slots) and 1.30 (8 slots) times the level of
the same noise without them, against 1.25 for each candidate.

``test_unattended`` NoiseLevelsSpan20dB misses its level range on the small
build for the same cause: every dip is found with no false candidate
and bit for bit, but the median level of the 0.005 search is 1.33 times
1.95 times the measured noise (levels 1.20 to 1.39, rising from one dip to
the next), outside 0.8 to 1.25. Its four dips are 150 to 190 times the
noise deep and about 45 steps apart. Only that miss runs as the expected
failure. The item posts the level misses of its three searches last, as
one failure, and takes the run as expected only when the cocotb test is
the one failure that the runner saw and the level miss the scoreboard's
one failed check. A build error, a time-out, a design assertion or any
other failed check fails the suite.

Not covered yet
---------------

- A host commit in the cycle of a bin assigner's commit has no top test.
  The retune's commit is tested (``test_pulse_limits`` CommitMeetsRetune).
- An unlock in both a track window and its re-measure is not run against
  the tracking model (``test_track`` UnlockDuringTrack writes its decisions
  out in the test).
- The discriminator angle rule is tested through a host commit
  (``test_pulse`` RetuneAngleRule), not through a retune's own commit
  followed by shots. In ``test_track_limits`` TrackBesidePulsesEverySlot
  the retuned slot's threshold keeps its state at 0, and its integrals are
  not recorded.
- Beside a pulse job on the tracked slot, that slot's oscillator phase is
  found from the port at each play and not predicted (see *Pulse side*).
- After a pulse job's normal end every cycle counts as quiet, so a sweep
  tone during the job's end records would go unnoticed.
- The search and track jobs of the random pulse traffic are checked for
  their end only, because the pulse model feeds their tones to the feedline
  at one fixed word.
- The keep rule's ties and a re-search candidate meeting a list of
  re-search entries only are checked in the assigner model's own tests, not
  at the top.
- The tone tracker dates new settings at most 64 beats back. A step so small
  that the DAC samples keep rounding to those of the old word for longer is
  still lost, with every later beat a mismatch. Against the reference tone
  generator, a small-build comb of 8 slots at an amplitude of 300 per slot
  was lost in four of four runs with steps of 2\ :sup:`14` and in three of
  four with steps of 2\ :sup:`15`, and followed with steps of 2\ :sup:`16`
  and 2\ :sup:`17`. At amplitudes of 1,500 and 6,000 every run was followed
  down to steps of 2\ :sup:`14`.

The ``test_track`` tests compute every decision from the DIP and SEGMENT
records of the job with the rules of *Interface specification*, section
*Tracking decisions*, written out again in the test. The candidates
themselves are checked by the dip detector's own tests, and the scenario
checks that each outcome is the one its feedline was built for. The
assignment and tracking models of ``test_assign`` and ``test_tracking``
likewise take the candidates that the design reported in its DIP records,
whose positions are checked against the float dip model.

Open specification questions
----------------------------

The verification found these points where the specification is silent or
open. The tests take the reading given with each.

- The cycle from a ``PUSH`` write to the start of a job is not stated. The
  pulse tests anchor a job on its first port event (seen: two cycles after
  the access).
- The cycle in which a program error's halt cuts an active play, and when
  quiet time returns after ``END`` or after a program error, are not stated.
  A shot record still leaving the engine when the program error halts the
  job is dropped (seen with an illegal instruction right after a wait for
  the result). The random traffic puts a wait of 200 cycles before an
  illegal instruction and accepts sweep tones from the cycle after the
  error.
- The cycle from a sweep-side commit to its entry being active on an idle
  slot. ``test_pulse_limits`` CommitMeetsRetune takes it as two cycles, as
  for a host commit (*Register map*, section *Tone table*), so the retune's
  commit cycle is two cycles before the first cycle that shows its entry.
- Whether a shot record dropped on a full ring takes a sequence number (the
  design gives it none), and whether an acquisition cut by a halt counts in
  the done record (the design counts results only).
- Whether the command of the instruction after a refused one is still
  issued.
- Whether a lost slot whose unlock re-measure is also unlocked gets the wide
  re-search (the model gives it one).
- Whether the owner's ASSIGN record of a merged pair also carries the merged
  flag (the model and the design both set it).
- The cycles from a host abort to the abnormal-end interrupt of a job that
  ends at once are not stated, since the cycle in which ``IRQ_STATUS``
  takes an end is not. ``test_job_end`` AbortAfterCause allows 8 cycles
  from the ``CMD`` access to the rise of ``irq`` (seen: 4). Any end through
  the 16-cycle drain takes longer.
- The cycle in which a bus fault ends a job that had already halted for
  another cause is not stated. AbortAfterCause checks only that the job
  has ended, with its status kept, once the fault is set.
- The noise of the circle fit's accuracy target, "0.1% of ``|P|`` per
  point", is read as 0.1% of ``|P|`` on each of I and Q, which is the
  harsher reading.
- The circle fit's centre, radius, ``|P|`` and residual have no accuracy
  target. The fitter's testbench holds them to its own bounds (2 units of
  the mantissa plus 0.1% for the radius and ``|P|``).
- A fit job of the least ``P`` (32) is below the 6 linewidths at 8 points
  per linewidth that the seeded-resonator targets assume (48 points), so
  the fit limit tests check its statuses only.
