Layout
======

The design is laid out unit by unit, because the whole block is far past
what the router handles in reasonable time (1.86 million cells in the large
build and 0.91 million in the small one after ``make synth``). Each unit sits
behind a thin wrapper in ``syn/wrappers/`` that instantiates the unit's
SystemVerilog interfaces and gives every interface signal a flat port named
``<port>_<signal>``, so that synthesis and the router see a plain module. The
wrappers take the unit's own parameters (``NUM_SLOTS`` and, where the unit has
lanes, ``LANES``) and pass the lint of ``make lint`` on both builds.

Every unit of both builds is laid out with one configuration,
``syn/config.mk``, and one constraint file, ``syn/constraints.sdc``, which
reads the unit's port budget from ``syn/budgets/``, through the stock
OpenROAD-flow-scripts on IHP SG13G2. ``make pnr-UNIT BUILD=1``
lays out one unit of the small build (``BUILD=0`` for the large one), and
``make pnr`` lays out all of them, one at a time, and fails if any unit fails.
The tools that run each step are listed in ``tools/README.rst``.

Units
-----

The small glue of the top level goes with the unit that it feeds. The rest
of the top's own logic feeds several units, so it sits in one module of its
own, ``lr_top_glue``, which is laid out as the unit ``top_glue``. It holds the
two input synchronizers of ``lo_lock`` and ``trigger_in`` (four flops) and
the multiplexers of the search and track hand-off, which give the sweep
sequencer's window requests, the end of the chain and the tone table commit
to the tracker in track jobs and to the bin assigner in search jobs. The
commit multiplexer is combinational, as it was in the top. What is left in
the top is wiring between the units, so every flop of the block is in one of
the units below.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Make name
     - Wrapper
     - Contents
   * - ``err_mon``
     - ``lr_err_mon_wrap``
     - Error monitor
   * - ``circle_fit``
     - ``lr_circle_fit_wrap``
     - Circle fitter with its two window SRAMs
   * - ``fb_seq``
     - ``lr_fb_seq_wrap``
     - Feedback sequencer with its program SRAM
   * - ``regs``
     - ``lr_regs_wrap``
     - Register file, job queue and tone table
   * - ``dip_detect``
     - ``lr_dip_detect_wrap``
     - Dip detector and the candidate record writer (``lr_cand_record``)
   * - ``bin_assign``
     - ``lr_bin_assign_wrap``
     - Bin assigner
   * - ``dma``
     - ``lr_dma_wrap``
     - DMA engine, trace packer and both record multiplexers
   * - ``sweep_seq``
     - ``lr_sweep_seq_wrap``
     - Sweep sequencer with its segment buffer SRAM
   * - ``track``
     - ``lr_track_wrap``
     - Tracker
   * - ``deriv_filter``
     - ``lr_deriv_filter_wrap``
     - Derivative filter with its stitch SRAM
   * - ``normalizer``
     - ``lr_normalizer_wrap``
     - Normalizer, its two-port SRAMs and the output fork
   * - ``readout``
     - ``lr_readout_wrap``
     - Readout engine with the envelope and weight SRAMs
   * - ``demod``
     - ``lr_demod_wrap``
     - Demodulator array
   * - ``tone_gen``
     - ``lr_tone_gen_wrap``
     - Tone generator
   * - ``top_glue``
     - ``lr_top_glue_wrap``
     - Input synchronizers and the search and track hand-off of the top level

The glue already has flat ports, so its wrapper only passes them on. It
takes ``NUM_SLOTS`` as every wrapper does, but nothing in the glue depends
on it, so both builds give the same netlist. Its core follows from the 35%
utilization like that of any other unit, and no die size is set for it. The
glue has 515 port bits and only about 400 cells, so the buffers that the
flow puts on its ports double the cell area, and the placer raises its
target density from 0.6 to 0.7 by itself.

Flow
----

#. Synthesis builds the wrapper's netlist with the settings of ``make synth``
   (slow corner, the technology LEF, registers of the same polarity, a build
   period of 7.0 ns).
#. The flow takes that netlist in place of its own synthesis and runs
   floorplan, placement, clock tree, global and detailed routing and the final
   report with the router. A hook of the final report,
   ``syn/signoff_report.tcl``, writes ``6_signoff.rpt`` after extraction: the
   worst setup and hold slack of each corner, the violating endpoints, the
   signal nets with no wire, the die and cell count, the macro supply pins
   that are not on the power grid, and the ports that lack a minimum or
   maximum delay. It also checks that every shape of ``VDD`` and ``VSS`` is
   joined to the grid, and stops the flow if one is not.
#. ``syn/check_layout.py`` reads ``6_signoff.rpt``, the router's DRC report
   ``5_route_drc.rpt`` and the flow's ``6_finish.rpt``. It fails on a missing
   report or line and on a line it cannot read.
#. The equivalence checker proves the routed netlist (``6_final.v``) equal to
   the wrapper's RTL, with the SRAM macros compared at their pins. Only its
   exit code 0 passes.

A unit passes when every signal net is routed, the router leaves no DRC
violation, no setup or hold slack is negative at the slow or the fast
corner, every port has both delays, every macro supply pin is on the grid
and the equivalence check exits 0.

