# Lurio-VNA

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
  |                                              |                         |
  |                          candidates          v                         |
  |  re-search windows <---- lr_bin_assign (search), lr_track (track)      |
  |                          ASSIGN / TRACK records, tone table commits    |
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
- Re-search windows in the sweep sequencer: single-tone windows that walk
  the grid of the job's own sweep with their own repeats, clipped to the
  recorded span in a search, each point divided by its own reference entry.
- Phase-continuous NCOs with a quarter-wave table and first-order
  correction, per-slot amplitude, retry attenuation on the full-precision
  product, saturating sum and DAC clip detection.
- Coherent demodulation into 50-bit accumulators, block floating point
  points, and flags for ADC overrange, DAC clip (from the first settle
  cycle), missing ADC beats and LO unlock.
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
  and an interrupt.

## Documents

The design is described in `doc/`: `interface.rst` (ports, descriptors,
records and rings), `registers.rst` (register map), one note per unit,
`testplan.rst`, `formal.rst` and `design_review.rst`. Software uses
`include/lr_vna_regs.h`. The tools each step uses, and their versions, are
listed in `tools/README.rst`.

## Building and testing

The test commands, which CI runs through `.ci/run`:

```
make -k lint elab
make -k formal > build/formal-ci.log 2>&1 &
make -k test mutants coverage
wait
```

The proofs run beside the simulations because the bin assigner's ownership
proof alone takes most of the time of `make test` on one core.

`make lint` runs Verilator and slang on both builds, `make elab` checks that
synthesis reads the design with no latch, loop, undriven or multiply driven
net, `make test` runs the unit and top-level tests under pytest,
`make formal` runs the proofs. `make mutants` applies each deliberate
test bug of `dv/mutants/mutants.tsv` to its own copy of the tree and runs
only the pytest item named in its row. It runs after `make test` in the
same call, for example `make -k test mutants coverage`, because it takes the unchanged tree's outcome of each item from the
simulations that `make test` left in `build/`. Where none is found, it runs
the item again on an unchanged copy. A mutant is killed only by a failing
simulation, the testbenches' cycle watchdogs included. A build error or the
runner's wall-clock limit fails the target. A surviving mutant is accepted
when its equivalence proof is recorded as passed in
`formal/mutants/proofs.tsv`, or when it is one of the two waived in
`dv/mutants/waivers.tsv`. The target takes the recorded proof results,
because one proof runs for over an hour, and `make mutant-proofs` runs
every recorded proof again. The rows of a unit whose own test fails are
printed as skipped and do not fail the target, since `make test` fails
already. `make coverage` runs the whole suite again under Verilator for
line and branch coverage and checks the cover points (*Test plan*, section
*Line and branch coverage*). Python packages are listed in
`dv/requirements.txt`. Another target is
`make synth`.

Every target takes `JOBS` (the number of cores by default). The tests run
on that many pytest-xdist workers, longest first, in the order of the
expected durations in `dv/durations.txt`. A run under `SIM=verilator`
takes `dv/durations-verilator.txt` instead where it exists. Each worker
gets one long and one short test at the start and one test at a time after
that, because a long test queued behind another on a busy worker would set
the wall time. The table only orders the run. Tests missing from it count
as 60 seconds, and
`make test PYTEST_ARGS=--write-durations=durations.txt` merges the times of
a run into it. The formal proofs run side by side and share the `JOBS`
slots through make's job server.

## Measured results

Every figure below was measured on this repository by the make target
named with it. The targets are the requirements' figures.

