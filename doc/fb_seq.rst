Feedback sequencer
==================

The feedback sequencer (``lr_fb_seq``) runs every pulse-side job. It issues
plays and acquisitions to the readout engine on ``lr_pulse_cmd_if``, waits
on cycles, triggers and results, branches on the latest state mask, drives
``trigger_out`` and decides when the pulse side is quiet. A readout job is a
fixed shot loop built from the descriptor, and a sequence job runs a program
from the instruction memory. What the sequencer does at the ports is given in
*Interface specification*, sections *Pulse-side jobs* to *Quiet time* and
*Pulse-side job end*. This note covers how it is built.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Port
     - Type
     - Use
   * - ``job``
     - ``lr_job_if.unit``
     - Pulse job: start, active, descriptor, shadowed ``ringdown``, halt
   * - ``cmd``
     - ``lr_pulse_cmd_if.sequencer``
     - Commands out, engine status in
   * - ``busy``
     - input, ``NUM_SLOTS``
     - Busy slots from the readout engine
   * - ``quiet``
     - output
     - ``pulse_state.quiet``
   * - ``trigger_seen``
     - input
     - ``trigger_in`` after the two-flop synchronizer
   * - ``trigger_out``
     - output, registered
     - Trigger output port
   * - ``host_mem_*``
     - inputs
     - Host writes forwarded by the register file
   * - ``desc_error``
     - output, pulse
     - Descriptor refused, one cycle after the start
   * - ``finished``
     - output, pulse
     - Normal end reached, to the error monitor
   * - ``program_error``, ``error_cause``
     - output, pulse
     - Program error and its cause bits, to the error monitor

Program memory
--------------

The 256 instructions of 64 bits sit in one 256 x 64 single-port SRAM macro
behind ``lr_ram_sp`` (``lr_fb_program``). The host writes a low word into a
holding register and the high word writes the whole instruction, so the RAM
sees one write per instruction. The register file refuses program loads
while a pulse job is active or being dispatched, so a host write and a fetch
never meet on the single port. The checker asserts this.

Fetch and execute
-----------------

An instruction is read in the cycle before it executes. In the execute cycle
the next address is formed from the RAM output (address plus one, the branch
target, or the loop stack entry) and presented to the RAM in the same cycle,
so a taken branch or a jumping ``NEXT`` costs no extra cycle. A running
program reads the RAM in every cycle, whether or not the instruction moves
on, so the RAM's enable does not wait for the decode. Only a wait, ``END`` or
a program error leaves ``RUN`` without moving on, and none of them reads the
RAM output again: a counted interval, a trigger wait and a result wait run
from their own registers, and the instruction after a wait is read again in
its last cycle.

The path from the macro's output through the branch compare and an address
multiplexer back into the macro's address input must fit one cycle. The
macro's clock-to-output time takes about half the period at the slow corner,
and it leaves even less of the shorter period that synthesis builds for
(*Tools*, section *Synthesis*). So as little as possible follows the RAM output: the wait
counter, the program counter and the resume address load in every running
cycle, so their inputs hang on a few instruction bits rather than on the
whole decode, and a program error only ends the job, so it gates no register
but the state, the error outputs and the free flag. If the path still fails
after placement, the fix is to read both successors ahead, not an extra
cycle per branch, because the instruction timing is part of the
specification.

The free-interval compare of a wait (``K >= R + 2``) takes ``R + 2`` from
the shadowed configuration, so only a compare, and no subtraction, follows
the RAM output.

Commands, the trigger output and the error pulses are registered, so an
instruction executed in cycle ``e`` issues in ``e + 1``. A halt or an
``overlap`` report in the execute cycle drops that cycle's command.