Constraints and settings
------------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Setting
     - Value
   * - Clock
     - ``clk``, 10.417 ns (96 MHz), 0.15 ns uncertainty
   * - Input delay
     - Maximum: the signal's arrival at the boundary, 0.5 of the period unless
       the unit's budget gives another fraction, and 0.3 of the period
       (3.125 ns) at the chip's ports. Minimum 0.4 ns. Driven by ``sg13g2_buf_4``
   * - Output delay
     - Maximum: the rest of the period after the signal's arrival, 0.5 of the
       period unless the unit's budget gives another fraction, and 3.125 ns at
       the chip's ports. Minimum -0.3 ns (a 0.3 ns hold time at the receiver).
       0.02 pF load
   * - Delay reference
     - The ``CLK`` pin of one of the unit's flops (``-reference_pin``)
   * - Corners
     - ``slow`` (1.08 V, 125 C) and ``fast`` (1.32 V, -40 C, macros at -55 C)
   * - Hold repair margin
     - 0.2 ns (``HOLD_SLACK_MARGIN``), 0.1 ns for the readout engine, the
       normalizer and the DMA engine
   * - Floorplan
     - 35% core utilization, placement density 0.6, pins on every track
   * - Units with SRAM macros
     - Core aspect ratio 0.5, because the single-port macros are 784 um wide
   * - Fill
     - ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only, because decap cells break rule M1.b

At the top level the units share one balanced clock tree, so a
neighbouring unit's registers see the clock when this unit's own registers
do. The port delays therefore count from the clock's arrival at one of the
unit's flops. Before the clock tree is built that is the clock port itself,
and in synthesis from RTL, where there is no flop yet, they count from the
clock port.

The constraints hold no exception. The layout reads ``syn/constraints.sdc``
and the unit's budget, so the reset is timed as any other input (a chip
port, at 0.3 of the period). ``syn/synthesis.sdc`` adds a
false path from ``rst_n`` for synthesis only, because before placement the
reset is one unbuffered net of full fan-out.

The power grid (``syn/pdn.tcl``) has a TopMetal1 and TopMetal2 ring, Metal1
rails on the rows and TopMetal1 and TopMetal2 stripes. The SRAM macros have
their ``VDD!``, ``VDDARRAY!`` and ``VSS!`` pins on Metal4. A macro grid lays
Metal5 stripes across every macro, joined to the Metal4 pins below and the
TopMetal1 stripes above, and ``VDD!`` and ``VDDARRAY!`` are both joined to
``VDD``.

Port budgets
------------

Every signal between two units arrives at the boundary at a set fraction of
the period. The receiver's input delay is that fraction and the driver's
output delay is the rest of the period, so the driver's logic after its last
flop and the receiver's logic before its first flop share one period, each
side less the clock uncertainty. A unit that passes a signal on without a
register (a feedthrough) sees its input arrive at one fraction and must
deliver its output by a later one, and has the difference. Along any chain
of units the fractions rise, so the chain as a whole also fits one period.

Most boundaries lie at half the period. ``syn/budgets/UNIT.sdc``, which
``syn/constraints.sdc`` reads for the wrapper ``lr_UNIT_wrap``, sets the
others, and a wrapper without a budget file stops the constraints. The flow
reads a copy of the constraint file, so there the budgets are found beside
``SDC_FILE``. The chip's ports (APB, AXI, the converters, ``rst_n``,
``lo_lock``, ``trigger_in``, ``trigger_out``, ``fb_mask``, ``fb_valid`` and
``irq``) keep 0.3 of the period for the logic outside the block, so the
constraints of ``make synth`` are those of before.

The fractions follow from the logic of each wrapper's netlist as the
synthesis step of ``make pnr-UNIT BUILD=0`` builds it, timed before layout
on the former constraints (0.3 of the period at every port). Registered
outputs arrive early and leave the receiver most of the period, and each
chain through a feedthrough gets rising fractions in proportion to the
logic on each side. No output but the job descriptor arrives earlier than
0.2 of the period,
because the hold repair meets the receiver's 0.3 ns hold time with delay
cells that take over 1 ns at the slow corner, so that a registered output
reaches its port up to 1.94 ns after the reference clock there. Paths from ``rst_n``, a
chip port at 0.3 of the period, count as well: the normalizer's
``norm_points_valid`` follows it through 0.38 ns and so arrives at 0.4.
The readout engine, the normalizer and the DMA engine repair hold to 0.1 ns
rather than 0.2 ns, because with 0.2 ns the delay cells on a registered tone
output, on the fork data and on a ring's idle flag left their setup up to
0.04 ns short. These boundaries lie elsewhere than half the period:

.. list-table::
   :header-rows: 1
   :widths: 40 26 24 10

   * - Signals
     - Driver
     - Receivers
     - Arrival
   * - Job descriptor (``job_desc``, ``sweep_kind``)
     - register file
     - every unit but the tone generator and the demodulator
     - 0.15
   * - Job start, active, configuration and abort, tone table state, DMA
       settings, host memory writes
     - register file
     - as above
     - 0.2
   * - Job halt, done and status, verdict
     - error monitor
     - the units that read the job, the register file, the DMA engine and
       the demodulator (``flush``)
     - 0.2
   * - Commands (``cmd_play``, ``cmd_acquire`` and their fields)
     - feedback sequencer
     - readout engine
     - 0.2
   * - Command state (``cmd_*_active``, ``cmd_overlap``, ``cmd_result_*``,
       ``cmd_records_idle``)
     - readout engine
     - feedback sequencer, error monitor
     - 0.2
   * - ``pulse_state.busy``
     - readout engine
     - feedback sequencer, register file, sweep sequencer, tone generator
     - 0.45
   * - ``pulse_state.quiet``
     - feedback sequencer
     - register file, sweep sequencer, tone generator
     - 0.6
   * - Sweep tone on, frequency, amplitude
     - sweep sequencer
     - tone generator
     - 0.35, 0.2, 0.875
   * - Pulse tone on and frequency
     - readout engine
     - tone generator
     - 0.2
   * - Demodulator control
     - sweep sequencer
     - demodulator
     - 0.8
   * - Ring state (head, idle, shot drops, bus fault)
     - DMA engine
     - register file, tracker, error monitor
     - 0.3
   * - Record valid of every source
     - sweep sequencer, dip detector, error monitor, bin assigner, tracker,
       readout engine
     - DMA engine
     - 0.2
   * - Record ready of the report multiplexer
     - DMA engine
     - the same sources
     - 0.65 (tracker 0.6)
   * - Record data of the dip detector and the readout engine
     - dip detector, readout engine
     - DMA engine
     - 0.6, 0.55
   * - Reference entries valid, ready
     - DMA engine, normalizer
     - normalizer, DMA engine
     - 0.2, 0.57
   * - Sweep points valid
     - sweep sequencer
     - normalizer, tracker
     - 0.45
   * - Trace and filter points valid and data
     - normalizer
     - DMA engine, derivative filter
     - 0.38
   * - Trace points ready, filter points ready
     - DMA engine, derivative filter
     - normalizer
     - 0.4, 0.58
   * - Normalized points valid, data, ready
     - normalizer
     - error monitor, circle fitter
     - 0.4, 0.4, 0.64
   * - Derivative points valid and data, ready
     - derivative filter, dip detector
     - dip detector, derivative filter
     - 0.33, 0.7
   * - Candidate data, ready
     - dip detector
     - tracker, bin assigner, error monitor
     - 0.6, 0.8
   * - Hand-off outputs (windows, window readies, chain done, tone table commit)
     - top glue
     - sweep sequencer, tracker, bin assigner, error monitor, register file
     - 0.65
   * - Idle of the bin assigner and of the circle fitter, joined by an AND
       gate of the top level
     - bin assigner, circle fitter
     - error monitor
     - 0.5 at the gate, 0.6 at the error monitor

The combinational paths from an input to an output of each wrapper, and the
longest of each kind, measured in the same way (large build, slow corner,
wires estimated):

.. list-table::
   :header-rows: 1
   :widths: 16 68 16

   * - Unit
     - From, to
     - Delay (ns)
   * - ``dma``
     - every record valid of the report multiplexer to every ready of it
     - 3.91
   * -
     - both record valids of the readout multiplexer to both readies
     - 1.79
   * -
     - ``sweep_job_halt``, ``rst_n`` to ``ref_plan_ready``
     - 1.17, 0.87
   * - ``dip_detect``
     - ``deriv_points_data``, ``job_active`` to ``deriv_points_ready``
     - 3.35, 1.23
   * -
     - ``dip_records_ready`` to ``cands_ready``, ``job_desc`` to
       ``dip_records_data``
     - 0.73, 0.45
   * - ``normalizer``
     - ``job_desc`` to the trace, filter and normalized point data
     - 2.48
   * -
     - ``job_halt``, ``job_desc``, ``job_active``, ``ref_entries_valid``,
       ``points_valid`` to ``ref_entries_ready`` and ``points_ready``
     - 0.58 to 2.15
   * -
     - ``trace_points_ready``, ``filter_points_ready`` to ``norm_points_ready``
     - 0.42
   * -
     - ``rst_n`` to ``ref_entries_ready``, the fork's valids,
       ``points_ready`` and ``norm_points_valid``
     - 0.38 to 1.13
   * - ``sweep_seq``
     - ``job_desc`` to ``demod_exp_adjust``
     - 2.33
   * -
     - ``pulse_state_quiet`` to ``tone_amp``, to the demodulator flags
     - 2.26, 1.08
   * - ``deriv_filter``
     - ``filter_points_data``, ``job_active`` to ``filter_points_ready``
     - 2.22, 1.28
   * - ``readout``
     - ``cmd_acquire``, ``cmd_play``, the slot masks to ``busy``
     - 2.17, 1.34, 0.69
   * - ``bin_assign``
     - ``job_desc`` to ``windows_data``
     - 2.04
   * - ``track``
     - ``report_head``, ``report_idle`` to the tone table commit
     - 1.45, 1.00
   * -
     - ``job_desc`` to ``records_data``
     - 0.25
   * - ``top_glue``
     - ``sweep_kind`` to every hand-off output
     - 1.44
   * -
     - the windows, readies, done flags and commits to their outputs
     - 0.23 to 0.31
   * - ``fb_seq``
     - ``busy``, ``cmd_play_active``, ``job_active`` to ``quiet``
     - 0.90, 0.72, 0.22
   * - ``err_mon``
     - ``job_desc`` to the record data
     - 0.40
   * - ``regs``
     - ``psel``, ``penable`` to ``pslverr`` (chip ports)
     - 0.73

The demodulator, the tone generator and the circle fitter have no such path.
The longest path from a flop to an output and from an input to a flop, clock
to output and setup included:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Unit
     - Flop to output (ns)
     - Input to flop (ns)
   * - ``dma``
     - 5.34, ``seg_records_ready``
     - 6.44, ``csr_ring_tail``
   * - ``dip_detect``
     - 5.59, ``dip_records_data``
     - 5.65, ``deriv_points_data``
   * - ``normalizer``
     - 3.73, ``trace_points_data``
     - 6.55, ``job_cfg``
   * - ``readout``
     - 4.58, ``records_data``
     - 5.46, ``cmd_acquire``
   * - ``sweep_seq``
     - 4.55, ``tone_amp``
     - 5.55, ``job_desc``
   * - ``track``
     - 4.27, ``records_data``
     - 4.62, ``job_halt``
   * - ``deriv_filter``
     - 3.96, ``filter_points_ready``
     - 5.72, ``filter_points_data``
   * - ``regs``
     - 3.40, ``pslverr`` (0.77 on the outputs to units)
     - 4.68, ``paddr``
   * - ``bin_assign``
     - 2.66, ``records_data``
     - 6.61, ``job_desc``
   * - ``err_mon``
     - 2.37, ``sweep_records_data``
     - 4.90, ``sweep_job_active``
   * - ``demod``
     - 2.17, ``ctrl_busy``
     - 2.50, ``flush``
   * - ``circle_fit``
     - 1.69, ``results_idle``
     - 5.79, ``job_desc``
   * - ``fb_seq``
     - 1.08, ``quiet``
     - 5.44, ``job_cfg``
   * - ``tone_gen``
     - 0.86, ``phasor_clip``
     - 6.66, ``pulse_tone_on``
   * - ``top_glue``
     - 0.33, ``lo_locked``
     - 0.33, ``trigger_in``