| Measure | Target | Result | Target run |
| --- | --- | --- | --- |
| Dip frequency within 0.1 step of the floating-point model | 95% of cases | 100% (48 of 48 dips at the top per build, 313 and 309 in the dip detector's own test) | `make test` (`test_targets`, `tests/dip_detect`) |
| Dips found, 3 dB above the noise | 98% | missed: 12.8% (large) and 20.2% (small) of dips whose depth is 3 dB above the RMS magnitude noise of one point; 100% on dips far above the noise | `make test` (`tests/dip_detect`, detection_near_noise and the other dip tests) |
| False detections | 1% or fewer | 0 far above the noise, 93.6% (large) and 92.7% (small) of candidates 3 dB above the noise (missed) | `make test` (`tests/dip_detect`) |
| Dip on a comb sub-band boundary reported exactly once | every dip | 81 of 81 (large) and 45 of 45 (small) dips at -4 to +4 steps around the split of every inner boundary, each within 0.1 step of the float model | `make test` (`tests/dip_detect`, comb_split_offsets) |
| Normalization error over 60 dB | 0.05 dB and 0.2 degrees | 0.0001 dB and 0.0070 degrees at the top, 0.00017 dB and 0.0070 degrees in the normalizer's own test | `make test` (`test_targets` NormalizationTarget, `tests/normalizer`) |
| Clipped segment recovery | within three retries | joins its neighbours within the normalization target | `make test` (`test_corners` ClippedSegmentJoinsNeighbours) |
| Tracking retune drops no pulse on another tone | no pulse dropped | no pulse dropped or altered. With the retune's own commit landing during the shots, 150 pulses on 15 other slots (large) and 70 on 7 (small) of a readout job on every slot, and 24 pulses on 3 other slots (both builds), match the pulse model on every DAC beat. The retuned slot's plays change to the new entry at its first play after its TRACK record | `make test` (`test_track_limits` TrackBesidePulsesEverySlot, TrackRetuneBesideReadout) |
| Feedback latency | 24 cycles | 14 cycles from the last ADC beat of the window to `fb_valid`, both builds | `make test` (`test_pulse` FeedbackLatency, `test_readout`) |
| Setup slack at 96 MHz, slow corner, after synthesis | no negative slack | met in the small build (+0.46 ns). Missed in the large build: -0.47 ns, 53 failing endpoints, total -5.05 ns, all in the tone generator's amplitude partial products, the demodulator's mixer partial products and one normalizer product. Static timing of the unplaced netlist, with the netlist built for a 7.0 ns period and the clock in the constraints unchanged | `make synth` |
| Cells after synthesis | none given | 1,663,874 (large), 807,101 (small) | `make synth` |
| Formal proofs | every proof decided | 14 tasks decided as expected: tone phase continuity, pacer spacing, FIFO order, fork, record merge and the bin assigner's slot ownership proved unboundedly, the sweep sequencer bounded at 100 cycles, and three reachability tasks that reach their goal (*Formal proofs*). The proofs side by side took about 6 minutes beside `make test` in the last full CI run, and 22 minutes 54 seconds in a separate run beside a coverage run, almost all of it the bin assigner's ownership proof | `make formal` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 30 rows, one to six per unit, deliberate test bugs applied to copies, each run against one pytest item. In the last full CI run 24 rows were killed, m003, m012, m017 and m026 survived with recorded passing proofs (eqy, and Yosys induction for m012), and m004 and m029 survived waived with reasons. None was skipped, timed out or gone. The target took 162 seconds with 8 jobs after `make test` (*Test plan*, section *Mutants*) | `make mutants` |
| Line and branch coverage of the RTL (checkers and SRAM models left out) | 90% of lines and of branches | 99.3% of 4,412 lines and 98.8% of 12,981 branches over both builds, with 327 tests passing and the two near-noise measurements failing as expected under Verilator (*Test plan*, section *Line and branch coverage*) | `make coverage` |
| Cover points of the test plan | every bin at its goal | missed: 113 of 144 bins. The other 31 are listed with their reasons in `dv/cover_waivers.tsv`: 3 cannot be reached under the register map's rules, 15 belong to job types that only the search scoreboard samples (the job cover points are sampled there alone), and 13 were not reached by the suite | `make coverage` |

`make test` runs 329 pytest items (both builds). In the last full run,
through `.ci/run` on a fresh clone, 327 passed and the two near-noise
detection measurements failed as expected. The tests took 17 minutes 40
seconds with the longest-first order on eight cores, beside the proofs.
In the run before, in the old order and with 268 items, they took 40
minutes.

## CI time

The requirements aim CI at half an hour once every unit runs at the top
level. The last full run of `.ci/run` on a fresh clone passed in 37 minutes
31 seconds on eight cores, so the aim is missed. `make test` and
`make coverage` each run the whole suite, once under the simulator and once
under Verilator, and each takes 15 to 20 minutes of the eight cores.

| Target | Measured in that run |
| --- | --- |
| `make lint`, `make elab` | about 2 minutes together |
| `make formal` | about 6 minutes, beside `make test` |
| `make test` | 17 minutes 40 seconds for 329 items, longest first |
| `make mutants` | 162 seconds with 8 jobs |
| `make coverage` | the rest, its tests 16 minutes 13 seconds under Verilator |

The bin assigner's ownership proof varies most: it took 22 minutes on one
core in a separate run beside a coverage run, which is why the proofs run
beside the simulations.

## Known issues

Each line is a feature not built, a missed target or a weakness, with its
reason.

- Timing is not closed in the large build after three attempts. In
  `make synth` its worst path is a tone generator amplitude partial product
  (8 bits of the amplitude times the unit sine, -0.47 ns), and the 53
  failing endpoints are all such partial products of the tone generator and
  the demodulator's mixers, and one normalizer product. The small build
  meets the clock (+0.46 ns). The figures swing by several tenths of a
  nanosecond between synthesis runs of nearly the same design: the large
  build gave -0.29 ns with 10 failing endpoints one commit earlier, whose
  only difference was the error monitor's late-end count. Synthesis's own
  estimate still misses its 7.0 ns build period by 0.67 ns, on the
  feedback sequencer's path from the program memory's read data (5.2 ns
  after the clock) to its wait counter, which has 3.12 ns of slack against
  the 10.42 ns clock in a synthesis of the sequencer alone. A play now
  reads its first envelope row in its issue cycle, so the envelope
  memories' address has a path from the play's control register; it failed
  by 1.55 ns in a run built for 7.5 ns, and met the clock in the runs at
  7.0 ns. No layout has been run, so `make pnr`, the equivalence check of a
  routed netlist and the gate-level test are not set up.
- The block is large (see the cell counts above), mostly the dip detector's
  history flops, the multipliers and pipeline registers.
- The detection target is missed on dips 3 dB above the noise (12.8% and
  20.2% found, 93.6% and 92.7% of candidates false, measured by the dip
  detector's test `detection_near_noise` under `make test`, which stays in
  the suite as an expected failure). The best figures, 15.4% and 20.4%
  found with about 91% false, came before the start window, whose noise
  candidates now take places under the 64-candidate limit. A dip 1.41
  times the noise of one point deep, with 2.5 to 8 points per linewidth,
  gives even a filter matched to its shape a signal-to-noise ratio of only
  about 1.9 to 3.3 (calculated, not measured), so no threshold finds 98% of
  the dips with 1% false (see *Dip detector*, section *Dips 3 dB above the
  noise*).
- Hysteresis and prominence are still set by the host. Thresholds taken
  from the measured noise level were tried in the integer model only, not
  built: on ordinary sweeps they let extra crossings beside deep dips
  through as false candidates. An unattended search after a cooldown
  therefore still needs settings chosen for the expected noise.
- A dip whose minimum lies in the first `h` points of a slot's data is
  reported only as a start candidate at step `h-1`, with no fraction or
  width. It is lost if the magnitude does not rise from it by the
  prominence setting within the next 32 points.
- Re-search windows count towards the job's limit of 64 candidates, so a
  sweep that filled the list leaves a window no place.
- A host commit in the same cycle as a bin assigner's commit has no
  directed test, because no port shows the cycle of a sweep-side commit
  ahead of time. A host commit in the cycle of a retune's commit is tested
  (`test_pulse_limits` CommitMeetsRetune), found by polling from reset with
  the same stimulus, which is exact only if a sweep-side commit takes two
  cycles to become active as a host commit does.
- Beside a pulse job that also plays the tracked slot, the testbench takes
  that slot's oscillator phase from the DAC port at each play rather than
  predicting it. The sweep side's words in muted cycles are not visible at
  the ports.
- TRACK records are written one at a time, each after the one before is in
  memory, so that a halt stops the records and commits at once. A record
  whose write the DMA engine had already issued when the halt came still
  lands without its commit, so the last TRACK record of a halted job can
  report a retune that was not made, and the host must read the slot's
  entry back.
- The search and track jobs of the random pulse-side traffic
  (`test_pulse_limits` RandomTraffic) are checked for their end only,
  because the pulse model feeds their tones to the feedline at one fixed
  frequency.
- A sweep step's first beat is withheld when quiet time ends in its first
  cycle, because the pulse side gives no notice before a job starts. Only
  the sweep sequencer's bound checker sees the fault that this fixed, since
  the ports do not show the extra beat.
- A job that its watchdog ends at twice the watchdog's length has no end
  records, and records already on the bus may still be written afterwards.
- A host load of the readout memories that meets a row read (in the read's
  cycle or the merge cycle after it) is lost. Only the register file's
  refusal of loads during a pulse job prevents it, and the memory checker
  flags it. No top-level test drives the case.
- One more register stage before the demodulator's mixers (a per-slot copy
  of the ADC samples, which raised the feedback latency to 15 cycles) made
  `test_sequence` QuietBesideSearch fail on the small build on the sweep
  sequencer's quiet-start assertion, and the stage was taken out again. The
  same assertion later showed the fault of a step's first beat meeting the
  start of a pulse job, which is fixed (`test_sequence` PulseStartAtStep),
  but the stage has not been tried again since.
