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

The model groups the tracker's step events into segment attempts, applies
the verdict table, converts the released accumulators to block floating
point and predicts the trace records, segment words, flags and the job's
end records. Normalization is computed in double precision. The
floating-point dip positions come from SciPy's ``savgol_filter`` and the
zero crossings of its derivative, and ``find_peaks`` gives an independent
check of the model's dip detector.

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
an unknown amplitude, comb with a retry), the loop's log against absolute
cycles, descriptor rules, block floating point, ring walking, the
Savitzky-Golay coefficients against SciPy and the float dip detector against
``find_peaks``. One chain test starts the loop in cycles 0, 1 and 7 and
expects the same points, because a log read one cycle off adds a phase of
``LANES`` times the tone's phase increment to every point. The self-tests
run with the rest of the suite.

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
     - ``test_corners`` CombBoundaryDip
     - One dip, stitched by the lower sub-band (fails until the stitch pass
       is built)
   * - Readout job while the pulse side is not built
     - ``test_corners`` PulseJobRefused
     - Descriptor error on the readout ring, ``PULSE_RUN``, interrupt,
       feedback and trigger outputs low
   * - Host abort and watchdog
     - ``test_corners`` HostAbort, Watchdog
     - End status, error cause, next job clean
   * - Clipped segment retried three times
     - ``test_corners`` ClippedSegmentJoinsNeighbours
     - Three retries, normalized points within the target
   * - DAC clip in the settle cycles only
     - ``test_review`` DacClipInSettle
     - Two in-phase comb tones just above full scale with a long settle.
       Every attempt whose flag window clipped, settle included, is measured
       again one level lower, segment words and ``dac_clip`` and ``retried``
       flags agree, and at least one attempt clipped in its settle only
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
   * - Dip accuracy and detection (long)
     - ``test_targets`` DipTargetsFirstHalf, DipTargetsSecondHalf
     - 12 sweeps of 512 points with 4 seeded resonators each, six sweeps
       per half
   * - Normalization over 60 dB (long)
     - ``test_targets`` NormalizationTarget
     - A 20 dB notch at feedline levels of 0, -20 and -40 dB

Targets
-------

Every cocotb test at the top runs as its own pytest item on each build, so
the suite spreads over the workers. ``test_targets`` is marked ``long``,
is handed out first and can be left out with ``-m "not long"``. Every other
top test keeps to about a minute of simulation. The target tests print one
line per target, starting with ``TARGET`` and the test's name. A miss fails
the test.

The dip sweeps are split in two halves to keep each run under five minutes.
Each half must meet the figures on its own 24 resonators. Two halves that
both meet a share also meet it together, so the split never relaxes the
target, although a half with two inaccurate dips fails where the whole set
of 48 would not.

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

Cover points
------------

The cover points are written with cocotb-coverage, and each test run leaves
``coverage.yml`` in its build folder.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``top.job.*``
     - Job type, comb, division, normalized trace, repeats, points, dwell,
       end status, type crossed with status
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
       close resonances, bus fault

Line and branch coverage
------------------------

``make coverage`` runs the whole suite under Verilator with line coverage
and merges the data of every test with lcov. The checkers and the SRAM
models are left out. The target is 90% of the lines and of the branches.
Code is excluded only where it cannot run by design, between
``// verilator coverage_off`` and ``// verilator coverage_on`` with the reason
written above it. The exclusions are the elaboration-only functions of
``lr_pkg`` and of the RAM wrappers, and the default arm of the DMA read
engine's state machine, whose four states fill its register.

