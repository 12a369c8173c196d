# Lurio-VNA

Lurio-VNA is a multiplexed superconducting-qubit readout subsystem in
SystemVerilog. It sweeps tones across a feedline, measures each resonator's
transmission, normalizes it against a through reference and finds the
resonance dips. The large build has 16 tone slots over a 384 MS/s complex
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
- Track jobs: one centred single-tone window of up to 512 points per slot,
  measured one slot at a time, then retune, hold or lost per slot, with one
  wide re-search for a lost slot, one re-measure after an LO unlock, a
  TRACK record per slot and a whole-entry tone table commit with the
  discriminator angle corrected for the loop delay.
- Re-search windows in the sweep sequencer: single-tone windows that walk
  the grid of the job's own sweep, with their own repeats and, in a search,
  clipping to the recorded span and a window reference plan.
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
  (also for a dip before the first derivative point), and a stitch pass
  across comb sub-band boundaries that reports a dip on the boundary once.
- AXI4 DMA with three rings, pad records at the ring end, sequence numbers,
  a head that moves only after OKAY responses, per-side abort on SLVERR or
  DECERR, and a bus timeout.
- One error record and one done record per job, a watchdog, host abort and
  queue flush, per-side status registers and an interrupt.
- Readout jobs that repeat one play and one acquisition at a fixed shot
  period, and sequence jobs that run a program of up to 256 instructions:
  play, acquire, wait on cycles, a trigger or a result, branch on the state
  mask, trigger out, loops four deep and end, one instruction per cycle.
- Sweep tones sound beside a pulse job only in waits and shot gaps that it
  marks free, and stop a programmable ring-down time before they end.

- Bin assignment of a search: candidates sorted as they arrive, matching
  to an expected count or a design list within a tolerance, minimum tone
  spacing, slot assignment from the job's mask, missing, extra and merged
  resonances flagged, re-search windows requested for missing design
  frequencies, ASSIGN records and whole tone table commits with the
  discriminator angle corrected for the retune.

- Tracking decisions for track jobs: hold, retune, lost with one wide
  re-search, a re-measure after an LO unlock, TRACK records and retune
  commits.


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
net, `make test` runs the unit and top-level tests under pytest, and
`make formal` runs the proofs. Python packages are listed in
`dv/requirements.txt`. Other targets: `make mutants`, `make coverage` and
`make synth`.

## Measured results

Every figure below was measured on this repository by the make target
named with it. The targets are the requirements' figures.

