# Lurio-VNA

Version 1.1: release 1.0 and the circle fit of track jobs.

Lurio-VNA is a multiplexed superconducting-qubit readout subsystem in
SystemVerilog. It sweeps tones across a feedline, measures each resonator's
transmission, normalizes it against a through reference and finds the
resonance dips, assigns the resonators to tone slots, tracks their drift,
and runs multiplexed readout with state discrimination and conditional
feedback. The large build has 16 tone slots over a 384 MS/s complex
baseband (four samples per cycle), the small build 8 slots at 192 MS/s (two
samples per cycle), both on one 96 MHz clock. The host programs it through
an APB4 target, and an AXI4 manager moves reference traces and records.

```
  APB4 --> lr_regs: registers, job queue and dispatcher, tone table, status, irq
              |
              | sweep jobs
              v
  +------------------------------------------------------------------------+
  |  lr_sweep_seq ---- tones ----> lr_tone_gen -----------------> DAC I/Q   |
  |  segments, retries                 | phasors                           |
  |  segment buffer   <--- dumps --- lr_demod <---------------- ADC I/Q    |
  |       |                                                                |
  |       | points                                                         |
  |       v                                                                |
  |  lr_normalizer --> lr_deriv_filter --> lr_dip_detect --> lr_cand_record |
  |       |                                      |                         |
  |       | z1              candidates           v                         |
  |       |         re-search windows <---- lr_bin_assign (search),        |
  |       v                                 lr_track (track)               |
  |  lr_circle_fit --- FIT results ------>  ASSIGN / TRACK / FIT records,  |
  |  window banks, fit                      tone table commits             |
  +------------------------------------------------------------------------+
  lr_fb_seq: pulse jobs, program memory, triggers, quiet time for the sweep
     | plays and acquisitions
     v
  lr_readout: envelopes to lr_tone_gen, weighted windows in lr_demod,
              discriminator, fb_mask, shot records to the readout ring
  lr_err_mon: segment verdicts, watchdog, error and done records
  lr_dma: reference prefetch, trace / report / readout rings ----> AXI4
```

## Features

- Single-tone and comb searches of up to 1,024 points per slot, with settle,
  dwell up to 4,096 samples and up to 16 power-of-two repeats. A comb
  descriptor off the integrate-and-dump null grid is refused.
- Reset values that make a search with no register written an unattended
  search of a feedline with no design list: thresholds from the measured
  noise and a minimum tone spacing of 2^24. A design-list search is refused
  while its tolerance is zero.
- Bin assignment of a search: candidates sorted as they arrive, matching
  to an expected count or a design list within a tolerance, minimum tone
  spacing, slot assignment from the job's mask, missing, extra and merged
  resonances flagged, one re-search window for each missing design
  frequency, ASSIGN records and whole tone table commits with the
  discriminator angle corrected for the frequency change.
- Track jobs: one centred single-tone window of up to 512 points per slot,
  measured one slot at a time, then retune, hold or lost per slot, with one
  wide re-search for a lost slot, one re-measure after an LO unlock, a
  TRACK record per slot and a whole-entry commit with the corrected angle.
- Circle fit of track jobs: a track job with the fit bit also fits every
  window it measures to the notch resonator model and writes one FIT record
  per slot after its TRACK records, with the loaded Q, the coupling Q and
  its asymmetry angle, the internal Q, a refined resonance frequency, the
  fitted circle and a status for every reason a value may not be trusted.
  Both sidebands and downward steps, the RF frequency from the shadowed
  `LO_FREQ` register, and the fit of a window of `N` points done within
  `4 N + 512` cycles of its last point, in the unit `lr_circle_fit` with two
  window banks on 1,024 x 64 SRAM macros.
- Re-search windows in the sweep sequencer: single-tone windows that walk
  the grid of the job's own sweep with their own repeats, clipped to the
  recorded span in a search, each point divided by its own reference entry.
- Phase-continuous NCOs with a quarter-wave table and first-order
  correction, per-slot amplitude, retry attenuation on the full-precision
  product, saturating sum and DAC clip detection.
- Coherent demodulation into 50-bit accumulators, block floating point
  points, and flags for ADC overrange, DAC clip (over the step's own beats
  on the DAC port), missing ADC beats and LO unlock.
- Segments of 16 steps with recovery: a clipped segment is measured again
  6 dB lower up to three times, an unlocked one after relock, one with a
  missing beat once more. Every point leaves once, measured or flagged.
- Cable-delay removal by CORDIC rotation, division by the through reference
  with a clamp for near-zero entries, and CORDIC magnitude.
- Savitzky-Golay derivative of 5 to 15 taps, dip detection with hysteresis,
  prominence and half-depth width, sub-step interpolation, edge candidates
  (also for a dip before the first derivative point), a stitch pass across
  comb sub-band boundaries that reports a dip on the boundary once, and the
  slot's measured noise level in every DIP record.
- Readout jobs that repeat one play and one acquisition at a fixed shot
  period, and sequence jobs that run a program of up to 256 instructions:
  play, acquire, wait on cycles, a trigger or a result, branch on the state
  mask, trigger out, loops four deep and end, one instruction per cycle.
- Readout engine: envelope and weight memories of 1,024 rows per slot,
  whose host loads are never lost to a row read,
  plays scaled by the tone table amplitude, weighted integration, a
  rotate-and-threshold discriminator on every slot with the angle and
  threshold captured at the start of the acquisition, the feedback mask 14
  cycles after the window, and shot records.
- Sweep tones sound beside a pulse job only in waits and shot gaps that it
  marks free, and stop a programmable ring-down time before they end. A
  committed tone entry becomes active at its slot's pulse boundary.
- AXI4 DMA with three rings, pad records at the ring end, sequence numbers,
  a head that moves only after OKAY responses, per-side abort on SLVERR or
  DECERR, and a bus timeout.
- One error record and one done record per job, a watchdog, host abort and
  queue flush, program errors of the sequencer, per-side status registers
  and an interrupt. A halted job ends only once its units are idle, so no
  tone-table commit of a job lands after its done record.

## Changes after release 1.1

These corrections are on the main branch and are not yet part of a
release.

- The clip flag of a sweep step covers only the step's own beats, from
  `D_TONE` cycles after its first settle cycle to its last integrated beat
  (*Interface specification*, the `dac_clip` flag, and *Sample path*).
  Before, its first 8 beats were those of the step before it, so a retry's
  first step carried the clip of the louder attempt before it, and a comb
  that clips only at attenuations 0 to 2 was released clipped at 3.
- A re-search window is placed by the distance along the sweep, modulo
  2^32 and negated for a downward step (*Interface specification*, section
  *Window re-search*). Before, every window of a downward sweep, or of a
  design word beyond 2^31 from the start, sat at grid points 0 to 63.
  With a step of 0, a design word less than half a turn above the start
  (modulo 2^32) gives the last grid index and any other word gives 0,
  whatever their signed values.
- After a reset of exactly one cycle the DAC samples are zero, as
  *Sample path* gives. Before, the first beat after such a reset carried
  the last sample from before it, with `dac_valid` low.
- The specification states the halt of a refused sweep-side job (14 +
  `NUM_SLOTS` cycles after its start), an abort after a pulse job's `END`
  up to its error record, the tone entry a search commit keeps, the cause
  bits of the first program error only, and the least `lo_lock` drop that
  is seen. The design already behaved so.
