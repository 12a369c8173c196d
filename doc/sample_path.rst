Sample path
===========

The sample path is two units. The tone generator (``lr_tone_gen``) keeps one
numerically controlled oscillator per slot, turns its phase into a unit
phasor and sums the scaled phasors of all slots into the DAC stream. The
demodulator (``lr_demod``) mixes every ADC beat with the conjugate of every
slot's unit phasor and integrates the products per slot, for sweep points and
for readout windows. Both units are built at full size in each build, so the
large build has 16 slots of 4 lanes and the small build 8 slots of 2 lanes.

Tone generator
--------------

Oscillators
~~~~~~~~~~~

Every slot has a 32-bit base phase. In each cycle the base advances by
``LANES`` times the slot's increment, and lane ``k`` of the beat uses the base
plus ``k`` increments (modulo 2^32). The increment is the frequency word of the
slot's owner in turns times 2^32 per sample, two's complement. A frequency
change replaces the increment and never touches the base, so the phase stays
continuous across every step.

The owner of a slot is decided in every cycle:

- the pulse side if ``pulse_tone.on[s]`` is high,
- else the sweep side if ``sweep_tone.on[s]`` is high,
- else nobody. The amplitude is then zero and the last increment is held, so
  the oscillator keeps running.

A sweep-side amplitude is forced to zero while ``pulse_state.quiet`` is low.
The oscillator keeps running at the sweep frequency, so the tone comes back
phase-continuous when quiet time returns. ``quiet`` is sampled with the tone
inputs and takes effect with the same latency.

Unit phasor
~~~~~~~~~~~

The phase splits into the quadrant ``q = phase[31:30]`` and the 30-bit
position ``p = phase[29:0]``. For a 30-bit argument ``x`` the first-quadrant
sine is::

   i = x[29:22]
   d = x[21:14] - 128                     (signed, -128 to 127)
   s(x) = T[i] + ((d * S[i]) >>> 8)
   T[i] = round(32767 * sin((i + 0.5) * pi / 512))
   S[i] = round(T[255 - i] * pi / 512)

With ``~p`` the 30-bit complement of ``p``, the quadrants unfold as follows.

===  ===========  ===========
q    sine         cosine
===  ===========  ===========
0    ``s(p)``     ``s(~p)``
1    ``s(~p)``    ``-s(p)``
2    ``-s(p)``    ``-s(~p)``
3    ``-s(~p)``   ``s(p)``
===  ===========  ===========

``s(x)`` lies in 0 to 32767 for every argument, so sine and cosine fit 16
signed bits and never reach -32768. Phase bits 13 to 0 are not used. The
tables are the constant module ``lr_qtable``, written by
``scripts/gen_qtable.py``. Each slot and lane has its own two lookups (direct
and mirrored argument), because every phasor is needed in every cycle.

DAC sum
~~~~~~~

For each lane the DAC samples are::

   I = saturate16((sum over slots of (amp_s * cos_s) << (3 - atten_s) + 2^17) >>> 18)
   Q = saturate16((sum over slots of (amp_s * sin_s) << (3 - atten_s) + 2^17) >>> 18)

``amp`` is the owner's unsigned 16-bit amplitude and ``atten`` its 2-bit
attenuation. The shift applies to the full-precision product and the only
rounding is the final one, so each attenuation step is exactly 6 dB up to
rounding noise. A single slot at amplitude 32767 and attenuation 0 gives
samples up to 32766. The complex tone of a slot is ``amp * exp(j * phase)``.

The clip flag of a beat is set when any lane of I or Q saturated on that beat.

Latency
~~~~~~~

A change at the ``tone_src`` inputs (or at ``quiet``) appears at the DAC port
exactly ``D_TONE = 8`` cycles later. The unit phasors on ``lr_phasor_if``
belong to the beat on the DAC port in the same cycle, and so do ``clip`` and
``sweep_owned``.

A row below gives the stage whose registers hold the result in cycle ``c + n``
for an input change in cycle ``c``.

