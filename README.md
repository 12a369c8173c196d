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
  threshold captured at the start of the acquisition, the feedback mask 15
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

The test command, which CI runs through `.ci/run`:

```
make lint elab test formal
```

`make lint` runs Verilator and slang on both builds, `make elab` checks that
synthesis reads the design with no latch, loop, undriven or multiply driven
net, `make test` runs the unit and top-level tests under pytest,
`make formal` runs the proofs. `make mutants`, which is not yet part of CI
(see the known issues), applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy of the tree and runs only the
test named in its row. A surviving mutant is accepted when its equivalence
proof is recorded as passed in `formal/mutants/proofs.tsv`, or when it is
one of the two waived in `dv/mutants/waivers.tsv`. It takes the recorded
proof results, because one proof runs for over an hour, and
`make mutant-proofs` runs every recorded proof again. Python packages are
listed in `dv/requirements.txt`. Other targets: `make coverage` and
`make synth`.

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
| Tracking retune drops no pulse on another tone | no pulse dropped | not measured with a retune's own commit. A host commit of one slot while another slot plays leaves every pulse of the other slot as the model predicts, and a track job beside a readout or sequence job plays no sweep tone outside the free intervals | `make test` (`test_pulse` CommitWhilePlaying, TrackBesideSequence, TrackBesideReadout) |
| Feedback latency | 24 cycles | 15 cycles from the last ADC beat of the window to `fb_valid`, both builds | `make test` (`test_pulse` FeedbackLatency, `test_readout`) |
| Setup slack at 96 MHz, slow corner, after synthesis | no negative slack | missed: large build -1.21 ns (total -510 ns), small build -0.78 ns (total -54 ns) by static timing of the unplaced netlist, with synthesis aimed at 70% of the period and the clock in the constraints unchanged | `make synth` |
| Cells after synthesis | none given | 1,641,186 (large), 791,586 (small) | `make synth` |
| Formal proofs | every proof decided | 14 tasks decided as expected: tone phase continuity, pacer spacing, FIFO order, fork, record merge and the bin assigner's slot ownership proved unboundedly, the sweep sequencer bounded at 100 cycles, and three reachability tasks that reach their goal (*Formal proofs*). The target took 9 minutes on eight cores | `make formal` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 30 rows, one to four per unit, deliberate test bugs applied to copies. In the last run, stopped before its report, 28 rows ended: 22 killed and 6 survived, of which m003, m017 and m026 have recorded passing eqy proofs, m012 a recorded Yosys induction proof, and m004 and m029 are waived with reasons. m015's test stopped advancing after three of its nine tests had failed, so the row would end on the wall-clock limit, which is no kill, and m019 had not ended when the run was stopped | `make mutants` |
| Line and branch coverage of the RTL (checkers and SRAM models left out) | 90% of lines and of branches | 98.2% of 4,339 lines and 94.4% of 13,081 branches over both builds, with 151 of 152 tests passing under Verilator (*Test plan*, section *Line and branch coverage*). The run took 29 minutes with `JOBS=3` on the shared machine | `make coverage` |

`make test` runs 276 pytest items (both builds). In the last full run, of
the 268 items there were then, on eight cores that other work shared for
part of the time, 266 passed, the two
near-noise detection measurements failed as expected, and the run took 40
minutes.

## Known issues

Each line is a feature not built, a missed target or a weakness, with its
reason.

- Timing is not closed after two attempts. In `make synth` the worst path
  of the large build is the tone generator's 8 by 16 amplitude partial
  product (-1.21 ns), followed by its phase accumulator (-1.12 ns), the dip
  detector's decision register (-0.97 ns) and the normalizer's CORDIC
  stages (-0.92 ns). The small build's worst path is a normalizer CORDIC
  stage (-0.78 ns). These are single multipliers and adders that synthesis
  builds small where its own layout estimate shows slack. The readout
  engine's discriminator multipliers are reported in *Readout engine*,
  section *Timing*. No layout has been run, so `make pnr`, the equivalence check of a routed netlist and the
  gate-level test are not set up.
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
- The tracking retune's own commit beside a running pulse job, the tracking
  boundaries (drift equal to the retune threshold or the capture range),
  the candidate-drop rule, a halt during TRACK records and a host commit
  and a sweep-side commit of one slot in the same cycle have no directed
  test (*Test plan*, section *Not covered yet*).
- A full-scale weighted readout window of 1,024 cycles, one of the review's
  accumulator cases, has no test.
- The feedback sequencer forms the next program address from the program
  SRAM's output and presents it to the SRAM in the same cycle, so that a
  taken branch costs no cycle. The path met the clock in a synthesis of the
  sequencer alone, which is not a make target, and has not been read from a
  `make synth` report of the whole design (*Feedback sequencer*).
- A record longer than its ring minus one word never fits and waits in the
  ring's buffer until a halt or an init drops it. No end status names this
  case. A job whose end records meet it ends on its watchdog with status 2
  and no records. A job with the watchdog off hangs until reset, because a
  host abort after the normal end is ignored and a ring init is refused
  while the side is active.
- `make coverage` met its floor in its one run but failed it, because
  `test_readout` FullReadoutRing (large build) failed under Verilator: the
  two-port RAM wrapper's collision check fired at the first clock edge on
  Verilator's random start state. The check now starts at the second edge,
  which has not been run again under Verilator. `make coverage` is not part
  of CI, because with `make test` it does not fit the half-hour budget.
  Coverage of the test plan's cover points is sampled but not checked
  against a goal.
- `make mutants` is not part of CI. In its last run the DMA testbench under
  mutant m015 stopped advancing in simulated time after three of its nine
  tests had failed, so the row can only end on the wall-clock limit, which
  does not count as a kill. The DMA testbench needs a watchdog that ends a
  test whose simulated time stops, and the run must be repeated to settle
  m019.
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