- Bound checkers no longer fire on legal input after a reset of one cycle,
  at a wait that ends at program address 255, with 32 reference beats in
  flight at a halt, or on a verdict acknowledge in the cycle after a halt.
- Every unit is laid out with port budgets that compose across the unit
  boundaries (*Layout*, section *Port budgets*), and
  `make synth` fails on negative or unreadable slack.

| Run | Commit | Outcome |
| --- | --- | --- |
| `make synth` | 7dc2330 | met at 96 MHz: +0.32 ns, 1,977,110 cells (large), and +0.75 ns, 1,027,023 cells (small), no failing endpoint. Synthesis's own layout estimate misses its 7.0 ns build period by 0.47 ns (large) and 0.27 ns (small) |
| `make pnr-UNIT`, every unit of both builds on the port budgets | 92cac8f to 2bddcb0, each with the files of its unit at 2bddcb0 (*Layout*, section *Results*) | 30 layouts, every net routed and no DRC violation in the 29 that reached a routed layout, every routed netlist proved equal. 27 meet setup and hold at both corners; the register file misses (small build setup -0.041 ns and fast hold -0.010 ns, large build not routed: 1,332 router violations) and so does the large readout engine (setup -0.032 ns, best attempt -0.005 ns) (*Known issues*) |
| `.ci/run` | 2bddcb0 | passed in 22 minutes 28 seconds on a fresh clone with `JOBS=6`, `CI=true` and an empty `HOME`, while layouts took the other cores: 600 items (597 passed, 3 expected failures) in 1,077 s, 36 mutant rows accepted (30 killed, 4 recorded proofs, 2 waived) in 71 s, coverage subset of 61 items 95.3% of lines, 96.7% of branches, 160 of 166 bins with the 6 listed ones missed, in 174 s, 31 proof tasks as expected in 234 s beside the simulations. A run on two cores was not made (*CI time*) |

## Release 1.1

Release 1.1 adds the circle fit of track jobs (*Features*) to release 1.0,
with its cover points and random tests, and the pipeline cuts that bring
the whole block back within the clock in synthesis: the fitter's sequencer,
the register file's decode, the error monitor's counts and the readout
memories' address decode. Its figures were measured on the release tree,
commit b8327cd, or on the commit a figure names. The commits after
b8327cd change the documents, the coverage subset and the table of
Verilator run times only. No design or test file changed after b8327cd.
`make regress` and the two-core `.ci/run` ran on 5c64a89, which holds
b8327cd's design and tests and the coverage subset of release 1.1. Its
layouts were taken on the former port constraints (*Layout*, section
*Results on the former constraints*), which did not compose across the
unit boundaries.

Changes of behaviour against release 1.0:

- The tracking rule reads the step word as signed, so a track job with a
  downward step retunes to the right frequency (*Interface specification*,
  section *Tracking decisions*). The released tracker multiplied the
  candidate's fraction by the unsigned step.
- The same section now states that a loss by a second unlock is final,
  with no wide re-search. The released tracker already behaved so, and the
  testbench's tracking model now agrees with it.
- The register file decodes an APB access in its setup cycle. Every legal
  APB access answers as before, cycle for cycle. An access phase with no
  setup cycle before it, which APB does not allow, is answered from the
  previous cycle's decode.

| Run | Commit | Outcome |
| --- | --- | --- |
| `make synth` | b8327cd | met at 96 MHz: +0.21 ns (large), +0.63 ns (small), no failing endpoint |
| `make pnr-UNIT`, the units the fit or its closure changed, both builds | c712356, 4acdc2e, db1ea3b, 20330a0 and e6188ce, each with the release tree's files of its unit | 12 layouts (circle fitter, register file, error monitor, readout engine, normalizer and sweep sequencer): every net routed, no DRC violation, no negative setup or hold slack at either corner, every routed netlist proved equal to its RTL, the circle fitter's by a second run of its check with four threads (*Known issues*) |
| `.ci/run` on two cores | 5c64a89 | passed in 50 minutes 54 seconds on a fresh clone, package installs included: 542 items (539 passed, 3 expected failures) in 2,297 s, 36 mutant rows accepted (30 killed, 4 recorded proofs, 2 waived) in 190 s, coverage subset of 61 items 95.3% of lines, 96.7% of branches, 160 of 166 bins with the 6 listed ones missed, in 523 s, every proof task as expected in 503 s beside the simulations (*CI time*). An earlier run on 37f8ff0 failed in `make coverage` on a stale subset |
| `make regress` | 5c64a89 | passed as one command on a fresh clone in 36 minutes (`JOBS=6`, `TIMEOUT_SCALE=3`): 588 items under the simulator (579 passed, 9 expected failures), then every item under Verilator (the same outcome): 96.2% of 5,696 lines, 96.9% of 20,007 branches, 160 of 166 cover point bins with the 6 listed ones missed |
| `make coverage COVERAGE_TESTS=`, every item under Verilator, and the subset chosen again | 0099079 | 586 items (577 passed, 9 expected failures): 96.2% of lines, 96.9% of branches, 160 of 166 cover point bins with the 6 unreachable ones listed. Subset of 58 items |
| `make gates BUILD=1` | b8327cd | 1,027,115 cells: every control output known after reset, the register test passed |

## Release 1.0

Release 1.0 holds every feature listed above. Its figures were measured on
the release tree, commit cfe8041, or on the later commit a figure names.
The commits after cfe8041 change the documents, the coverage subset, one
mutant row's line number and the normalizer's bound checker with a unit
test of its own. No design file changed after cfe8041.

| Run | Commit | Outcome |
| --- | --- | --- |
| `make regress` | cfe8041 | 477 items under the simulator: 468 passed, 9 expected failures. Coverage of every item: 99.3% of lines, 96.4% of branches, 144 of 149 cover point bins, one item failed on a false alarm of the normalizer's checker, fixed in b71cbe5 and run again alone (*Measured results*) |
| `make coverage` with the subset chosen again | cfe8041 | 67 items: 98.3% of lines, 96.9% of branches, 144 of 149 bins |
| `.ci/run` on two cores | 79185e3 | passed in 67 minutes 47 seconds: 441 items (438 passed, 3 expected failures), 30 mutant rows accepted, coverage subset 98.3% of lines and 96.9% of branches with 144 of 149 bins, 24 proof tasks decided as expected (*CI time*) |
| `make pnr-UNIT`, 28 unit layouts | cfe8041 and three earlier commits with the same files of each unit | every net routed, no DRC violation, no negative setup or hold slack at either corner, every routed netlist proved equal to its RTL |
| `make synth` | cfe8041 | met at 96 MHz: +0.28 ns (large), +0.79 ns (small) |
| `make gates BUILD=1` | cfe8041 | every control output known after reset, the register test passed |
| `make gates BUILD=0` | cfe8041 | stopped at a 16 GiB memory limit, not shown |

The figures in full are in *Measured results*, and what is missed or not
shown is in *Known issues*.

## Documents

The design is described in `doc/`: `interface.rst` (ports, descriptors,
records and rings, and the circle fit), `registers.rst` (register map), one
note per unit (`circle_fit.rst` for the circle fitter),
`testplan.rst`, `formal.rst` and `design_review.rst`. Software uses
`include/lr_vna_regs.h`. The tools each step uses, and their versions, are
listed in `tools/README.rst`.

## Building and testing

CI runs `.ci/run`, which installs the system and Python packages it uses
and then runs, with `JOBS` set to the number of cores unless given:

```
make -k -j$JOBS lint elab
make -k formal > build/formal-ci.log 2>&1 &
make -k test
make -k mutants
make -k coverage
wait
```

The proofs run beside the simulations. They take about 16 minutes of
processor time, most of it in the sweep sequencer's tasks. The script fails
if any target fails, prints the time of each target, and ends with the line
`N passed, N failed` of `make test`.

`make lint` runs Verilator and slang on both builds, `make elab` checks that
synthesis reads the design with no latch, loop, undriven or multiply driven
net, `make test` runs the per-landing set of unit and top-level tests under
pytest, and `make formal` runs the proofs. The per-landing set leaves out
the repeats of a measurement that is already in it, which the patterns of
`dv/regress.txt` mark `regress` (*Test plan*, section *Per-landing set and
full regression*). `make regress` runs every item of both builds under the
simulator and then the coverage run of every item under Verilator. It is
not part of CI.

`make mutants` applies each deliberate test bug of `dv/mutants/mutants.tsv`
to its own copy of the tree and runs only the pytest item named in its row.
Every pytest run in `dv/` writes pytest's own outcome of each item to
`item.txt` in the item's folder under `build/test/`, together with the
simulator. `make mutants` runs after `make test`, because it takes the
unchanged tree's outcome of each item from these records. Where a record is
missing, older than a source or from another simulator, it runs the item
again on an unchanged copy. A mutant is killed only when pytest reports the
item failed, after a failing simulation (the testbenches' cycle watchdogs
included) or a failing check in Python. A build error, the wall-clock limit
and a failure before any simulation are no kill and fail the target. A
surviving mutant is accepted when its equivalence proof is recorded as
passed in `formal/mutants/proofs.tsv`, or when it is one of the two waived
in `dv/mutants/waivers.tsv`. The target takes the recorded proof results,
because one proof runs for over an hour, and `make mutant-proofs` runs
every recorded proof again. A row whose item does not pass on the unchanged
tree fails the target, with its outcome and where it came from. Where
`make test` failed that item, both targets fail.

`make coverage` runs the items of `scripts/coverage_subset.txt` under
Verilator for line and branch coverage, and checks the cover points against
their goals and against the bins of `scripts/coverage_reached.tsv`
(*Test plan*, section *Line and branch coverage*). Both files are written
by `scripts/coverage_subset.py` from the data of a full coverage run. To
choose them again after `make regress`:

```
python3 scripts/coverage_subset.py build/coverage --log build/coverage/pytest.log \
  --durations build/coverage/durations.txt
cp build/coverage/durations.txt dv/durations-verilator.txt
```

Python packages are listed in `dv/requirements.txt`. Another target is
`make synth`.

Every target takes `JOBS` (the number of cores by default). The tests run
on that many pytest-xdist workers, longest first, in the order of the
expected durations in `dv/durations.txt`. A run under `SIM=verilator`
takes `dv/durations-verilator.txt` instead. Each worker gets one long and
one short test at the start and one test at a time after that, because a
long test queued behind another on a busy worker would set the wall time.
The tables only order the run. Tests missing from them count as 60
seconds, and `make test PYTEST_ARGS=--write-durations=durations.txt` merges
the times of a run into `dv/durations.txt`. `make coverage` writes the
times of its own run to `build/coverage/durations.txt`. The formal proofs
run side by side and share the `JOBS` slots through make's job server.

## Measured results

Every figure below was measured on this repository by the make target
named with it, on the release tree (commit cfe8041, or the commit a row
names). The figures of simulations were read from the logs of one
`make regress` on cfe8041, which runs every item of `make test` and every
repeat. The targets are the requirements' figures.