- The feedback sequencer forms the next program address from the program
  SRAM's output and presents it to the SRAM in the same cycle, so that a
  taken branch costs no cycle. The path meets the clock in `make synth` of
  both builds, but it is the latest path of synthesis's own estimate (see
  the first item).
- A record longer than its ring minus one word never fits and waits in the
  ring's buffer until a halt or an init drops it. No end status names this
  case. A job whose end records meet it ends on its watchdog with status 2
  and no records. A job with the watchdog off hangs until reset, because a
  host abort after the normal end is ignored and a ring init is refused
  while the side is active.
- CI took 37 minutes 31 seconds on eight cores in its last full run,
  against the half-hour aim (see *CI time*). The bin assigner's ownership proof took 22 minutes on one
  core beside a coverage run, against 6 minutes of processor time in the
  landing before, when the bin assigner's products were not yet split for
  timing.
- 31 of the 144 cover point bins are not reached, each listed with its
  reason in `dv/cover_waivers.tsv`. The job cover points are sampled only
  by the search scoreboard, so track, readout and sequence jobs and most
  abnormal ends never reach them, and no point that the scoreboards
  sampled carried the flags ADC overrange, DAC clip or clamp. A listed bin
  that a run hits fails the check, so the list must shrink as tests are
  added.
- The longest tests, `test_targets` DipTargetsFirstHalf and
  DipTargetsSecondHalf of the large build, took 684 and 741 seconds in the
  last full run against a wall-clock limit of 900 seconds, so a slower CI
  machine can fail them on time alone.