One chain does not fit one period at these figures. The normalizer's fork
drives the filter points 3.73 ns after its clock, the derivative filter
gives its ready from the point data through 2.22 ns, and the normalizer
takes that ready into its buffer's count of points in flight through
4.74 ns, 10.69 ns in all against 10.27 ns. The same ready goes on through
0.42 ns to ``norm_points_ready``, which the circle fitter and the error
monitor take into their registers through 4.52 and 4.39 ns. The budgets of
that chain (0.38, 0.58 and 0.64) are therefore short on every side.
Synthesis of the wrappers with the budgets (the synthesis step of
``make pnr-UNIT BUILD=0`` on 92cac8f) reports -0.92 ns for the circle
fitter, -0.79 ns for the error monitor, -0.52 ns for the normalizer and
-0.29 ns for the derivative filter, all on this chain, while every layout
of these units met it (section *Results*). Every other unit meets its
budget in synthesis, the tone generator with the least margin (+0.11 ns,
the sweep tone's on flag, which the sweep sequencer drives 3.40 ns after
its clock and the tone generator takes through 6.51 ns). A register in the
filter points' ready, or in the watchers' use of it, would take the chain
apart.

Reduced sizes
-------------

A unit that does not reach a routed layout in about an hour at full size is
laid out with fewer slots from the same configuration. ``SLOTS=N`` on the
make line sets the wrapper's ``NUM_SLOTS`` for one run, and
``UNIT_SLOTS_<build>_<unit>`` in ``syn/units.mk`` sets it for ``make pnr``.
The lane count stays that of the build. Every unit laid out so far reached
a routed layout at full size, so no reduced size is set. The largest, the
demodulator of the large build (550,727 cells), was routed 19 minutes after
its start by ``make pnr-demod BUILD=0 PNR_CORES=2``, synthesis included.

Results
-------

These layouts were taken on the port budgets, each by
``make pnr-UNIT BUILD=0`` (large) or ``BUILD=1`` (small), two to four at a
time on the shared machine, and printed by ``python3 syn/layout_table.py``
over their run folders in the order the runs ended. ``make pnr`` was not run
as one command. Every unit ran with ``PNR_CORES=2`` but the large circle
fitter, which ran with ``PNR_CORES=4`` because its equivalence check with
two threads ended undecided (exit 2) at its budget of 3,600 seconds in an
earlier run of the same layout (the same cells and slacks). Each unit's
RTL, budget, wrapper and effective flow settings on the commit it ran on
are those of 2bddcb0 (checked with ``git diff`` over the unit's RTL folders,
``rtl/pkg``, ``rtl/common``, ``rtl/if``, ``syn/budgets/``,
``syn/constraints.sdc`` and the unit's wrapper, and by reading
``syn/config.mk``):

- the top glue and the demodulator of the large build on 92cac8f, and the
  large derivative filter and tracker on 27449f3,
- the large feedback sequencer and normalizer on 2a1dc97,
- the large dip detector on 8a2b951, and the large register file's second
  attempt on the same commit, whose register file settings were taken
  back later,
- the large DMA engine and the small build's top glue, demodulator,
  derivative filter, tracker, feedback sequencer, normalizer, dip detector,
  DMA engine and register file on 7f1587b,
- the bin assigner of both builds on 8ffde84, the sweep sequencer and the
  tone generator of both builds on e330179, and the error monitor of both
  builds on 7dc2330,
- the readout engine and the circle fitter of both builds on 2bddcb0.