| Measure | Target | Result | Target run |
| --- | --- | --- | --- |
| Dip frequency within 0.1 step of the floating-point model | 95% of cases | 100% (48 of 48 dips at the top per build in 12 one-sweep items, 313 and 309 in the dip detector's own test) | `make regress` (`test_targets` DipTargetsSweep1 to 12, `tests/dip_detect`) |
| Dips found, 3 dB above the noise | 98% | missed: 17.5% (large) and 15.5% (small) of dips whose depth is 3 dB above the RMS magnitude noise of one point, with thresholds from the noise set for such dips | `make regress` (`tests/dip_detect`, detection_near_noise) |
| False detections, 3 dB above the noise | 1% or fewer | missed: 92.0% of candidates in both builds | `make regress` (`tests/dip_detect`, detection_near_noise) |
| Dips 20 dB above the noise, reset thresholds from the noise | 98% found, 1% false (the requirement's figures, applied here) | 627 of 629 found with none false (large), 632 of 632 with 2 of 634 false (small) | `make regress` (`tests/dip_detect`, detection_row 20) |
| Dips 6 and 10 dB above the noise, reset thresholds from the noise | as above | missed: 0 and 0.6% found (large), 0 and 1.6% (small), because the reset prominence multiple is about 6.8 times the noise of one point | `make regress` (`tests/dip_detect`, detection_row 6 and 10) |
| Same thresholds across noise levels spanning 20 dB, dips 20 dB or more above the noise | every dip, no false candidate | 346 of 346 (large) and 397 of 397 (small) found, none false, bit for bit against the model. At the top every dip of both builds is found with no false candidate, bit for bit | `make regress` (`tests/dip_detect` noise_thresholds, `test_unattended` NoiseLevelsSpan20dB) |
| Dip on a comb sub-band boundary reported exactly once | every dip | 81 of 81 (large) and 45 of 45 (small) dips at -4 to +4 steps around the split of every inner boundary, each within 0.1 step of the float model. In 64-point sub-bands, 54 of 54 (large) and 45 of 45 (small) dips from step 24 to 34, and at the top 16 of 16 and 8 of 8 dips from step 26.3 to 33.3 | `make regress` (`tests/dip_detect`, comb_split_offsets and comb_split_short_sub_bands, `test_comb_split` DipsBeforeSplit) |
| Normalization error over 60 dB | 0.05 dB and 0.2 degrees | 0.0001 dB and 0.0070 degrees at the top, 0.00017 dB and 0.0070 degrees in the normalizer's own test | `make regress` (`test_targets` NormalizationTarget, `tests/normalizer`) |
| Clipped segment recovery | within three retries | joins its neighbours within the normalization target | `make regress` (`test_corners` ClippedSegmentJoinsNeighbours) |
| Tracking retune drops no pulse on another tone | no pulse dropped | no pulse dropped or altered. With the retune's own commit landing during the shots, 150 pulses on 15 other slots (large) and 70 on 7 (small) of a readout job on every slot, and 24 pulses on 3 other slots (both builds), match the pulse model on every DAC beat | `make regress` (`test_track_limits` TrackBesidePulsesEverySlot, TrackRetuneBesideReadout) |
| Feedback latency | 24 cycles | 14 cycles from the last ADC beat of the window to `fb_valid`, both builds | `make regress` (`test_pulse` FeedbackLatency, `test_readout`) |
| Setup slack at 96 MHz, slow corner, after synthesis | no negative slack | met: +0.28 ns (large) and +0.79 ns (small), no failing endpoint, on the release tree (cfe8041). Static timing of the unplaced netlist with ideal clocks, the netlist built for a 7.0 ns period and the clock in the constraints unchanged. The large build's worst path runs through the normalizer's reciprocal error product, the small build's through a readout rotator's sine product | `make synth` |
| Cells after synthesis | none given | 1,851,792 (large), 910,066 (small), on the release tree | `make synth` |
| Unit layouts: every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | every unit of both builds | met: all 28 unit layouts (13 units and the top's glue, both builds, full size) pass every figure (table below), on the release tree's files of each unit. Least margins: setup +0.915 ns (small DMA engine, slow corner), hold +0.092 ns (large demodulator, fast corner). Each unit was run by its own make call on one of four commits whose files of that unit equal the release tree's, so `make pnr` was not run as one command (*Layout*, section *Results*) | `make pnr-UNIT` |
| Routed netlist equal to its RTL | every unit | 28 of 28 proved equal (exit 0) | `make pnr-UNIT` |
| Synthesized netlist from X | every control output known after reset, one top-level test passes | small build, on the netlist of the release tree (cfe8041): all 13 control outputs known on each of the 200 cycles after reset, and the top-level register test passed. Large build tried once on the same tree: both tests were stopped at a memory limit of 16 GiB set for the run, the reset test at 84 ns of simulated time (just after reset) and the register test at 568 ns, so the large build is not shown | `make gates BUILD=1`, `make gates BUILD=0` |
| Formal proofs | every proof decided | 24 tasks decided as expected: tone phase continuity, pacer spacing, FIFO order, fork, record merge, the bin assigner's slot ownership at 8 and 16 slots and the sweep sequencer's point fate (no point lost, repeated, reordered or released with stale data across retries, segments, halts, track windows and re-search windows, on a track job of 2 slots, a single-tone search and a 64-point comb over 2 slots) proved unboundedly, and seven reachability tasks that reach their goal (*Formal proofs*). The bin assigner's ownership proof assumes the error monitor's end rule on its `idle` output (*Known issues*). In the two-core run of `.ci/run` on cfe8041 (*CI time*) the proofs took 13 minutes beside the simulations | `make formal` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 30 rows, one to six per unit, deliberate test bugs applied to copies, each run against one pytest item and judged by pytest's own outcome of it. In the two-core run of `.ci/run` on 79185e3, 24 rows were killed, m003, m012, m017 and m026 were accepted on their recorded passing proofs (eqy, and Yosys induction for m012), and m004 and m029 survived waived with reasons. None was skipped, timed out or gone. The target took 248 seconds with 2 jobs after `make test` (*Test plan*, section *Mutants*) | `make mutants` |
| Line and branch coverage of the RTL (checkers and SRAM models left out) | 90% of lines and of branches | every item on cfe8041 (`make regress`): 99.3% of 4,494 lines and 96.4% of 16,201 branches over both builds, with the one failed item above. CI's subset of 67 items, chosen again from that run by `scripts/coverage_subset.py`: 98.3% of 4,484 lines and 96.9% of 11,309 branches, measured by `make coverage` on cfe8041 with the new subset (*Test plan*, section *Line and branch coverage*) | `make regress`, `make coverage` |
| Cover points of the test plan | every bin at its goal | 144 of 149 bins at their goal and the 5 unreachable ones listed with reasons, none failing, both over every item and in the subset, on cfe8041. The subset must reach every bin that the run of every item reached | `make regress`, `make coverage` |

The circle fit's figures of release 1.1 were read from the simulator's logs
of `make test` in the two-core CI run on 37f8ff0, whose design and tests
are those of the release tree b8327cd, unless a row names another run. Its
targets are those of *Interface specification*, section *Fit accuracy*.

| Measure | Target | Result | Target run |
| --- | --- | --- | --- |
| Fit against the double-precision fit of the same point words | `f0` 0.01 step, `Ql` and `\|Qc\|` 0.1%, `d` 0.03%, `phi` 0.02 degrees, `1/Qi` 0.001 / `Ql` | 150 windows per build, largest errors: `f0` 2.9e-5 step, `Ql` 1.6e-5, `\|Qc\|` 4.5e-5, `d` 3.3e-5, `phi` 0.0029 degrees, `1/Qi` 2.9e-5 / `Ql` | `make test` (`tests/circle_fit` target_model) |
| Fit against the seeded resonator, no noise | `Ql` and `\|Qc\|` 1%, `f0` 0.02 linewidth | 150 windows per build: `Ql` 0.57%, `\|Qc\|` 0.56%, `f0` 0.0015 linewidth | `make test` (`tests/circle_fit` target_seeded) |
| Fit against the seeded resonator, 0.1% noise | `Ql` and `\|Qc\|` within 2% on 95% of cases | 201 of 201 cases per build (95th percentile 0.78% large and 0.79% small, largest 1.59%). The least-squares notch fit of the same points: 201 of 201, 95th percentile 0.30% | `make test` (`tests/circle_fit` target_noise) |
| Delay-removed point `z1` against double precision | 0.005 dB and 0.02 degrees | 0.000005 dB and 0.0070 degrees over 9,796 and 9,803 words | `make test` (`tests/normalizer` test_delay_bound) |
| End of a fit after its window's last point | `4 N + 512` cycles | `3 N + 463`: 559 cycles at `N` 32 and 3,535 at 1,024, both builds | `make test` (`tests/circle_fit` fit_latency) |
| Fit job's extra time over the same track job | `4 N + 512 + T_FIT` | 581 (large) and 589 (small) cycles against a bound of 794 (`N` 64, 2 slots) | `make test` (`test_fit` FitExtraTime) |
| Line and branch coverage with the circle fitter (checkers and SRAM models left out) | 90% of lines and of branches | every item under Verilator on 0099079: 577 passed, 9 expected failures, 96.2% of 5,696 lines and 96.9% of 20,007 branches, 160 of 166 cover point bins with the 6 listed ones missed. The subset chosen again from that run: 58 items, 95.3% of lines and 96.8% of branches by the script's count (*CI time* for its own run) | `make coverage COVERAGE_TESTS=` (the coverage half of `make regress`) |
| Circle fit store: bank ownership, one result per stored window, none after a halt, acceptance bound | every proof decided | proved unboundedly with banks of 4 and 8 entries and 2 slots, the datapath replaced by a free stand-in, with five reachability tasks reaching their goals (*Formal proofs*, section *Circle fit window store*). In the two-core CI run on 37f8ff0 every proof task ended as expected in 779 seconds beside the simulations | `make formal` |
| Setup slack at 96 MHz, slow corner, after synthesis, with the circle fit | no negative slack | met on b8327cd: +0.21 ns, 1,980,306 cells (large), and +0.63 ns, 1,027,115 cells (small), no failing endpoint. The first attempt, before the pipeline cuts of release 1.1, missed by 0.66 and 0.57 ns (*Known issues*) | `make synth` |

The unit layouts of release 1.1, of every unit whose files the circle fit
or its closure changed, printed by `python3 syn/layout_table.py --markdown`
over the run folders (*Layout*, section *Release 1.1*, which names the
commit each unit ran on). Slack is in nanoseconds.

| Unit | Build | Cells | Die (um) | Unrouted / DRC | Setup slow | Hold slow | Setup fast | Hold fast | Equal to RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| normalizer | large | 75,379 and 7 SRAMs | 2809 x 1422 | 0 / 0 | +1.540 | +0.465 | +2.980 | +0.151 | yes |
| sweep_seq | large | 28,362 and 2 SRAMs | 1718 x 877 | 0 / 0 | +2.137 | +0.172 | +3.223 | +0.184 | yes |
| normalizer | small | 75,379 and 7 SRAMs | 2809 x 1422 | 0 / 0 | +1.540 | +0.465 | +2.980 | +0.151 | yes |
| sweep_seq | small | 19,739 and 2 SRAMs | 1551 x 793 | 0 / 0 | +2.086 | +0.112 | +3.204 | +0.187 | yes |
| err_mon | large | 4,149 | 394 x 394 | 0 / 0 | +2.300 | +0.539 | +3.289 | +0.197 | yes |
| err_mon | small | 4,220 | 394 x 394 | 0 / 0 | +2.301 | +0.543 | +3.293 | +0.194 | yes |
| regs | large | 72,980 | 1615 x 1615 | 0 / 0 | +2.375 | +0.581 | +3.323 | +0.174 | yes |
| regs | small | 56,667 | 1437 x 1437 | 0 / 0 | +1.840 | +0.646 | +3.107 | +0.171 | yes |
| readout | large | 398,579 and 32 SRAMs | 6536 x 3285 | 0 / 0 | +1.706 | +0.322 | +3.151 | +0.128 | yes |
| readout | small | 203,624 and 16 SRAMs | 4658 x 2347 | 0 / 0 | +1.483 | +0.272 | +2.986 | +0.062 | yes |
| circle_fit | large | 151,813 and 2 SRAMs | 3763 x 1899 | 0 / 0 | +3.136 | +0.441 | +5.526 | +0.175 | yes |
| circle_fit | small | 133,417 and 2 SRAMs | 3581 x 1808 | 0 / 0 | +3.330 | +0.391 | +5.652 | +0.160 | yes |

The tracker's layouts with the fit (`make pnr-track` on 5efa062, whose
tracker files are those of release 1.1) are in *Layout*, section *Circle
fit*. The other units keep their files of release 1.0, whose layouts
follow (*Layout*, section *Results*, which names the commit each unit ran
on). In this table the rows of the units laid out again stand for release
1.0 only. Slack is in nanoseconds. Every unit is
routed with no unrouted net and no DRC violation.

| Unit | Build | Cells | Die (um) | Setup slow | Hold slow | Setup fast | Hold fast | Equal to RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| err_mon | small | 4,194 | 398 x 398 | +2.310 | +0.527 | +3.297 | +0.194 | yes |
| err_mon | large | 4,223 | 398 x 398 | +2.303 | +0.549 | +3.290 | +0.196 | yes |
| fb_seq | small | 3,476 and 1 SRAM | 884 x 459 | +2.237 | +0.237 | +3.268 | +0.163 | yes |
| fb_seq | large | 3,772 and 1 SRAM | 888 x 461 | +2.045 | +0.263 | +3.277 | +0.175 | yes |
| top_glue | small | 1,087 | 135 x 135 | +2.183 | +0.493 | +3.251 | +0.204 | yes |
| top_glue | large | 1,087 | 135 x 135 | +2.183 | +0.493 | +3.251 | +0.204 | yes |
| track | small | 24,757 | 971 x 971 | +2.143 | +0.387 | +3.239 | +0.184 | yes |
| track | large | 37,428 | 1186 x 1186 | +1.728 | +0.364 | +3.063 | +0.178 | yes |
| sweep_seq | small | 19,735 and 2 SRAMs | 1551 x 793 | +1.698 | +0.167 | +3.042 | +0.184 | yes |
| sweep_seq | large | 27,980 and 2 SRAMs | 1719 x 877 | +2.073 | +0.255 | +3.205 | +0.179 | yes |
| regs | small | 56,492 | 1409 x 1409 | +1.874 | +0.567 | +3.124 | +0.166 | yes |
| regs | large | 70,401 | 1585 x 1585 | +1.358 | +0.531 | +2.903 | +0.173 | yes |
| dma | small | 76,219 | 1695 x 1695 | +0.915 | +0.514 | +2.757 | +0.191 | yes |
| dma | large | 76,234 | 1697 x 1697 | +0.970 | +0.492 | +2.759 | +0.177 | yes |
| normalizer | small | 75,198 and 7 SRAMs | 2807 x 1421 | +1.601 | +0.424 | +3.004 | +0.133 | yes |
| normalizer | large | 75,198 and 7 SRAMs | 2807 x 1421 | +1.601 | +0.424 | +3.004 | +0.133 | yes |
| tone_gen | small | 113,917 | 2011 x 2011 | +3.776 | +0.489 | +5.803 | +0.168 | yes |
| tone_gen | large | 452,798 | 3969 x 3969 | +2.514 | +0.414 | +5.219 | +0.117 | yes |
| readout | small | 202,752 and 16 SRAMs | 4649 x 2342 | +2.203 | +0.421 | +3.291 | +0.164 | yes |
| readout | large | 398,243 and 32 SRAMs | 6538 x 3287 | +1.509 | +0.393 | +2.950 | +0.093 | yes |
| demod | small | 164,333 | 2419 x 2419 | +3.378 | +0.424 | +5.738 | +0.130 | yes |
| demod | large | 550,727 | 4380 x 4380 | +2.490 | +0.235 | +5.381 | +0.092 | yes |
| bin_assign | small | 117,603 | 2017 x 2017 | +1.177 | +0.364 | +3.369 | +0.177 | yes |
| bin_assign | large | 129,700 | 2099 x 2099 | +1.288 | +0.349 | +3.101 | +0.148 | yes |
| deriv_filter | small | 70,907 and 2 SRAMs | 2554 x 1294 | +1.434 | +0.206 | +2.931 | +0.159 | yes |
| deriv_filter | large | 98,151 and 4 SRAMs | 3101 x 1568 | +1.541 | +0.439 | +2.967 | +0.138 | yes |
| dip_detect | small | 170,564 | 2569 x 2569 | +1.621 | +0.374 | +3.017 | +0.170 | yes |
| dip_detect | large | 243,552 | 3071 x 3071 | +1.544 | +0.354 | +3.028 | +0.161 | yes |

`make test` runs the 441 pytest items of the per-landing set (both
builds), and `make regress` 477 items: those and the 36 repeats of
`dv/regress.txt`. One `make regress` ran as one command on a fresh clone of
cfe8041, with `JOBS=4` on six cores shared with unit layouts and
`TIMEOUT_SCALE=2`, in 73 minutes. Under the simulator 468 items passed and
9 failed as expected (the near-noise detection, the 6 and 10 dB detection
rows and the level beside deep dips of the dip detector's test, each of
both builds, and `test_unattended` NoiseLevelsSpan20dB of the small build,
listed in *Test plan*, section *Known failures*). The coverage run of every
item under Verilator then gave 467 passed, the same 9 expected failures and
one failure: `test_job_end` AbortAfterCause of the large build stopped on
the normalizer checker's clamp assertion, so the target failed. The
assertion was a false alarm of the checker, which compared the divisor's
clamp decision with the divide bit in cycles that held no point, after an
aborted job left a reference word below the clamp threshold on the
divisor's input (the default simulator starts that word at another random
value). The checker now follows the points themselves (commit b71cbe5,
*Normalizer*, section *Checker*), and the item was run again alone under
Verilator with coverage, together with the normalizer's unit test. The
full run's other figures are in the table above.

## CI time

On release 1.1 (5c64a89) a whole `.ci/run` on a fresh clone with two cores (`taskset -c 0,1`, `JOBS=2`, `CI=true`, empty `HOME`) passed in 50 minutes 54 seconds, while `make regress` took the other six cores: lint and elaboration 23 s, `make test` 2,297 s, `make mutants` 190 s, `make coverage` 523 s, and the proofs 503 s beside the simulations.

The requirements aim CI at half an hour once every unit runs at the top
level, and `.ci/run` must also finish within 100 minutes on two cores
(`JOBS=2`), because a run not done in 120 minutes does not land. CI runs
the per-landing set and the coverage subset only (*Test plan*, section
*Per-landing set and full regression*).

Two two-core runs were made on the release tree, each on a fresh clone with
`taskset -c 0,1`, `JOBS=2`, `CI=true` and an empty `HOME`, while unit
layouts, `make regress`, synthesis and gate-level runs took the other six
cores. The first, on cfe8041, failed in `make coverage` after 8 seconds,
because the coverage subset still named an item that had just moved to the
regress list, and took 59 minutes 47 seconds up to there. The subset was
then chosen again from the full run (*Measured results*), and the second
run, on 79185e3, passed in 67 minutes 47 seconds, package installs
included, which meets the 100-minute budget with the 5 minutes of room
asked for. Before these runs the large build's repeats of the dip
detector's four measurements and the second random scenario of seed 11
were moved to the regress list (*Test plan*, section *Per-landing set and
full regression*), because the earlier two-core run had met the budget by
under four minutes.

| Target | 2 cores, cfe8041 | 2 cores, 79185e3 |
| --- | --- | --- |
| `make -j lint elab` | 32 seconds | 32 seconds |
| `make test` | 54 minutes 33 seconds, 441 items (438 passed, 3 expected failures) | 51 minutes 7 seconds, 441 items (438 passed, 3 expected failures) |
| `make mutants` | 4 minutes 28 seconds, 30 rows (24 killed, 4 recorded proofs, 2 waived) | 4 minutes 8 seconds, the same |
| `make coverage` | failed after 8 seconds (subset named a regress item) | 11 minutes 55 seconds, 67 items: 98.3% of lines, 96.9% of branches, 144 of 149 cover point bins |
| `make formal` | 13 minutes, beside the simulations, 24 tasks as expected | 12 minutes 36 seconds, beside the simulations, 24 tasks as expected |
| whole `.ci/run` | failed after 59 minutes 47 seconds | passed in 67 minutes 47 seconds |

The eight-core figure of the half-hour aim comes from one run of `.ci/run`
on a fresh clone of an earlier tree (431 items), on this machine with
nothing else running, which passed in 26 minutes 42 seconds. It was not
measured again on the release tree.

With the circle fit, one `.ci/run` on a fresh clone of 96ae708 with
`JOBS=8`, `CI=true` and an empty `HOME`, on this machine with nothing else
running, took 13 minutes 28 seconds for its targets: lint and elaboration
13 seconds, `make test` 609 seconds (528 items, 525 passed and 3 expected
failures), `make mutants` 45 seconds, `make coverage` 141 seconds (95.2% of
lines, 96.7% of branches, 144 of 149 bins) and the proofs 167 seconds
beside the simulations. It failed in `make mutants` alone, on rows m019
and m022, whose lines had moved down by one in the register file and the
sweep sequencer. The table follows them now, and both rows were then run
again and killed. A second run on a fresh clone of 042a68c, which has the
table corrected, passed in 18 minutes 4 seconds for its targets while two
unit layouts ran beside it: `make test` 878 seconds (525 passed, 3
expected failures), `make mutants` 50 seconds (30 killed, 4 recorded
proofs, 2 waived), `make coverage` 144 seconds with the same figures, the
proofs 241 seconds. A third run, on a fresh clone of 7d2b828 with the
circle fit store's proof added, passed in 13 minutes 55 seconds for its
targets on the quiet machine: `make test` 634 seconds (525 passed, 3
expected failures), `make mutants` 47 seconds, `make coverage` 138 seconds
(95.2% of lines, 96.7% of branches, 144 of 149 bins), and 31 proof tasks
as expected in 225 seconds beside the simulations.

Two two-core runs were made with the circle fit, each on a fresh clone
with `taskset -c 0,1`, `JOBS=2`, `CI=true` and an empty `HOME`, while
layouts, synthesis and other simulations took the other six cores. The
first, on c712356 (before the pipeline cuts of release 1.1), passed in 54
minutes 51 seconds, package installs included: lint and elaboration 36
seconds, `make test` 2,484 seconds (525 passed, 3 expected failures),
`make mutants` 216 seconds, `make coverage` 548 seconds (95.2% of lines,
96.7% of branches, 144 of 149 bins) and the proofs 658 seconds beside the
simulations. The second, on 37f8ff0 with the design and tests of release
1.1, failed in `make coverage` after 4 seconds, because the subset, chosen
from a full run made before the further random fit seeds moved to the
regress list, named one of them. The other targets passed: lint and
elaboration 40 seconds, `make test` 2,817 seconds (542 items, 539 passed,
3 expected failures), `make mutants` 185 seconds (30 killed, 4 recorded
proofs, 2 waived) and 31 proof tasks as expected in 779 seconds beside the
simulations, 50 minutes 52 seconds in all up to the failure. The subset
was then chosen again from the same full run with the current regress list
(commit 5fe80ec), and `make coverage` alone on a fresh clone of it with
`taskset -c 0,1` and `JOBS=2` took 9 minutes 32 seconds and failed: 57 items passed with 1 expected
failure, 95.3% of lines and 96.7% of branches, but 3 bins that the full run
reached were missed (a downward step, the wide re-search event, a track
job ended by a host abort). Seed 8 of the random fit items reached them in
the full run, and its stimulus changed after that run. Three directed items
that reach them in the full run's data (`test_fit` FitDownwardStep and
FitHaltMidFit, `test_track` LostAndWide, small build) were added to the
subset by hand, and that subset has not been run by `make coverage`
before it landed. The whole two-core run would take about an hour by the
figures above, within the 100-minute budget, but it was not made again.