- Each mutant row runs one pytest item, so a fault is tried on one build
  only. The dip detector's rows m005 and m008 survive on the small build
  and are killed on the large one.
- `make mutants` reads the unchanged tree's outcome per simulation, not per
  pytest item. An item that failed in Python after its simulations passed
  would count as passing. None of the items the table names checks
  anything after its simulation.
- Row m019's line (`addr_mapped = 1'b1;`) stands twice in
  `rtl/regs/lr_regs.sv`, so the row applies only at its recorded line. An
  edit above it makes the row fail as a line not found, and the line number
  must then be followed by hand.
- The DMA unit tests' cycle watchdogs are set from the cycles the unchanged
  design takes (ten to fifty times as many). A design change that
  makes the engine much slower trips them.
- Mutant m004 (the reference delay chain built wider) and m029 (the readout
  memory's bank register loaded in idle cycles) are waived as equivalent by
  reasoning: m004's eqy proof passed on the shorter chain and its run on
  the 12-stage chain did not finish, and m029 has no proof. m012 is accepted
  on a Yosys induction proof rather than eqy.
- m022 (the segment record unit no longer flushed) is killed by
  `test_corners` HaltWithSegmentRecordWaiting through the sequencer
  checker's idle rule after a halt. The halt comes before the record's first
  beat, not between its two beats.
- Open points of the specification found by verification are listed in
  *Test plan*, section *Open specification questions*.