============  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  ==========
Unit          Build  Slots  Cells              Die (um)     Unrouted / DRC  Setup slow  Hold slow  Setup fast  Hold fast  Equivalence  Wall time
============  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  ==========
top_glue      large  16     1,092              135 x 135    0 / 0           +0.561      +0.493     +1.059      +0.203     exit 0       1 min
demod         large  16     555,278            4380 x 4380  0 / 0           +1.157      +0.279     +1.764      +0.132     exit 0       24 min
deriv_filter  large  16     99,236 (4 SRAM)    3102 x 1569  0 / 0           +0.268      +0.216     +1.240      +0.147     exit 0       4 min
track         large  16     40,973             1222 x 1222  0 / 0           +0.152      +0.383     +1.194      +0.187     exit 0       2 min
bin_assign    small  8      120,368            2027 x 2027  0 / 0           +0.234      +0.367     +1.226      +0.180     exit 0       8 min
bin_assign    large  16     130,241            2099 x 2099  0 / 0           +0.187      +0.341     +1.196      +0.176     exit 0       8 min
fb_seq        large  16     3,676 (1 SRAM)     889 x 462    0 / 0           +0.194      +0.204     +0.912      +0.190     exit 0       1 min
normalizer    large  16     73,707 (7 SRAM)    2809 x 1422  0 / 0           +0.049      +0.201     +0.311      +0.034     exit 0       3 min
regs          large  16                                     no layout                                                     not run      unfinished
sweep_seq     large  16     28,752 (2 SRAM)    1718 x 876   0 / 0           +0.047      +0.160     +1.149      +0.179     exit 0       2 min
sweep_seq     small  8      19,654 (2 SRAM)    1551 x 793   0 / 0           +0.132      +0.263     +1.192      +0.183     exit 0       2 min
dip_detect    large  16     243,019            3062 x 3062  0 / 0           +0.159      +0.369     +1.028      +0.161     exit 0       6 min
tone_gen      small  8      114,876            2012 x 2012  0 / 0           +0.685      +0.488     +0.968      +0.155     exit 0       4 min
tone_gen      large  16     459,026            3966 x 3966  0 / 0           +0.609      +0.472     +0.931      +0.087     exit 0       12 min
dma           large  16     75,459             1694 x 1694  0 / 0           +0.132      +0.429     +1.190      +0.086     exit 0       3 min
top_glue      small  8      1,092              135 x 135    0 / 0           +0.561      +0.493     +1.059      +0.203     exit 0       1 min
fb_seq        small  8      3,426 (1 SRAM)     884 x 459    0 / 0           +0.196      +0.187     +0.921      +0.176     exit 0       1 min
track         small  8      27,472             1016 x 1016  0 / 0           +0.121      +0.370     +1.237      +0.175     exit 0       2 min
err_mon       large  16     4,203              394 x 394    0 / 0           +0.138      +0.524     +1.185      +0.198     exit 0       1 min
err_mon       small  8      4,179              394 x 394    0 / 0           +0.045      +0.541     +1.146      +0.196     exit 0       1 min
regs          small  8      58,323             1437 x 1437  0 / 0           -0.041      +0.557     +0.824      -0.010     exit 0       2 min
dma           small  8      75,207             1694 x 1694  0 / 0           +0.235      +0.352     +1.209      +0.076     exit 0       3 min
deriv_filter  small  8      70,984 (2 SRAM)    2546 x 1290  0 / 0           +0.241      +0.209     +1.248      +0.159     exit 0       4 min
dip_detect    small  8      170,570            2570 x 2570  0 / 0           +0.108      +0.379     +1.029      +0.133     exit 0       6 min
normalizer    small  8      73,707 (7 SRAM)    2809 x 1422  0 / 0           +0.049      +0.201     +0.311      +0.034     exit 0       5 min
demod         small  8      163,934            2419 x 2419  0 / 0           +1.460      +0.372     +1.750      +0.136     exit 0       5 min
readout       small  8      198,409 (16 SRAM)  4658 x 2347  0 / 0           +0.101      +0.390     +1.184      +0.083     exit 0       9 min
circle_fit    small  8      132,737 (2 SRAM)   3581 x 1808  0 / 0           +0.681      +0.570     +2.382      +0.176     exit 0       20 min
readout       large  16     391,387 (32 SRAM)  6536 x 3285  0 / 0           -0.032      +0.312     +1.118      +0.067     exit 0       18 min
circle_fit    large  16     149,272 (2 SRAM)   3763 x 1899  0 / 0           +1.066      +0.433     +2.546      +0.146     exit 0       8 min
============  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  ==========

Every routed netlist in the table was proved equal to its RTL. The
normalizer gives the same netlist in both builds.

The register file fails in both builds. Its outputs to the units are
registered and arrive at 0.15 (the job descriptor) and 0.2 of the period,
and the hold repair must delay each of them past the receiver's 0.3 ns hold
time without passing that arrival at the slow corner. In the small build
this left setup 0.041 ns short at ``tone_table_active[15]`` and hold
0.010 ns short at the fast corner at ``pulse_job_desc[223]``. In the large
build the hold repair put about 11,400 buffers in at the clock tree and
4,300 more after global routing, and detailed routing stopped with 1,332
violations, every one within 20 um of the die's edge, where the output pins
take every track. A second attempt with a 30% core and a hold target of
0.1 ns stopped with 1,933, so those settings were taken back. The register
file's outputs need a later arrival (about 0.3 of the period), which the
normalizer's path from ``job_desc`` to its fork data (2.48 ns) does not
allow within the fork's chain, so that path wants a register in the RTL
first.

The readout engine of the large build fails setup at the slow corner after
two attempts, on a registered ``tone_freq`` output that carries over 1 ns
of hold delay cells. The first (27449f3: commands at 0.15 of the period
and a hold target of 0.2 ns) missed by 0.005 ns, the second (the table's
row: commands at 0.2 and a hold target of 0.1 ns) by 0.032 ns.

Of the units that pass, the smallest setup margins are in the small error
monitor (+0.045 ns), the large sweep sequencer (+0.047 ns) and the
normalizer (+0.049 ns, the fork data from ``job_desc``). The fork's chain with the derivative filter and the watchers of
``norm_points_ready``, which synthesis found 0.29 to 0.92 ns short, met in
every layout. No exception was added and the clock was not relaxed.

Results on the former constraints
---------------------------------

The layouts of releases 1.0 and 1.1 below were taken when every port had a
maximum delay of 0.3 of the period, so that a path between two units could
take up to 1.4 periods. They show each unit on its own and not that the
units fit together.

Each row was measured by ``make pnr-UNIT BUILD=0`` (large) or ``BUILD=1``
(small) with ``PNR_CORES=2`` and printed by ``python3 syn/layout_table.py``
from the run folders, in the order the runs ended. ``make pnr`` itself was
not run as one command: the 28 unit targets ran three or four at a time,
each on two cores of its own, on work trees of four commits. The release
tree, commit cfe8041, holds the same files of every unit's hierarchy, its
wrapper, the constraints and the flow settings as the commit each unit ran
on (checked with ``git diff`` over ``rtl/`` and ``syn/``):