After release 1.1 the per-landing set grew to 600 items. One `.ci/run` on
a fresh clone of 2bddcb0 with `JOBS=6`, while unit layouts ran beside it,
passed in 22 minutes 28 seconds and used 137 minutes of processor time. A
two-core run was not made. By that processor time it would take about 70
minutes, an estimate, within the 100-minute budget but with less room than
release 1.1's 50 minutes 54 seconds. An earlier run on 2bddcb0's code
failed in `make coverage` alone, when the shared disk filled up during the
layouts, and that target passed on the same clone once space was freed.

Every pytest item runs under a wall-clock limit of 900 seconds (times
`TIMEOUT_SCALE`). Under Verilator on a machine at a load average of about
28, `test_track` LostAndWide of the large build and `test_targets`
MaximumDwellFullScale of the small one reached it, so a much slower or
busier machine can fail CI on time alone.

## Known issues

Each line is a feature not built, a missed target or a weakness, with its
reason.

- The circle fitter takes 151,813 cells in the large build and 133,417 in
  the small one after layout, well above the 30,000 to
  60,000 cells the plan estimated, and its sequencer's register file is in
  flops (32 words of 44 bits).
- The equivalence check of `make pnr-circle_fit` does not decide the large
  fitter with the two threads of `PNR_CORES=2`: it ended undecided (exit 2)
  at its budget of 3,600 seconds on the former constraints and again on the
  port budgets. `make pnr-circle_fit BUILD=0 PNR_CORES=4` proved the routed
  netlist of the same layout equal (*Layout*, section *Results*), and the
  small build's check passed with two threads in the same run that laid it
  out. The stage netlists that synthesis
  writes as hints instantiate the SRAM macros without defining them, so
  the check drops every stage and cannot pair the registers that synthesis
  merged or made constant. With the macros' stubs appended to each stage,
  trial runs of the fitter's large job with two threads ended equal in 185
  and 781 seconds, but one stalled for 21 minutes, so the make include
  does not append them yet.