=====  ================================================  ==============
Cycle  Work                                              Adder levels
=====  ================================================  ==============
1      owner select, amplitude mute, lane offsets        one, 32 bits
2      lane phases and the sine table lookups            one, 32 bits
3      slope product ``d * S[i]`` (8 x 9 bits, signed)   none
4      ``s(x)`` and quadrant signs, shifted amplitude    one and negation
5      amplitude partial products (four, 10 x 9 bits)    none
6      product, the sum of the partial products          one tree, 35 bits
7      slot pairs                                        one, 39 bits
8      slot total, rounding, saturation (DAC port)       three, 39 bits
=====  ================================================  ==============

Every multiplier of both units is the shared pipelined multiplier
``lr_mul``. It loads its operands into registers of its own, which synthesis
keeps apart, registers the partial products in the next cycle and their sum
in the cycle after. Each partial product takes a part of at most 12 bits of
each operand with its sign or zero bit, and the sum is one adder tree with a
single carry chain. The amplitude multiplier takes the amplitude shifted left
by ``3 - atten``, which is exact because the product keeps full precision,
and the unit phasor from the value ahead of the phasor register of its lane,
so its operand registers are the cycle 4 registers and the latency is
unchanged. Each slot and lane thus has two copies of the shifted amplitude,
one for the cosine product and one for the sine product, and no register
drives more than one product array. The slot sum is a pairwise tree, with
one level in the cycle after the multiplier and the rest in the next cycle.
The phasors are delayed by four registers to stay aligned with the DAC port.
The lane offsets ``k * inc`` are registered next to the increment in cycle 1,
from the same selected frequency word, so each lane phase in cycle 2 is the
base plus one registered offset.

The sine tables read the lane phase before its register, in cycle 2, and
their outputs go straight into the registers of the slope product, with the
fraction as the signed offset ``d`` (its top bit flipped). The slope product
is a single 8 x 9 array with no adder behind it, so it has one stage of its
own in cycle 3 and is the one multiplier outside ``lr_mul``. The lane phase
registers remain for the checks of the phase accumulators.

``dac_valid`` and ``phasor.valid`` are low for the first 8 cycles after reset
and the DAC samples are zero until then, so no value from before reset reaches
the port.

Demodulator
-----------

Port time
~~~~~~~~~

Every control input of ``lr_demod_ctrl_if`` and ``lr_acq_if`` is in ADC port
time. A signal in cycle ``c`` refers to the ADC beat on the port in cycle
``c``, mixed with the phasors that ``lr_phasor_if`` carries in cycle ``c``.
The demodulator does not delay the oscillator, so the loop delay from the DAC
port to the ADC port shows up as a phase that is linear in frequency. The
sweep settle time must cover ``D_TONE`` plus the loop delay.

Mixing and sweep integration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ADC sample ``x`` is multiplied by the conjugate of the unit phasor ``u``
of the same slot and lane, at full precision::

   y_i = x_i * cos + x_q * sin
   y_q = x_q * cos - x_i * sin

The lane sum of ``y`` is added into signed 50-bit I and Q integrators, one
pair per slot::

   acc = (acc_first ? 0 : acc) + lane_sum       when acc_en and adc_valid and slots[s]

A beat with ``acc_en`` and ``adc_valid`` low changes no integrator. Note that
this also holds for a beat that carries ``acc_first``, so the point then keeps
the previous contents. The point is flagged (gap) and the sequencer measures
it again.

The point flags are latched over the point and cleared by ``flag_first``. The
flags of the ``flag_first`` beat itself are kept.

============  ==========================================================
Flag          Set by a beat with
============  ==========================================================
``adc_over``  any lane's ``adc_over``, with ``acc_en`` and ``adc_valid``
``gap``       ``acc_en`` and ``adc_valid`` low
``dac_clip``  ``phasor.clip``, with ``flag_en``
============  ==========================================================

``flag_en`` runs from ``D_TONE`` cycles after the step's first settle cycle
to its last dwell beat, so the clip flag sees the step's own DAC beats only
and none of the step or attenuation before it. The settle covers ``D_TONE``
plus the loop delay, so every sample that reaches the integral is still
covered. With a settle shorter than ``D_TONE``, ``flag_en`` opens with the
dwell. The other point flags (``unlock``, ``clamp``, ``retried``,
``flagged``) leave the demodulator as zero.