We measured 98.2% of 4,339 lines and 94.4% of 13,081 branches over both
builds, with 151 of the 152 tests passing (the failure is listed in the
README's known issues). The exclusions were committed while the run was
going, so that run still counts their 30 lines and 304 branches as missed.
Removed from the same data, they leave 98.9% of the lines and 96.6% of the
branches.

.. list-table::
   :header-rows: 1

   * - Unit (``rtl/``)
     - Lines
     - Branches
   * - Register file and job queue (``regs``)
     - 98.0% of 293
     - 97.4% of 545
   * - Tone generator (``tone``)
     - 100% of 359
     - 100% of 216
   * - Sweep sequencer (``sweep``)
     - 96.4% of 557
     - 95.7% of 1,194
   * - Demodulator (``demod``)
     - 100% of 181
     - 100% of 388
   * - Normalizer (``norm``)
     - 100% of 273
     - 100% of 1,037
   * - Derivative filter and dip detector (``dip``)
     - 100% of 615
     - 99.7% of 2,834
   * - Bin assigner (``assign``)
     - 98.9% of 468
     - 87.9% of 1,982
   * - Tracking (``track``)
     - 97.2% of 287
     - 96.2% of 666
   * - Readout engine (``readout``)
     - 100% of 288
     - 100% of 656
   * - Feedback sequencer (``fbseq``)
     - 97.5% of 285
     - 97.0% of 660
   * - DMA engine (``dma``)
     - 99.8% of 401
     - 95.4% of 1,699
   * - Error monitor (``err``)
     - 100% of 190
     - 100% of 55
   * - FIFOs, RAM wrappers, pacer, fork (``common``)
     - 74.2% of 97
     - 72.1% of 1,083
   * - Package and top (``pkg``, ``lr_vna_top.sv``)
     - 91.1% of 45
     - 100% of 66

The largest areas left uncovered:

- RAM wrappers, macro geometry functions (25 lines). They run only at
  elaboration, and are now excluded.
- Sweep sequencer, reference plan of a re-search window in a divided
  search (10 lines). No test runs a search window with reference division.
- Feedback sequencer, a trigger wait marked free with a non-zero ring-down
  time (5 lines). No test reaches it.
- Sweep timer, a step with no settle cycles (4 lines). No test sets a
  settle of zero.
- ``lr_pkg``, the build functions (4 lines). They run only at elaboration,
  and are now excluded.
- Register file, the arms of the tone field read function (4 lines). The
  tone table is read back by ``test_review`` and ``test_track``, yet these
  lines show no count. We have not found why.
- Tracking, the candidate-drop rule, a record pass that ends on a slot
  outside the job, and the done state that only this pass enters (8 lines).
  The candidate-drop rule has no directed test, as listed below.
- Bin assigner (239 branches, 5 lines), mostly in the re-search window
  planner, such as a window offset below the start of the grid. We have not
  read every one of these branches.

The cover points of ``coverage.yml`` are sampled in every run but are not
yet merged or checked against a goal.

Not covered yet
---------------

- The pulse side beyond the refused job, and search re-search windows,
  have no top test, because the pulse side and the bin assigner are not
  built.
- Bin assignment has no top test of its own yet. Its ASSIGN records and
  tone table commits are checked by its unit testbench (*Bin assigner*),
  and the top search tests only pass through it with no design list.
- The tracking boundaries (drift equal to ``RETUNE_THRESHOLD`` or
  ``CAPTURE_RANGE``), the candidate-drop rule and a halt during the TRACK
  records themselves have no directed test.

The ``test_track`` tests compute every decision from the DIP and SEGMENT
records of the job with the rules of *Interface specification*, section
*Tracking decisions*, written out again in the test. The candidates
themselves are checked by the dip detector's own tests, and the scenario
checks that each outcome is the one its feedline was built for.

Planned tests for the parts not built yet
-----------------------------------------

These cases come from the review of the plan. Each rule is in *Interface
specification*, in section *Rules for the parts not built yet* or in the
section of its unit, and each case becomes a directed top test when its
unit is built.

- Retune with a loop delay of 500 ns and a drift of 500 kHz: after the
  commit the state mask of the next shots matches the model. The angle
  correction itself is checked by ``test_track`` HoldAndRetune.
- A sequence job that waits 20 us between two measurements: no sweep tone
  sounds outside the intervals the program marks free, none sounds within
  the ring-down time before such an interval ends, and the second readout
  integral matches the model with no sweep leakage.
- A window re-search that starts in sub-band 0 of a comb with K = 4 and
  P = 128 and crosses into sub-band 1: every point is divided by the
  reference entry of its own grid position, and the window is clipped to
  the recorded span.
- A play of 600 cycles with an acquisition that ends at cycle 440, and a
  play with no acquisition: the slot stays busy until the play ends, a
  waiting commit takes effect only then, and sweep tones stay muted until
  then and no longer.
- A track job and a host tone commit of the same slot in the same cycle:
  the host's whole entry becomes active.