- The circle fit's cover point for a FIT record with `no result` cannot
  be reached at the top and is listed as missed: FIT records are written
  only by a fit job that ends normally, and then every masked slot has a
  fitted window. The fitter's own testbench gives that status.
- The random fit items (`test_fit_random`) keep resonances away from window
  positions where the testbench's floating-point dip model and the
  detector can decide differently, because the model has no start window
  and reads a dip's history from the first point. A fault that shows only
  for a dip near a window's start is therefore not sought there.
- The fit has no accuracy target for its centre, radius, `|P|` and
  residual. The testbenches hold them to bounds of their own.

- The register file fails its layout on the port budgets in both builds,
  after two attempts each (*Layout*, section *Results*). Its registered
  outputs arrive at 0.15 and 0.2 of the period, and the hold repair must
  delay them past the receivers' 0.3 ns hold time without passing that
  arrival at the slow corner. The small build misses setup by 0.041 ns and
  fast-corner hold by 0.010 ns; in the large build the router stopped with
  1,332 violations at the die's edge, where the output pins take every
  track. A later arrival of about 0.3 needs a register in the normalizer's
  path from `job_desc` to its fork data first, and then every unit laid out
  again. `make pnr` therefore fails, and it has not been run as one
  command: each unit layout ran by its own `make pnr-UNIT` call.