- the dip detector of the large build and the tone generator, tracker,
  register file and sweep sequencer of both builds, the small build's
  feedback sequencer and DMA engine on cfe8041 itself,
- the dip detector of the small build on 210f91d, which differs from
  cfe8041 in documents and tests only,
- the error monitor and the bin assigner of both builds on ca2a604, which
  lacks only the dip detector's comb drop rule change,
- the top's glue of both builds on 25f68f4, and the demodulator, readout
  engine, derivative filter and normalizer of both builds and the large
  build's feedback sequencer and DMA engine on 484af7a, which lack the bin
  assigner's and error monitor's idle wait and the dip detector's change.

The machine has eight cores and was shared throughout with simulations
on other cores, at a load average of 8 to 14, so the wall times
(synthesis, layout and equivalence check together) are only a guide. A
first attempt at several of these runs stopped when the disk filled up, and
two runs lost their equivalence check's inputs to a cleanup of another
run. All of those were run again from the start. Slack is in ns, cells are
those of the routed netlist without fill, and Equivalence is the exit code
of the check.

============  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========
Unit          Build  Slots  Cells              Die (um)     Unrouted / DRC  Setup slow  Hold slow  Setup fast  Hold fast  Equivalence  Wall time
============  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========
demod         large  16     550,727            4380 x 4380  0 / 0           +2.490      +0.235     +5.381      +0.092     exit 0       23 min
readout       large  16     398,243 (32 SRAM)  6538 x 3287  0 / 0           +1.509      +0.393     +2.950      +0.093     exit 0       27 min
top_glue      small  8      1,087              135 x 135    0 / 0           +2.183      +0.493     +3.251      +0.204     exit 0       1 min
top_glue      large  16     1,087              135 x 135    0 / 0           +2.183      +0.493     +3.251      +0.204     exit 0       1 min
readout       small  8      202,752 (16 SRAM)  4649 x 2342  0 / 0           +2.203      +0.421     +3.291      +0.164     exit 0       10 min
dip_detect    small  8      170,564            2569 x 2569  0 / 0           +1.621      +0.374     +3.017      +0.170     exit 0       5 min
err_mon       small  8      4,194              398 x 398    0 / 0           +2.310      +0.527     +3.297      +0.194     exit 0       1 min
err_mon       large  16     4,223              398 x 398    0 / 0           +2.303      +0.549     +3.290      +0.196     exit 0       1 min
bin_assign    small  8      117,603            2017 x 2017  0 / 0           +1.177      +0.364     +3.369      +0.177     exit 0       8 min
demod         small  8      164,333            2419 x 2419  0 / 0           +3.378      +0.424     +5.738      +0.130     exit 0       5 min
deriv_filter  large  16     98,151 (4 SRAM)    3101 x 1568  0 / 0           +1.541      +0.439     +2.967      +0.138     exit 0       5 min
bin_assign    large  16     129,700            2099 x 2099  0 / 0           +1.288      +0.349     +3.101      +0.148     exit 0       9 min
deriv_filter  small  8      70,907 (2 SRAM)    2554 x 1294  0 / 0           +1.434      +0.206     +2.931      +0.159     exit 0       4 min
normalizer    large  16     75,198 (7 SRAM)    2807 x 1421  0 / 0           +1.601      +0.424     +3.004      +0.133     exit 0       4 min
dma           large  16     76,234             1697 x 1697  0 / 0           +0.970      +0.492     +2.759      +0.177     exit 0       3 min
normalizer    small  8      75,198 (7 SRAM)    2807 x 1421  0 / 0           +1.601      +0.424     +3.004      +0.133     exit 0       4 min
fb_seq        large  16     3,772 (1 SRAM)     888 x 461    0 / 0           +2.045      +0.263     +3.277      +0.175     exit 0       1 min
dip_detect    large  16     243,552            3071 x 3071  0 / 0           +1.544      +0.354     +3.028      +0.161     exit 0       10 min
tone_gen      small  8      113,917            2011 x 2011  0 / 0           +3.776      +0.489     +5.803      +0.168     exit 0       6 min
track         large  16     37,428             1186 x 1186  0 / 0           +1.728      +0.364     +3.063      +0.178     exit 0       3 min
track         small  8      24,757             971 x 971    0 / 0           +2.143      +0.387     +3.239      +0.184     exit 0       2 min
regs          small  8      56,492             1409 x 1409  0 / 0           +1.874      +0.567     +3.124      +0.166     exit 0       3 min
fb_seq        small  8      3,476 (1 SRAM)     884 x 459    0 / 0           +2.237      +0.237     +3.268      +0.163     exit 0       1 min
dma           small  8      76,219             1695 x 1695  0 / 0           +0.915      +0.514     +2.757      +0.191     exit 0       4 min
sweep_seq     small  8      19,735 (2 SRAM)    1551 x 793   0 / 0           +1.698      +0.167     +3.042      +0.184     exit 0       2 min
regs          large  16     70,401             1585 x 1585  0 / 0           +1.358      +0.531     +2.903      +0.173     exit 0       3 min
sweep_seq     large  16     27,980 (2 SRAM)    1719 x 877   0 / 0           +2.073      +0.255     +3.205      +0.179     exit 0       2 min
tone_gen      large  16     452,798            3969 x 3969  0 / 0           +2.514      +0.414     +5.219      +0.117     exit 0       15 min
============  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========