Point dump
~~~~~~~~~~

``ctrl.dump`` may come with the last dwell beat or in any later cycle. In port
cycle ``c`` it takes the flags (including those of beat ``c``), ``slots`` and
``exp_adjust``. When the integrators have caught up, every slot of ``slots`` is
copied to hold registers in one cycle, including beat ``c`` if it was a dwell
beat. The hold registers are serialized one slot per cycle in ascending slot
order as ``dump_t``. The first transfer is in cycle ``c + 8`` and the last in
``c + 7 + K`` for ``K`` slots. ``ctrl.busy`` is high from ``c + 1`` through the
cycle of the last transfer. The dump stream ignores ``ready``, and the checker
asserts that ``ready`` is high with every transfer.

Both units take one beat per cycle without a stall. A point of ``K`` slots
keeps the serializer busy for ``K + 7`` cycles after its dump, well inside the
32-cycle minimum step.

Each point is converted to block floating point on the way out::

   sh   = smallest shift >= 0 with acc_i >>> sh and acc_q >>> sh in signed 24 bits
   mant = acc >>> sh                                   (arithmetic, floor)
   exp  = sh + exp_adjust                              (8 bits, signed)

``sh`` is at most 26. The shift is found from the highest bit position where
bit ``k`` and bit ``k - 1`` of I or Q differ.

Readout windows
~~~~~~~~~~~~~~~

The readout side uses the same mixers and integrators. For each beat of a
window the slot's lane sum is rounded to 24 bits and multiplied by the
window's signed 16-bit weight before it is accumulated::

   r   = (lane_sum + 2^(DROP - 1)) >>> DROP            DROP = 10 (large), 9 (small)
   acc = (acc_first[s] ? 0 : acc) + r * weight[s]      when acc_en[s] and adc_valid

``r`` always fits 24 bits, because ``|y|`` stays below 2^31.
``acq.dump[s]`` in port cycle ``c`` raises ``result_valid[s]`` in cycle
``c + 8``. ``result_i`` and ``result_q`` are the integrators themselves and
hold the window's result in exactly that cycle, since the next window may
start to overwrite them in the cycle after.

Sharing the integrators
~~~~~~~~~~~~~~~~~~~~~~~

A slot has one pair of integrators. A readout beat reaches the integrators
two cycles after a sweep beat of the same port cycle, and where both update
one slot in the same cycle the readout beat wins and the sweep beat is lost.
The sweep side only integrates in quiet time and restarts a step that
overlapped a readout, so such a point is always measured again.

Latency
~~~~~~~

=====  ===============================================  ===============
Cycle  Work                                             Adder levels
=====  ===============================================  ===============
1      mixing operand registers, flag latches           none
2      mixing partial products (four of 9 x 9 bits)     none
3      mixing products, four per slot and lane          one tree, 32 bits
4      lane pairs of the two products of each output    one tree, 35 bits
5      lane total, rounded lane sum to the weight       one, or 3 inputs
6      sweep integrators                                one, 50 bits
6      weight partial products (six of 9 x 9 bits)      none
7      weighted product from the partial products       one tree, 40 bits
8      readout integrators                              one, 50 bits
=====  ===============================================  ===============

A row gives the stage whose registers hold the result in cycle ``c + n`` for
a beat on the port in cycle ``c``.

The pulse-side result delay is 8 cycles: ``acq.dump`` in port cycle ``c``
raises ``result_valid`` in cycle ``c + 8``, and the integrators hold the
window's result in that cycle. This delay is part of the feedback latency,
whose budget in the specification is 24 cycles from the end of the
integration window. Every stage added on the weighted path (mixing, lane
sums, weight multiplier or integrator) costs the budget one cycle.

