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
  measured one slot at a time.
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
  prominence and half-depth width, sub-step interpolation, edge candidates,
  and a stitch pass across comb sub-band boundaries.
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

The bin assigner with tracking decisions and window re-search are not
built. See the known issues below.

## Documents

The design is described in `doc/`: `interface.rst` (ports, descriptors,
records and rings), `registers.rst` (register map), one note per unit,
`testplan.rst`, `formal.rst` and `design_review.rst`. Software uses
`include/lr_vna_regs.h`. The tools each step uses, and their versions, are
listed in `tools/README.rst`.

## Building and testing

The test command, which CI runs through `.ci/run`:

```
make lint elab test formal mutants
```

`make lint` runs Verilator and slang on both builds, `make elab` checks that
synthesis reads the design with no latch, loop, undriven or multiply driven
net, `make test` runs the unit and top-level tests under pytest,
`make formal` runs the proofs, and `make mutants` applies each deliberate
test bug of `dv/mutants/mutants.tsv` to a copy of the tree and runs only the
test named in its row, then proves the listed survivors equal with eqy.
Python packages are listed in `dv/requirements.txt`. Other targets:
`make coverage` and `make synth`.

## Measured results

Every figure below was measured on this repository by the make target
named with it. The targets are the requirements' figures.

| Measure | Target | Result | Target run |
| --- | --- | --- | --- |
| Dip frequency within 0.1 step of the floating-point model | 95% of cases | 100% (48 of 48 dips at the top per build, 313 and 309 in the dip detector's own test) | `make test` (`test_targets`, `tests/dip_detect`) |
| Dips found, 3 dB above the noise | 98% | missed: 15.4% (large) and 20.4% (small) of dips whose depth is 3 dB above the RMS magnitude noise of one point; 100% on dips far above the noise | `make test` (`tests/dip_detect`, detection_near_noise and the other dip tests) |
| False detections | 1% or fewer | 0 far above the noise, 91% of candidates 3 dB above the noise (missed) | `make test` |
| Normalization error over 60 dB | 0.05 dB and 0.2 degrees | 0.0001 dB and 0.0070 degrees at the top, 0.00017 dB and 0.0070 degrees in the normalizer's own test | `make test` (`test_targets` NormalizationTarget, `tests/normalizer`) |
| Clipped segment recovery | within three retries | joins its neighbours within the normalization target | `make test` (`test_corners` ClippedSegmentJoinsNeighbours) |
| Feedback latency | 24 cycles | 14 cycles from the last ADC beat of the window to `fb_valid`, both builds | `make test` (`test_readout`, `test_pulse` FeedbackLatency) |
| Setup slack at 96 MHz, slow corner, after synthesis | no negative slack | missed: large build -1.16 ns, small build -0.30 ns by static timing of the unplaced netlist, with synthesis aimed at 70% of the period; the synthesis tool's own layout estimate meets the clock with 1.45 ns (large) and 1.81 ns (small) to spare | `make synth` |
| Cells after synthesis | none given | 1,144,178 (large), 502,486 (small) | `make synth` |
| Formal proofs | every proof decided | 12 tasks pass: tone phase continuity, pacer spacing, FIFO order, fork and record merge proved unboundedly, sweep sequencer bounded at 100 cycles (*Formal proofs*) | `make formal` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 26 rows drawn so far (the rest wait for the units not built): 20 killed, 4 proved equivalent with eqy, 2 waived with reasons. `make mutants` was not run in one piece on the last RTL: its script ran 17 rows (14 killed, m026 proved equivalent, m012 and m024 waived), the proofs of m003 and m017 passed alone, and m004's proof and the rows m018 to m021, m023 and m025 were not run again | `make mutants` (its script `scripts/mutants/run.py` and `formal/mutants/prove.py`, row by row) |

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
- The bin assigner is not built: no candidate sort, design-list matching,
  slot assignment, tracking decisions, retunes or sweep-side tone table
  commits. Track jobs measure their windows and report dips only. The
  invariant that no slot is assigned twice has no proof yet.
- Window re-search is not built. The DMA engine walks a window plan, but
  nothing issues one.
- Timing is not closed. `make synth` times the unplaced netlist (ideal
  clocks, wires by fan-out, no repair) and misses 96 MHz by 1.16 ns in the
  large build, worst on the tone generator's amplitude partial product
  (`u_tone_gen.g_slot_scale[9].g_lane[3].amp_copy[10]` to
  `u_scale.cosine_high[23]`). The large build also misses on the tone
  generator's phase accumulator and table correction, the normalizer's
  scaling products, CORDIC iterations and ramp product, the demodulator's
  mixing partial products, the derivative filter's coefficient products,
  the sweep setup and the DMA ring allocation. The small build misses by
  0.30 ns, on the dip detector's decision logic only
  (`u_dip_detect.e_state` to `f_new_decision`). Two attempts were made:
  pipelining of the normalizer and register copies in the sample path with
  synthesis aimed at 80% of the period (-2.14 ns, large build), then an aim
  of 70%. The paths left are single adders and product arrays that
  synthesis builds small where its own estimate shows slack. No layout has
  been run, so `make pnr`, the equivalence check of a routed netlist and
  the gate-level test are not set up.
- The demodulator's weighted readout path is tied off at the top until the
  readout engine is built, so synthesis removes it and `make synth` does not
  time it.
- The block is large: about 1.1 million cells in the large build, mostly
  the dip detector's history flops, the multipliers and pipeline registers.
- The detection target is missed on dips 3 dB above the noise (15.4% and
  20.4% found, about 91% of candidates false, measured by the dip
  detector's test `detection_near_noise`, which stays in the suite as an
  expected failure). The detector's rules and the 64-candidate limit were
  set for dips well above the noise.
- In a stitched comb, a dip within a few points of the 32-point split
  between two sub-bands can be reported twice or not at all (see
  *Dip detector*).
- A dip in the first `h` points of a slot's data is not seen, because the
  derivative filter gives no output there.
- A record longer than its ring minus one word stalls that ring until the
  ring is initialized again.
- Line and branch coverage (`make coverage`) has not been measured on the
  whole suite. Coverage of the test plan's cover points is sampled but not
  yet checked against a goal.
- `make mutants` now runs in CI, but it is far over the ten-minute budget.
  Each row runs one test node, and the eqy proofs of the surviving mutants
  are run again every time: on the shared machine m003 took 71 minutes (30
  of them to partition the flattened normalizer) and m017 14 minutes at four
  slots. m004's proof was still running when this was written.
- m022 (the segment record unit no longer flushed) is killed by
  `test_corners` HaltWithSegmentRecordWaiting through the sequencer
  checker's idle rule after a halt. The test holds the record back with a
  full report ring, so the halt comes before the record's first beat, not
  between its two beats.
