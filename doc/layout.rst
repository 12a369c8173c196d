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
``syn/config.mk``, and one constraint file, ``syn/constraints.sdc``, through
the stock OpenROAD-flow-scripts on IHP SG13G2. ``make pnr-UNIT BUILD=1``
lays out one unit of the small build (``BUILD=0`` for the large one), and
``make pnr`` lays out all of them, one at a time, and fails if any unit fails.
The tools that run each step are listed in ``tools/README.rst``.

Units
-----

The small glue of the top level goes with the unit that it feeds. The two
input synchronizers (four flops) and the multiplexers of the window and
tone table hand-off between the tracker and the bin assigner are not laid
out.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Make name
     - Wrapper
     - Contents
   * - ``err_mon``
     - ``lr_err_mon_wrap``
     - Error monitor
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
     - 3.125 ns maximum (0.3 of the period), 0.4 ns minimum, driven by ``sg13g2_buf_4``
   * - Output delay
     - 3.125 ns maximum, -0.3 ns minimum (a 0.3 ns hold time at the receiver), 0.02 pF load
   * - Corners
     - ``slow`` (1.08 V, 125 C) and ``fast`` (1.32 V, -40 C, macros at -55 C)
   * - Hold repair margin
     - 0.2 ns (``HOLD_SLACK_MARGIN``)
   * - Floorplan
     - 35% core utilization, placement density 0.6, pins on every track
   * - Units with SRAM macros
     - Core aspect ratio 0.5, because the single-port macros are 784 um wide
   * - Fill
     - ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only, because decap cells break rule M1.b

The constraints hold no exception. The layout reads ``syn/constraints.sdc``
alone, so the reset is timed as any other input. ``syn/synthesis.sdc`` adds a
false path from ``rst_n`` for synthesis only, because before placement the
reset is one unbuffered net of full fan-out.

The power grid (``syn/pdn.tcl``) has a TopMetal1 and TopMetal2 ring, Metal1
rails on the rows and TopMetal1 and TopMetal2 stripes. The SRAM macros have
their ``VDD!``, ``VDDARRAY!`` and ``VSS!`` pins on Metal4. A macro grid lays
Metal5 stripes across every macro, joined to the Metal4 pins below and the
TopMetal1 stripes above, and ``VDD!`` and ``VDDARRAY!`` are both joined to
``VDD``.

Reduced sizes
-------------

A unit that does not reach a routed layout in about an hour at full size is
laid out with fewer slots from the same configuration. ``SLOTS=N`` on the
make line sets the wrapper's ``NUM_SLOTS`` for one run, and
``UNIT_SLOTS_<build>_<unit>`` in ``syn/units.mk`` sets it for ``make pnr``.
The lane count stays that of the build. Every unit laid out so far reached
a routed layout at full size, so no reduced size is set. The largest, the
demodulator of the large build (556,233 cells), was routed 42 minutes after
its start on two cores, synthesis included.

Results
-------

Each row was measured by ``make pnr-UNIT BUILD=0`` (large) or ``BUILD=1``
(small) with ``PNR_CORES=2``, and printed by ``python3 syn/layout_table.py
build/pnr``. Two layouts ran at once on six cores of a shared eight-core
machine. Its load average was between 5 and 20, so the wall times
(synthesis, layout and equivalence check together) are only a guide. Slack
is in ns, cells are those of the routed netlist without fill, and
Equivalence is the exit code of the check.

The rows of the error monitor, register file, sweep sequencer and readout
engine were measured on the RTL of commit ab5474d. The other rows were
measured on the RTL of commit abc4800, and the files of their units are the
same in both.

