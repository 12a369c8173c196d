Layout
======

The design is laid out unit by unit, because the whole block is far past
what the router handles in reasonable time (1.66 million cells in the large
build and 0.81 million in the small one after ``make synth``). Each unit sits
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
The lane count stays that of the build. Every unit that has been laid out so
far ran at full size, so no reduced size is set yet.

Results
-------

Each row was measured by ``make pnr-UNIT BUILD=0`` (large) or ``BUILD=1``
(small) and printed by ``python3 syn/layout_table.py build/pnr``. The
layouts ran one at a time on three cores (``PNR_CORES=3``, two for the
large error monitor and feedback sequencer) of a shared eight-core machine whose load average stayed near 20, so the wall times
(synthesis, layout and equivalence check together) are longer than on a
quiet machine. Slack is in ns, cells are those of the routed netlist
without fill, and Equivalence is the exit code of the check. These rows
were measured on RTL older than the landed one, before the job end paths,
the candidate keep rule and the shared pipelined multiplier were merged.
The error monitor, feedback sequencer and sweep sequencer of both builds,
and the register file, tracker and DMA engine of the small build, were then laid out
again on the landed RTL with two cores each. Every one routed with no DRC
violation, no negative slack at either corner and an equivalence exit of 0
(``make pnr-UNIT``). The README's table gives those figures.

==========  =====  =====  ===============  ===========  ==============  ==========  =========  ==========  =========  ===========  =========
Unit        Build  Slots  Cells            Die (um)     Unrouted / DRC  Setup slow  Hold slow  Setup fast  Hold fast  Equivalence  Wall time
==========  =====  =====  ===============  ===========  ==============  ==========  =========  ==========  =========  ===========  =========
dip_detect  small  8      151,486          2412 x 2412  0 / 0           +1.572      +0.279     +3.002      +0.154     exit 0       21 min
err_mon     small  8      3,882            393 x 393    0 / 0           +2.429      +0.222     +3.560      +0.185     exit 0       4 min
fb_seq      small  8      3,760 (1 SRAM)   894 x 465    0 / 0           +2.440      +0.234     +3.382      +0.170     exit 0       3 min
regs        small  8      55,347           1401 x 1401  0 / 0           +2.167      +0.310     +3.288      +0.153     exit 0       9 min
bin_assign  small  8      78,910           1679 x 1679  0 / 0           +1.751      +0.286     +3.311      +0.162     exit 2       73 min
dma         small  8      77,904           1706 x 1706  0 / 0           +1.110      +0.322     +2.824      +0.178     exit 0       27 min
err_mon     large  16     3,882            393 x 393    0 / 0           +2.429      +0.222     +3.560      +0.185     exit 0       6 min
fb_seq      large  16     3,797 (1 SRAM)   897 x 466    0 / 0           +2.477      +0.206     +3.390      +0.181     exit 0       3 min
sweep_seq   small  8      19,480 (2 SRAM)  1551 x 793   0 / 0           +2.654      +0.110     +3.447      +0.181     exit 0       4 min
sweep_seq   large  16     27,758 (2 SRAM)  1717 x 876   0 / 0           +2.398      +0.154     +3.347      +0.176     exit 0       4 min
==========  =====  =====  ===============  ===========  ==============  ==========  =========  ==========  =========  ===========  =========

Every unit in the table is routed with no DRC violation and no negative
slack at either corner. The bin assigner of the small build still fails:
its equivalence check ended undecided (exit 2) when its budget of 3,600
seconds ran out, with 483 compare points open. Its wall time of 73 minutes
is mostly that check.

Not laid out yet:

* The derivative filter, normalizer, readout engine, demodulator and tone
  generator in both builds, and the tracker of the large build, for lack
  of time.
* The register file, dip detector, bin assigner and DMA engine of the large
  build, for lack of time. The dip detector of the small build took 21
  minutes at 151,486 cells. The large one has twice the slots and was not
  tried, so whether it needs a reduced slot count is open.

``make pnr`` runs all of these as well, so it will not pass until each of
them has been laid out and passes.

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

Measured by ``make gates BUILD=1`` on the netlist of ``make synth`` (807,101
cells), synthesized from the same older RTL as the layouts. ``ControlsKnownAfterReset`` passed: ``pready``, the AXI valid,
ready and last outputs and ``dac_valid`` were unknown before the first
clock edge, and all 13 control outputs were known on every one of the 200
cycles after the reset (208 cycles in 26 minutes of wall time).
``IdentificationAndResetValues`` passed on a second run, in 42 minutes. The
large build was not run, because the small one already takes most of an
hour on the shared machine.