Each mixer output is ``x_i * cos + x_q * sin`` or ``x_q * cos - x_i * sin``,
formed by four ``lr_mul`` multipliers of 16 x 16 bits per slot and lane. The
ADC samples and the phasors go from the ports straight into their operand
registers, which are the port registers of the data path, so each sample
register drives one product array only and the mixing adds no stage. The
two products of an output are added in the lane pair stage, together with
those of the neighbouring lane, as one adder tree with one carry chain. The
weight multiplier (24 x 16 bits) loads the rounded lane sum into its operand
registers in place of a register of its own, and its weight from the last
stage of the weight's wait.

Flush
~~~~~

``flush`` (the sweep side's halt) clears the flag latches, the dump in flight,
the hold registers' pending slots and the serializer in the same cycle. A dump
in the flush cycle is ignored. The readout side is not affected.

Range and errors
----------------

The integrators cannot overflow within the descriptor limits. A sweep point
integrates at most 4,096 samples times 16 repeats, each below 2^31, and a
1,024-cycle readout window adds at most 2^38 per beat. The checker asserts
that no integrator update leaves 50 bits.

A dump while ``ctrl.busy`` is high is a protocol error of the sequencer. The
checker flags it, and the hardware restarts the serializer with the new
point.

Assertions
----------

The checkers are ``lr_tone_gen_checker`` and ``lr_demod_checker``, bound to
their units. With ``FORMAL`` defined the tone generator checker keeps only
``a_phase_continuous_formal``, a single clocked expression that formal tools
read.

=============================  ================================================
Assertion                      Rule
=============================  ================================================
``a_phase_continuous``         lane 0 phase = previous lane 0 phase plus
                               ``LANES`` times the previous increment, every
                               slot, every cycle
``a_phase_continuous_formal``  the same rule as one clocked expression
``a_lane_phase``               lane ``k`` phase = lane 0 phase + ``k`` increments
``a_owner_exclusive``          a slot is never owned by both sides
``a_pulse_amplitude``          a pulse-owned slot plays the pulse amplitude
``a_sweep_quiet``              a sweep-owned slot is silent outside quiet time
``a_dump_not_held``            ``ready`` is high with every dump transfer
``a_dump_ascending``           dump slots ascend within a point
``a_dump_slot_in_range``       dump slots lie within the build
``a_no_dump_while_busy``       no ``ctrl.dump`` while ``ctrl.busy``
``a_acc_no_overflow``          no integrator update leaves 50 bits
``a_phasor_valid_in_dwell``    integration only while the phasors are valid
``c_dwell_on_foreign_slot``    cover: a sweep dwell on a slot the sweep side
                               does not own (a readout took it)
=============================  ================================================

Timing
------

We time both units in the full-chip synthesis (``make synth``) at the slow
corner (1.08 V, 125 C) with the 10.42 ns clock. The figures are the static
timing of the unplaced netlist (ideal clocks, wires by fan-out, no repair),
with synthesis building for its own shorter period (*Tools*, section
*Synthesis*). Every multiplier of the design is ``lr_mul``, with operand
registers of its own, its partial products and its sum in stages of their
own. Only the sine tables' slope products keep a single stage, fed from the
table registers.

=======================================  ===========  ===========
Worst setup slack                        Large build  Small build
=======================================  ===========  ===========
Tone generator, amplitude products       +0.64 ns     +0.30 ns
Demodulator, weight partial products     +0.61 ns     +0.65 ns
=======================================  ===========  ===========

Neither unit has a failing endpoint in either build. The mixing multipliers
come next, at +0.64 ns (large) and +0.78 ns (small). The worst paths of both
units run from an operand register into its partial product array.

Synthesis trades the slack that its own layout estimate shows for area, so
each multiplier is built just fast enough for the shorter period, and the
static timing comes out a few tenths of a nanosecond above the clock on the
largest partial product arrays of every unit alike. More room on these paths
needs a shorter synthesis period, which the program memory's read path of
the feedback sequencer limits (*Feedback sequencer*, section *Fetch and
execute*).

Limits
------

- The two units have no unit testbench of their own. They are tested at the
  top level.
- ``phasor.valid`` and ``phasor.sweep_owned`` are driven but not used inside
  the demodulator.
- The timing above has 0.30 ns to spare on the small build's amplitude
  products, which is less than the figures moved by between synthesis runs
  of nearly the same text (*Tools*, section *Synthesis*).