============  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========
Unit          Build  Slots  Cells              Die (um)     Unrouted / DRC  Setup slow  Hold slow  Setup fast  Hold fast  Equivalence  Wall time
============  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========
deriv_filter  small  8      71,560 (2 SRAM)    2554 x 1294  0 / 0           +0.795      +0.321     +2.676      +0.167     exit 0       12 min
deriv_filter  large  16     98,792 (4 SRAM)    3101 x 1568  0 / 0           +1.014      +0.268     +2.743      +0.160     exit 0       21 min
normalizer    small  8      75,908 (7 SRAM)    2807 x 1421  0 / 0           +0.615      +0.451     +2.578      +0.157     exit 0       17 min
normalizer    large  16     75,908 (7 SRAM)    2807 x 1421  0 / 0           +0.615      +0.451     +2.578      +0.157     exit 0       19 min
demod         small  8      164,623            2419 x 2419  0 / 0           +3.572      +0.317     +5.711      +0.136     exit 0       26 min
demod         large  16     556,233            4380 x 4380  0 / 0           +2.191      +0.120     +5.219      +0.106     exit 0       50 min
tone_gen      small  8      113,382            2011 x 2011  0 / 0           +3.539      +0.379     +5.871      +0.165     exit 0       16 min
tone_gen      large  16     451,519            3969 x 3969  0 / 0           +1.082      +0.459     +4.681      +0.138     exit 0       35 min
track         large  16     37,650             1186 x 1186  0 / 0           +2.469      +0.230     +3.381      +0.188     exit 0       4 min
dma           large  16     76,254             1697 x 1697  0 / 0           +1.226      +0.291     +2.875      +0.180     exit 0       8 min
bin_assign    large  16     129,152            2088 x 2088  0 / 0           +1.035      +0.175     +3.150      +0.173     exit 0       19 min
dip_detect    large  16     242,489            3064 x 3064  0 / 0           +1.086      +0.013     +2.750      +0.098     exit 0       15 min
dip_detect    small  8      171,864            2569 x 2569  0 / 0           +1.066      +0.177     +2.788      +0.150     exit 0       9 min
bin_assign    small  8      118,702            2015 x 2015  0 / 0           +1.105      +0.491     +2.963      +0.171     exit 0       16 min
track         small  8      24,775             971 x 971    0 / 0           +2.707      +0.345     +3.490      +0.184     exit 0       3 min
dma           small  8      75,872             1695 x 1695  0 / 0           +1.570      +0.338     +3.008      +0.168     exit 0       6 min
fb_seq        small  8      3,455 (1 SRAM)     884 x 459    0 / 0           +2.514      +0.182     +3.386      +0.166     exit 0       2 min
fb_seq        large  16     3,725 (1 SRAM)     888 x 461    0 / 0           +1.960      +0.176     +3.370      +0.201     exit 0       2 min
err_mon       small  8      4,079              397 x 397    0 / 0           +2.887      +0.237     +3.546      +0.179     exit 0       2 min
err_mon       large  16     4,096              397 x 397    0 / 0           +2.695      +0.211     +3.542      +0.191     exit 0       1 min
sweep_seq     small  8      19,868 (2 SRAM)    1551 x 793   0 / 0           +2.568      +0.250     +3.448      +0.178     exit 0       3 min
sweep_seq     large  16     28,559 (2 SRAM)    1719 x 877   0 / 0           +1.277      +0.148     +2.861      +0.179     exit 0       3 min
regs          small  8      55,123             1409 x 1409  0 / 0           +1.470      +0.420     +2.960      +0.144     exit 0       4 min
regs          large  16     67,484             1585 x 1585  0 / 0           +0.907      +0.342     +2.726      +0.179     exit 0       5 min
readout       small  8      212,679 (16 SRAM)  4649 x 2342  0 / 0           +0.025      +0.514     +2.433      +0.162     exit 0       16 min
readout       large  16     417,477 (32 SRAM)  6538 x 3287  0 / 0           -0.226      +0.188     +2.623      +0.103     exit 0       31 min
============  =====  =====  =================  ===========  ==============  ==========  =========  ==========  =========  ===========  =========

Every unit in the table is routed with no DRC violation. Every unit but the
large readout engine has no negative slack at either corner and its routed
netlist is proved equal to its RTL. The smallest margin that is met is the
setup slack of the small readout engine at the slow corner (+0.025 ns). Its worst path runs from the
``rst_n`` input, which is timed as any other input, through about 5.5 ns of
hold delay cells and the reset's buffer tree to a synchronously reset
register of the weight memory's forwarding logic. The hold repair puts those
delay cells on the input because the clock tree's insertion delay (2.3 ns at
the slow corner) is far above the 0.4 ns minimum input delay. The figure is
met as it stands, and no exception was added for it.

The setup slack of the large sweep sequencer at the slow corner fell from
+2.353 ns on the older RTL to +1.277 ns. Its worst path runs from the
``job_desc`` input through the wrapper's combinational logic to the
``demod_exp_adjust`` output, with 1.2 ns of hold delay cells on the input.

The normalizer has no slot or lane parameter that changes its logic, so both
builds give the same netlist and the same layout. The bin assigner's check,
which had ended undecided after its budget of 3,600 seconds on RTL older
than the keep rule, now passes in about 10 minutes in both builds. The
tracker, DMA engine, feedback sequencer and sweep sequencer of the small
build, and the last two of the large one, had been laid out before on the
same RTL and gave the same figures again.

The large readout engine fails. Its setup slack at the slow corner is
-0.226 ns on one endpoint, the address pin ``A_ADD`` of the third envelope
SRAM bank. The path starts at the ``job_halt`` input and carries about
5.2 ns of hold delay cells and a chain of buffers across the 6.5 mm die. As
in the small build, the hold repair adds the delay cells because the clock
tree's insertion delay exceeds the 0.4 ns minimum input delay, and here the
wires are longer. Its routed netlist is proved equal to its RTL. That check was
run alone by the equivalence step of ``make pnr-readout BUILD=0
PNR_CORES=2`` (its make target is in ``tools/flow.mk``), with ``BUILD_DIR`` set to a folder that links to the layout's netlists, once the
routed netlist was written, while the layout was still writing its GDS, and
passed in 379 seconds. The wall time is that of the layout alone. ``make pnr`` does not
pass until this path is mended. No exception was added and the clock was
not relaxed.

The small readout engine's equivalence check was stopped once and rerun
alone by the same equivalence step with ``BUILD=1``, where it passed
in 219 seconds. Its wall time is the layout's 12 minutes and that run
together.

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
current RTL (906,606 cells), on commit b3034c7. ``ControlsKnownAfterReset``
passed: ``pready``, the AXI valid, ready and last outputs, ``dac_valid``,
``trigger_out``, ``fb_valid``, ``fb_mask`` and ``irq`` were unknown before
the first clock edge, and all 13 control outputs were known on every one of
the 200 cycles after the reset (528 seconds of wall time).
``IdentificationAndResetValues`` passed in 608 seconds. The two tests first
ran side by side, and the register test was stopped by the machine running
out of memory (each simulation of the netlist takes about 9 GB beside the
layouts that ran then), so it was run again alone with ``PYTEST_ARGS="-k
test_register_reset_values"``. The large build was not run at gate level.