States
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Work
   * - ``IDLE``
     - No job, or the job has stopped and waits for the error monitor
   * - ``RUN``
     - One instruction, or one shot of a readout job, per cycle
   * - ``COUNT``
     - A counted interval: the lead of ``R`` cycles, a timed wait, a shot
       gap or the ring-down tail after a free trigger wait
   * - ``TRIGGER``
     - Waiting for a trigger edge
   * - ``RESULT``
     - Waiting for the outstanding acquisition's result
   * - ``DRAIN``
     - After ``END``, waiting until nothing is outstanding and the engine
       holds no shot record

One 32-bit down counter serves every counted interval. A wait of ``K``
cycles loads ``K`` itself in its execute cycle, and the last cycle of the
wait is the one in which the counter reads 2, which is also the cycle that
fetches the next instruction. The count field thus goes from the RAM output
into the counter with no adder, and a wait of one cycle, or of zero taken
as one, is told by its upper 31 bits being zero. A readout job reuses the
same counter for its shot gaps with ``K = T``, and the lead and the ring-down
tail load ``R + 1``. In a counted interval the next cycle is free while the
counter is above ``R + 2``. The counter steps down in two 16-bit halves, the upper
half only when the lower one is zero, because a borrow through all 32 bits
missed the clock in the full-chip synthesis report.

The loop stack has four entries of an 8-bit return address and a 16-bit
count, in flops. The program counter carries a ninth bit while it advances,
so running past address 255 is seen as a carry and reported instead of
wrapping.

Quiet time
----------

``quiet`` is the one output that is not registered:

``quiet = !active || (free && !play_pending && !play_active && !acq_pending && busy == 0)``

``free`` is a flop set one cycle ahead from the interval counter, so it is
high exactly in the cycles of a free interval that lie at least ``R`` cycles
before its end. ``play_pending`` covers the cycle of a play's issue, before
the engine raises ``play_active``, and ``acq_pending`` covers an acquisition
from its issue through its result. Both are redundant with the engine's
``busy`` as the engine is specified, but they keep the sequencer safe if
``busy`` ever lags an issue.

A free trigger wait cannot know its end, so it is quiet up to and including
the edge cycle and then runs ``R`` more cycles in ``COUNT`` before the next
instruction.

Errors and job end
------------------

Illegal instructions, stack overflow and underflow, the program counter
carry and an ``overlap`` report from the engine all raise ``program_error``
with one bit per cause in the cycle after they are seen. The sequencer goes
to ``IDLE`` at once and issues nothing more. The error monitor then halts the
job. A halt from any other cause sends the sequencer to ``IDLE`` in the cycle
of the halt. A ``trigger_out`` pulse that has started is not cut short.

After ``END`` the sequencer pulses ``finished`` in the first cycle in which no
play or acquisition is outstanding and the engine reports ``records_idle``.
The error monitor treats it as the side's chain end (see *Error monitor*).

Assertions
----------

``lr_fb_seq_checker`` is bound to the unit and checks:

- a program never issues a play and an acquisition in one cycle,
- every fetch outside an execute cycle (a job's start or a wait's end) is
  followed by an execute cycle, and every execute cycle of a program comes
  after a fetch in the cycle before,
- a host write to the program memory never meets a fetch,
- plays and acquisitions come only from an execute cycle of an active job
  with no halt, and nothing runs in the cycle after a halt,
- ``quiet`` is never high while a slot is busy, in the cycle of an issue or
  in a job's first cycle,
- the loop stack holds at most four entries, is never pushed full or popped
  empty,
- the trigger counter only runs with the output high, and ``finished`` comes
  only in an active job without a program error.

Testing
-------

The top-level tests are in ``test_sequence``. They run a loopback feedline
(the ADC beat is the DAC beat four cycles earlier) and compute every
expected cycle from a Python model of the instruction timing written from the
specification: the readout job's plays on the DAC port and its results on
``fb_valid``, a mid-circuit measurement that branches on the mask and plays
conditionally, trigger waits and nested loops on ``trigger_out``, each program
error, the watchdog, a host abort, refused descriptors, quiet time beside a
running search, a reset in mid-program with an access in the first cycle
after it, and the memory load rule, including every cycle of the hand-over
between two queued pulse jobs.