Every unit in the table is routed with no DRC violation, has no negative
setup or hold slack at either corner, and its routed netlist is proved equal
to its RTL. The equivalence check ran inside every make call. In an
earlier run of the same units, sampled every 3 seconds, the largest
resident memory of one run, summed over its processes, was 11.3 GiB, in the
large tone generator, and the large readout engine and demodulator stayed
below 5.2 GiB. A large unit's run folder holds up to 13 GB of layout
databases, so runs side by side need room on the disk.

The smallest setup margin is that of the DMA engine at the slow corner
(+0.915 ns in the small build, +0.970 ns in the large one). In the small
build the worst path starts at the ``csr_ring_base`` input, runs through
about 5.4 ns of logic (the first ring's address adder, some 30 gates deep)
and one hold delay cell of 0.59 ns, and ends at bit 31 of the ring's
``pad_addr`` register. Its input delay counts from the clock at
``u_dma.bus_fault``, 0.85 ns after the clock port, and the capturing flop
sees the clock at 1.28 ns. In the large build the worst path runs from the
``track_records_valid`` input through the report multiplexer
(``u_report_mux``) to the ``sweep_end_records_ready`` output, with 3.0 ns of
logic against the 4.0 ns that the two port delays and the uncertainty leave
such a path.

The large readout engine, whose setup failed on the former constraints, now
has +1.509 ns at the slow corner. Its worst path runs from the
``cmd_acquire`` input to the ``busy[1]`` output and carries 0.95 ns of hold
delay cells. Both port delays count from the clock at
``u_readout.angle_cos[0]``, which the clock tree reaches 2.53 ns after the
clock port.

The smallest hold margins are at the fast corner, in the large demodulator
(+0.092 ns), readout engine (+0.093 ns) and tone generator (+0.117 ns). In
the demodulator and the tone generator the path runs from a flop through
its output buffer alone to an output (``acq_result_q[641]`` from
``acc_q[641]``, and ``dac_q[16]`` from the second lane's quadrature sum,
where that buffer is a delay cell). Their minimum output delay counts from
the clock at another flop of the unit
(``u_demod.acc_i[0]`` and ``u_tone_gen.amp[0]``), which sees the clock 0.77
and 0.76 ns after the port, about as late as the launching flop. In the
readout engine the path runs from bit 9 of ``rotated_im`` in the fourteenth
rotator (``g_rotate[13]``) through two gates to a bit of the record queue.
Both flops see the clock about 1.2 ns after the port, and the data arrives
0.24 ns after the launching edge, against the 0.15 ns uncertainty.

The hold repair aims at 0.2 ns (``HOLD_SLACK_MARGIN``), but it runs before
detailed routing, and every unit in the table but the top's glue
(+0.204 ns) ends with less than that at the fast corner, the error monitor
(+0.196 ns) being the nearest. No
exception was added and the clock was not relaxed.

The normalizer has no slot or lane parameter that changes its logic, so both
builds give the same netlist and the same layout.

Circle fit
~~~~~~~~~~

The circle fitter and the tracker, which the fit changed, were laid out
again on commit 5efa062 (the fitter's two runs started on 042a68c with the
wrapper and unit list that 5efa062 then committed unchanged), by
``make pnr-circle_fit`` and ``make pnr-track`` with ``BUILD=0`` and ``1`` and
``PNR_CORES=2``, and printed by ``python3 syn/layout_table.py``. The
tracker's rows replace those of the table above. The fitter's rows are
those of its first RTL, which release 1.1 replaced (section *Release
1.1*).

==========  =====  =====  ================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========
Unit        Build  Slots  Cells             Die (um)     Unrouted / DRC  Setup slow  Hold slow  Setup fast  Hold fast  Equivalence  Wall time
==========  =====  =====  ================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========
circle_fit  large  16     150,291 (2 SRAM)  3777 x 1906  0 / 0           +1.923      +0.452     +5.062      +0.151     exit 0       7 min
circle_fit  small  8      134,234 (2 SRAM)  3574 x 1804  0 / 0           +2.231      +0.532     +5.178      +0.169     exit 0       7 min
track       large  16     40,643            1221 x 1221  0 / 0           +1.849      +0.394     +3.117      +0.175     exit 0       3 min
track       small  8      27,353            1015 x 1015  0 / 0           +1.796      +0.360     +3.100      +0.181     exit 0       2 min
==========  =====  =====  ================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========

The fitter's latest path at the slow corner runs in its sequencer, from the
program counter to the register file, which is built of flops (32 words of
44 bits). Synthesis found its own 7.0 ns build period missed by 0.45 ns on
the fitter, while the routed layout meets the 10.42 ns clock with the
margins above.

Release 1.1
~~~~~~~~~~~

For release 1.1 every unit whose files the circle fit or its timing closure
changed was laid out again by ``make pnr-UNIT`` with ``BUILD=0`` and ``1``:
the circle fitter, the register file (decode in the setup cycle), the error
monitor (cycle and watchdog counts), the readout engine (address decode per
memory bank), the normalizer (fit word) and the sweep sequencer (the fit
refusal). The tracker's rows of the section above stand, because its files
are unchanged since 5efa062. The top's glue, the DMA engine and the other
units keep their files of release 1.0. The package's configuration and
descriptor types gained the fit's fields, which only the fitter, the
tracker, the sweep sequencer and the register file read, so these units
were not laid out again. The rows were printed by
``python3 syn/layout_table.py`` over the run folders, and every unit's
files, wrapper, constraints and flow settings are those of the release
tree (checked with ``git diff`` over ``rtl/`` and ``syn/``):

- the normalizer and the sweep sequencer on c712356, with ``PNR_CORES=2``,
- the error monitor on 4acdc2e and the register file on db1ea3b, with
  ``PNR_CORES=2``,
- the readout engine on 20330a0, with ``PNR_CORES=3``,
- the circle fitter on e6188ce, with ``PNR_CORES=2``.

The machine was shared with simulations, synthesis and other layouts at a
load average of 12 to 25, so the wall times are only a guide.

==========  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========
Unit        Build  Slots  Cells              Die (um)     Unrouted / DRC  Setup slow  Hold slow  Setup fast  Hold fast  Equivalence  Wall time
==========  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========
normalizer  large  16     75,379 (7 SRAM)    2809 x 1422  0 / 0           +1.540      +0.465     +2.980      +0.151     exit 0       12 min
sweep_seq   large  16     28,362 (2 SRAM)    1718 x 877   0 / 0           +2.137      +0.172     +3.223      +0.184     exit 0       2 min
normalizer  small  8      75,379 (7 SRAM)    2809 x 1422  0 / 0           +1.540      +0.465     +2.980      +0.151     exit 0       11 min
sweep_seq   small  8      19,739 (2 SRAM)    1551 x 793   0 / 0           +2.086      +0.112     +3.204      +0.187     exit 0       6 min
err_mon     large  16     4,149              394 x 394    0 / 0           +2.300      +0.539     +3.289      +0.197     exit 0       3 min
err_mon     small  8      4,220              394 x 394    0 / 0           +2.301      +0.543     +3.293      +0.194     exit 0       3 min
regs        large  16     72,980             1615 x 1615  0 / 0           +2.375      +0.581     +3.323      +0.174     exit 0       10 min
regs        small  8      56,667             1437 x 1437  0 / 0           +1.840      +0.646     +3.107      +0.171     exit 0       6 min
readout     large  16     398,579 (32 SRAM)  6536 x 3285  0 / 0           +1.706      +0.322     +3.151      +0.128     exit 0       25 min
readout     small  8      203,624 (16 SRAM)  4658 x 2347  0 / 0           +1.483      +0.272     +2.986      +0.062     exit 0       10 min
circle_fit  large  16     151,813 (2 SRAM)   3763 x 1899  0 / 0           +3.136      +0.441     +5.526      +0.175     exit 0       73 min
circle_fit  small  8      133,417 (2 SRAM)   3581 x 1808  0 / 0           +3.330      +0.391     +5.652      +0.160     exit 0       4 min
==========  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========

Each row's equivalence was decided by the check of its own
``make pnr-UNIT`` run, except the circle fitter's. Its check with the
target's job (two threads, ``PNR_CORES=2``, a budget of 3,600 seconds) ended
undecided (exit 2) on the large build, with 3,107 compare points open and
1,074 registers of the RTL without a partner, and was stopped on the small
build. The same job on the same inputs, with four threads instead of two
and a budget of 6,600 seconds on the large build, proved both routed
netlists equal (exit 0) in 8 and 22 minutes. The table's wall times of the
fitter are those of the target's run, the small one up to its routed
netlist. At the slow corner the fitter's setup slack is +3.136 ns (large)
against +1.923 ns for its first RTL, whose latest path ran from the
sequencer's program counter to its register file. The latest path of the
new layout was not read.

Gate-level test
---------------

``make gates BUILD=1`` runs the synthesized netlist of the whole small
design in the simulator, with the PDK's cell models and every register
started at X. It runs two tests: ``ControlsKnownAfterReset`` checks that
every control output (APB ready and error, the AXI valid, ready and last
signals, ``dac_valid``, ``trigger_out``, ``fb_valid``, ``fb_mask`` and
``irq``) is known on each of the 200 cycles after the reset, and that some
were unknown before the first clock edge, and the top-level test
``IdentificationAndResetValues`` reads every register's reset value through
APB. Both start the clock 1 ns after time 0. The tie cells of the netlist
drive their constants only once time 0 has passed, so a clock edge at time 0
lets the SRAM models' assertions see the test and port B write enables at X
and fail, which a first run of the register test did.

Measured by ``make gates BUILD=1`` on the netlist of ``make synth`` of the
release tree (commit cfe8041, 910,066 cells), the two tests one after the
other. ``ControlsKnownAfterReset`` passed: ``pready``, the AXI valid, ready
and last outputs, ``dac_valid``, ``trigger_out``, ``fb_valid``, ``fb_mask``
and ``irq`` were unknown before the first clock edge, and all 13 control
outputs were known on every one of the 200 cycles after the reset (379
seconds in the simulator). ``GateIdentificationAndResetValues`` passed in
453 seconds. The whole target took 14 minutes 41 seconds beside other
simulations and layouts.

On the release tree of 1.1 (commit b8327cd), ``make gates BUILD=1`` ran on
the small build's netlist with the circle fitter (1,027,115 cells), after
``make synth`` of both builds on the same tree. Both tests passed again.
``ControlsKnownAfterReset`` found the same outputs unknown before the
first clock edge as on release 1.0, and all 13 control outputs known on
every one of the 200 cycles after the reset (1,231 seconds in the
simulator), and ``GateIdentificationAndResetValues`` passed
in 1,350 seconds. The two tests took 44 minutes 51 seconds one after the
other, beside other simulations and layouts.

``make gates BUILD=0`` was tried once on the large build's netlist of the
same tree (1,851,792 cells), with a memory limit of 16 GiB set on the run so
that it could not stop other work. Each test grew to the limit and was
stopped: the reset test at 84 ns of simulated time, just after the reset,
and the register test at 568 ns, after 23 register reads. The large build
has therefore not been shown at gate level.