| Measure | Target | Result | Target run |
| --- | --- | --- | --- |
| Dip frequency within 0.1 step of the floating-point model | 95% of cases | 100% (48 of 48 dips at the top per build, 313 and 309 in the dip detector's own test) | `make test` (`test_targets`, `tests/dip_detect`) |
| Dips found, 3 dB above the noise | 98% | missed: 15.4% (large) and 20.4% (small) of dips whose depth is 3 dB above the RMS magnitude noise of one point; 100% on dips far above the noise | `make test` (`tests/dip_detect`, detection_near_noise and the other dip tests) |
| False detections | 1% or fewer | 0 far above the noise, 91% of candidates 3 dB above the noise (missed) | `make test` |
| Dip on a comb sub-band boundary reported exactly once | every dip | 81 of 81 (large) and 45 of 45 (small) dips at -4 to +4 steps around the split of every inner boundary, each within 0.1 step of the float model | `make test` (`tests/dip_detect`, comb_split_offsets) |
| Normalization error over 60 dB | 0.05 dB and 0.2 degrees | 0.0001 dB and 0.0070 degrees at the top, 0.00017 dB and 0.0070 degrees in the normalizer's own test | `make test` (`test_targets` NormalizationTarget, `tests/normalizer`) |
| Clipped segment recovery | within three retries | joins its neighbours within the normalization target | `make test` (`test_corners` ClippedSegmentJoinsNeighbours) |
| Feedback latency | 24 cycles | 14 cycles from the last ADC beat of the window to `fb_valid`, both builds | `make test` (`test_readout`) |
| Setup slack at 96 MHz, slow corner, after synthesis | no negative slack | large build -2.81 ns, small build -2.44 ns by static timing of the unplaced netlist; the synthesis tool's own placement estimate meets the clock with 0.31 ns to spare (large) and misses it by 0.001 ns (small) | `make synth` |
| Cells after synthesis | none given | 1,132,617 (large), 496,107 (small) | `make synth` |
| Formal proofs | every proof decided | 14 tasks pass: tone phase continuity, pacer spacing, FIFO order, fork, record merge and the bin assigner's slot ownership proved unboundedly, sweep sequencer bounded at 100 cycles (*Formal proofs*). The whole target took 16 minutes with `JOBS=2` on the shared machine | `make formal` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 28 rows drawn so far (the rest wait for the units not built). The last whole run took the first 26: 19 killed, 3 proved equivalent with eqy, 2 waived with reasons, 2 not accepted. The bin assigner's 2 rows were run on their own and both were killed | `make mutants` |
| Line and branch coverage of the RTL (checkers and SRAM models left out) | 90% of lines and of branches | 98.2% of 4,339 lines and 94.4% of 13,081 branches over both builds, with 151 of 152 tests passing under Verilator (*Test plan*, section *Line and branch coverage*). The run took 29 minutes with `JOBS=3` on the shared machine | `make coverage` |

`make test` runs about 110 pytest items (both builds) in about seven
minutes on eight cores under the team's simulator.

## Known issues

Each line is a feature not built, a missed target or a weakness, with its
reason.

- The feedback sequencer forms the next program address from the program
  SRAM's output and presents it to the SRAM in the same cycle, so that a
  taken branch costs no cycle. The slack of this path and of the loop stack
  update beside it has not been read from a `make synth` report yet.
- Shot records that the readout engine drops because its two-record queue is
  full are counted only in the auxiliary field of the next shot record, not
  in `SHOT_DROPS`, because that counter sits in the DMA engine.
- A readout window without a single valid ADC beat returns the slot's
  previous integral, because the demodulator clears an integrator only on a
  beat that it integrates.
- With the readout engine driving the weights, synthesis now builds the
  demodulator's weight multipliers, which the tied-off weights had removed.
  In one synthesis of the large build by the `make synth` script they are
  the worst paths at -5.14 ns in static timing of the unplaced netlist, and
  the layout estimate misses 96 MHz by 1.61 ns (1,509,270 cells). The table
  above predates the pulse side. The engine's own worst paths are in
  *Readout engine*, section *Timing*.
- The tracking decisions' boundaries (drift equal to the retune threshold
  or the capture range), the candidate-drop rule and a halt during the
  TRACK records themselves are specified but have no directed test.
- Timing is not closed. Static timing of the unplaced netlist misses
  96 MHz by 2.81 ns (large build) and 2.44 ns (small build), on adders that
  synthesis sized to its own placement estimate. The estimate itself meets
  the clock in the large build and misses it by 0.001 ns in the small
  build, and moves by up to 1 ns with small edits. No layout has been run,
  so `make pnr`, the equivalence check of a routed netlist and the
  gate-level test are not set up.
- The block is large: about 1.1 million cells in the large build, mostly
  the dip detector's history flops, the multipliers and pipeline registers.
- The detection target is missed on dips 3 dB above the noise (15.4% and
  20.4% found, about 91% of candidates false, measured by the dip
  detector's test `detection_near_noise`, which stays in the suite as an
  expected failure). The detector's rules and the 64-candidate limit were
  set for dips well above the noise.
- A dip whose minimum lies in the first `h` points of a slot's data is
  reported only as a start candidate at step `h-1`, with no fraction or
  width, because the derivative filter gives no output there. It is lost
  if the magnitude does not rise from it by the prominence setting within
  the next 32 points (see *Dip detector*, section *Start window*).
- A record longer than its ring minus one word stalls that ring until the
  ring is initialized again.
- `make coverage` meets its floor but fails, because `test_readout`
  FullReadoutRing (large build) fails under Verilator and passes under the
  default simulator with the same seed. The RAM wrapper's checker is not
  held off in reset, and Verilator's random start state fired
  `no_read_of_written_word` in the normalizer's result RAM during reset at
  the start of the run. The checker or the reset of the RAM's enables must
  be fixed. Coverage of the test plan's cover points is sampled but not yet
  checked against a goal, and `make coverage` is not yet part of CI.
- Two mutants are not accepted, so `make mutants` fails and is not yet part
  of CI. m017 (a padding bit of the register file's ring busy vector) is
  proved equal by a Yosys induction script, not by eqy. m022 (the sweep
  sequencer's segment record unit no longer flushed) has no killing test
  yet: a halt between the two beats of a segment record should expose it.