- The readout engine of the large build fails setup at the slow corner on
  the port budgets after two attempts: by 0.005 ns with a hold target of
  0.2 ns, and by 0.032 ns with 0.1 ns and its commands arriving later, on
  a registered `tone_freq` output that carries over 1 ns of hold delay
  cells (*Layout*, section *Results*). Every other unit of both builds but
  the register file passes on the budgets.
- Synthesis meets the clock with little room in the large build (+0.32 ns,
  small build +0.75 ns, on 7dc2330), and its own layout estimate misses the
  7.0 ns build period by 0.47 ns (large, on the derivative filter's stitch
  path) and 0.27 ns (small, on a DMA ring's status count).
  Runs of nearly equal designs move by tenths of a nanosecond, and a path
  that synthesis finds out of reach relaxes the whole design: with the
  circle fit's first RTL it missed by 0.66 ns (large) and 0.57 ns (small)
  on paths the fit did not touch, and with the fitter's sequencer cut but
  not yet the readout memories' shared address decode, the large build
  missed by 0.77 ns on one unbuffered net to 16 envelope macros (synthesis
  sizes such a net for the buffers its own estimate counts, which the
  report does not). Until the dip detector's pipeline advance was
  registered, synthesis found the build period out of reach in both builds
  and built the whole design slow, giving -4.78 ns (large) and -4.88 ns
  (small): at the top level the advance compare drove tens of thousands of
  enables over the whole die.
- The sine tables' 8 by 8 slope product keeps a single stage, because the
  full treatment would add two cycles to the tone latency.
- The large build does not run from X at gate level on this machine. In
  one try on the release tree, each of its two tests grew to the 16 GiB
  memory limit set for the run and was stopped, the reset test at 84 ns of
  simulated time and the register test at 568 ns (27 minutes of wall
  time). A simulation of the small build's netlist takes about 9 GB and
  seven minutes per test. The gate-level runs start the clock 1 ns after
  time 0, so that the tie cells drive their constants before the SRAM
  models check their enables.
- The block is large (see the cell counts above), mostly the dip detector's
  history flops, the multipliers and pipeline registers. The history stays
  in flops because every point compares all 32 entries of its slot at once,
  which no RAM macro gives at one point per cycle.
- The detection target is missed on dips 3 dB above the noise (17.5% and
  15.5% found, 92% of candidates false, `tests/dip_detect`
  detection_near_noise, an expected failure). A dip 1.41 times the noise of
  one point deep gives even a filter matched to its shape a signal-to-noise
  ratio of only about 1.9 to 3.3 (calculated, not measured), so no
  threshold finds 98% of such dips with 1% false (*Dip detector*, section
  *Dips 3 dB above the noise*). With the reset thresholds from the noise,
  dips 6 and 10 dB above the noise are not found either (expected
  failures); 20 dB meets both figures.
- Deep dips raise the reported noise level: 1.20 to 1.39 times the expected
  level in the quietest search of `test_unattended` NoiseLevelsSpan20dB on
  the small build, and up to 1.30 times the level of the same noise without
  dips in `tests/dip_detect` level_beside_dips, against a bound of 1.25.
  Both stay in the suite as expected failures. The dips' flanks stay below
  the estimate's drop limit, and a hold-off tried in the model did not help.
- The bin assigner's slot ownership proof, at 8 and 16 slots, assumes the
  error monitor's end rule (a halted job ends only once 16 cycles have
  passed and the assigner's `idle` output is high). That the monitor keeps
  the rule, and that no tone-table commit of a sweep-side job lands after
  its `done` on the paths the harness leaves out (a second host abort, the
  late end at `2 W`), is asserted by bound checkers in simulation only
  (*Formal proofs*, section *What is not proved*).
- In noise mode a slot cannot arm in its first 26 points, so a dip there is
  found only by the start window, which needs twice the prominence
  threshold. A shallow dip within about four linewidths of a deep one is
  measured against the saddle between them, which the integer model showed
  missing 35 of 128 such dips at 12 to 30 points apart, as the rule
  defines.
- A dip whose minimum lies in the first `h` points of a slot's data is
  reported only as a start candidate at step `h-1`, with no fraction or
  width.
- A job ends without its end records (or with the error record only) when
  its ring or bus cannot take them: at twice its watchdog behind a bus that
  never answers with `BUS_TIMEOUT` 0 or a ring the host leaves full, at a
  second host abort, on a bus fault, on an AXI error to an end record, and
  with status 6 while its end-record ring has size 0. No record of such a
  job lands after its done. Records of a halted job already on the bus but
  not acknowledged are dropped.
- `MIN_SIZE` is twice the build's longest record whatever the job writes,
  so a readout ring needs 288 bytes in the large build even for two-word
  shot records.
- The planted trace packer fault (`tests/dma` planted) reaches the
  watchdog-at-normal-end case only because it measures the normal end on a
  first, noise-free search and reuses that count, and it allows the planted
  fault's own trace packer checker errors.
- A host commit in the same cycle as a sweep-side commit is tested only at
  the tone table's own level (`tests/regs` tone_table and its checker),
  because the top's ports do not show the cycle. A host commit in the cycle
  of a retune's commit is tested at the top (`test_pulse_limits`
  CommitMeetsRetune) by polling from reset with the same stimulus.
- A host load of the readout memories that meets a row read waits in the
  memory's loader as its one waiting word and is forwarded to reads of its
  row. One word is enough only because the register file refuses loads
  while a pulse job is active, which the loader's checker flags if broken.
  A word still waiting when reset asserts is dropped, which needs a read
  within a cycle of the load and does not happen with today's dispatcher.
  The top-level tests of a load in the cycle before a pulse job's dispatch
  (`test_load_dispatch`) also pass on the design before the fix, because
  at the top that load never meets a row read. The fault is shown by the
  memory's own test (`tests/readout_mem`), which fails on the old loader.
- The shot states across a retune's own commit are checked for a commit
  that lands between shots (`test_track_limits` TrackRetuneShotStates) and
  inside an acquisition of the retuned slot (TrackRetuneMidAcquisition).
  The second item aims its commit by shot spacing tuned on one run per
  build and fails, rather than passes, if a timing change moves the commit
  out of the window. A host commit with a new angle and threshold inside an
  acquisition is checked by `test_pulse` HostCommitMidAcquisition. Because
  an entry cannot change while its slot is busy, no test at the top can
  tell a threshold captured at the acquisition's start from one read at
  its comparison.
- Beside a pulse job that also plays the tracked slot, the testbench takes
  that slot's oscillator phase from the DAC port at each play rather than
  predicting it. The sweep side's words in muted cycles are not visible at
  the ports.
- The search and track jobs of the random pulse-side traffic
  (`test_pulse_limits` RandomTraffic) are checked for their end only,
  because the pulse model feeds their tones to the feedline at one fixed
  frequency.
- A sweep step's first beat is withheld when quiet time ends in its first
  cycle, because the pulse side gives no notice before a job starts. Only
  the sweep sequencer's bound checker sees the fault that this fixed.
- The feedback sequencer forms the next program address from the program
  SRAM's output and presents it to the SRAM in the same cycle, so that a
  taken branch costs no cycle. It was among the latest paths of
  synthesis's own estimate.
- The sweep sequencer's point proof is a safety proof at small sizes (2
  slots, 4 or 64 points, segments of 2 or 16 steps). It does not show that
  a sweep ends, and it leaves out the frequency words, segment records,
  reference plans and stream spacing, which the sequencer's checker covers
  in simulation. Its induction invariants name the sequencer's internal
  state, so a change to that state needs the harness updated.
- The job monitor of the testbench decides at a flush which queued jobs had
  started by replaying the dispatch from the pushes and the answered writes
  of done records. A job that ends without a done record (bus fault,
  second abort, the watchdog's second limit) leaves its side busy in that
  replay until its end is read from `RUN`, so a flush after it can drop a
  job that had started. An end near a flush that could belong to two jobs
  of the same tag is not sampled, and accesses driven by hand with
  `raw_access` pass the monitor by. A job end read from `RUN` and later
  collected from the ring as a done record is counted twice.
- 6 of the 166 cover point bins cannot be reached under the register map
  and the interface specification, and are listed with their reasons in
  `dv/cover_waivers.tsv`. The DAC clip point flag is reached on the large
  build only (`test_cover` DacClipEveryLevel).
- Each mutant row runs one pytest item, so a fault is tried on one build
  only. The dip detector's rows m005 and m008 survive on the small build
  and are killed on the large one.
- Some mutant rows name a line whose text stands more than once in its file
  (m019, m021, m022), so a row applies only at its recorded line, and an
  edit above it must be followed by hand.
- Mutant m004 (the reference delay chain built wider) and m029 (the readout
  memory's bank register loaded in idle cycles) are waived as equivalent by
  reasoning. The recorded proofs of m003, m012 and m026 were made on
  earlier trees and were not run again on this one (m012's after the ring
  changes was). m017's was made again on the register file's setup-cycle
  decode. m012 is accepted on a Yosys induction proof rather than eqy.
- The DMA unit tests' cycle watchdogs are set from the cycles the unchanged
  design takes (ten to fifty times as many). A design change that makes
  the engine much slower trips them.
- m022 (the segment record unit no longer flushed) is killed by
  `test_corners` HaltWithSegmentRecordWaiting through the sequencer
  checker's idle rule after a halt. The halt comes before the record's first
  beat, not between its two beats.
- The testbench's tone tracker dates a tone step whose first beats round to
  the old word's DAC samples by looking back at most 64 beats. A step that
  keeps rounding to the old samples for longer is lost (on the small build
  at amplitude 300 per slot, steps of 2^14 and 2^15 in the model's
  self-test), and a fault that moves such a step by a beat is not visible
  at the DAC port (*Test plan*).
- About seven magnitudes of a comb lie within the normalizer's error of a
  rounding edge, and the testbench's DIP record matcher tries both
  roundings for at most ten of them, so a timing change could give a
  spurious mismatch.
- The test runner reuses a Verilator model already built in an item's build
  folder even after the RTL has changed, so a second local run under
  `SIM=verilator` in the same tree can run a stale model. CI and
  `make regress` on a fresh clone are not affected. `make clean` removes
  the models.
- `test_halt_commit` HaltInCommits aims its aborts by bisection over the
  cycles before the first commit shows in the active entry, because the
  specification gives no figure for when a sweep-side commit shows there
  (about 11 to 12 cycles in this design). It fails, rather than passes, if
  no abort of its 16-cycle scan lands before the commit sequence.
- The sample loop and the dip chain testbench read ports through a private
  call of cocotb 2.1.0 to save time, and the pulse tests' memory loader
  reports its hand-driven APB accesses through a private method of the APB
  agent. An upgrade of cocotb or a rename in the agent breaks them.
- The port budgets of the unit layouts (*Layout*, section *Port
  budgets*) make each boundary fit one period on paper: at every
  connection between two units the receiver's input delay equals one
  period less the driver's output delay, and every chain through a unit
  with a combinational path from an input to an output sums to one
  period. That was checked by a script outside the project that reads the
  constraint files against the top level's connections, not by a timing
  tool, and nothing in the project checks it. Synthesis treats `rst_n` as a
  false path, so a combinational path from it to an output shows only in
  layout, where it is timed as a chip port. The assembled block is
  still not timed after placement: the wires between units at the top
  level have no layout, and the budgets assume that one balanced clock
  tree gives every unit's flops the clock at the same time.
- The tone generator's latency of 8 cycles stands in two places, the tone
  generator's own `LATENCY` and the sweep sequencer's `D_TONE`, which sets
  the clip flag window. A change to one needs the other changed by hand.
- In the simulator a property whose `disable iff` names `halt` is not
  checked in the cycle the halt rises, because it evaluates the disable
  condition with the values after the clock edge. The sequencer checker's
  old fetch rule fired at address 255 only under Verilator for that
  reason (`test_checker_cases` passes on both now).
- Checker properties that cannot fire on legal input (such as an
  `overlap |-> $past(...)` rule behind a register cleared by reset) still
  read across a reset of one cycle in principle.
- The testbench's loop model marks the cycle in which `rst_n` is driven low
  as the reset cycle, one cycle early, so `test_reset_pulse` restarts the
  DAC model after each one-cycle reset and drops its mismatches for those
  three cycles.
- The reference read engine's credit compare in `lr_dma_read` is 6 bits
  wide and cannot wrap only because the prefetch count and the beats in
  flight never exceed the prefetch space. No assertion states that bound.
- `test_clip_recovery` CleanSegmentAfterClipped places its tone's zero
  crossing by start words tuned on this design's gaps between
  measurements, and `test_halt_verdict` finds its abort times from a
  reference run. A timing change fails either item as not reached rather
  than passing it.
- The testbench's tone tracker cannot follow four full-scale tones on two
  lanes, so the small build's clip recovery items use other tone sets
  (eight slots at 32,767, or three slots), and `test_cover`
  DacClipEveryLevel runs on the large build only, with ten full tones
  (sixteen lost the tracker there too).
- Open points of the specification found by verification are listed in
  *Test plan*, section *Open specification questions*.
