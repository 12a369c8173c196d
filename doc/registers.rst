Register map
============

The host reaches the block through an APB4 target with 12-bit byte
addresses and 32-bit registers. Every access completes with zero wait
states. While ``rst_n`` is low ``pready`` is low, so no access completes, and
an access may start in the first cycle after reset ends. ``pprot`` is
ignored.

We follow these rules for every register:

- A write with ``pstrb`` other than ``4'hF`` changes only the enabled bytes.
  For the action registers (``CMD``, ``IRQ_STATUS``, ``TONE_COMMIT``) only
  the bits in enabled bytes act. ``MEM_DATA`` sends zero in the disabled
  bytes. Any write to ``PUSH`` pushes, whatever its strobes.
- Reserved bits read as zero and ignore writes.
- Reads of write-only registers return zero without an error.
- Read data is taken in the setup cycle of the access.

``pslverr`` is asserted in the access cycle, and the write has no effect, in
these cases:

- an unmapped address, including one with bits 1:0 not zero (a read returns
  zero),
- a write to a read-only register,
- a push to a full queue (the queue is unchanged),
- a write to a ring's ``BASE`` or ``SIZE`` while the ring's side is active,
  or in the cycle in which a job of that side is dispatched,
- a write to a ring's ``SIZE`` whose new value (after the byte strobes,
  bits 2:0 cleared) is below the ring's ``MIN_SIZE``,
- any access to a per-slot register of a slot at or above ``NUM_SLOTS``,
- a write to ``MEM_DATA`` that breaks the load rule of *Pulse-side
  memories*.

Overview
--------

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 52

   * - Offset
     - Name
     - Access
     - Purpose
   * - 0x000
     - ``ID``
     - RO
     - Block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - Build parameters
   * - 0x008
     - ``CMD``
     - WO
     - Abort and queue flush
   * - 0x00C
     - ``STATUS``
     - RO
     - Queue and side status
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - Interrupt causes
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables
   * - 0x020 to 0x03C
     - ``DESC0`` to ``DESC7``
     - RW
     - Descriptor staging
   * - 0x040
     - ``PUSH``
     - WO
     - Push the staged descriptor
   * - 0x050 to 0x058
     - ``SWEEP_RUN``, ``SWEEP_ABORT``, ``SWEEP_FAIL_ADDR``
     - RO
     - Sweep side status
   * - 0x060 to 0x068
     - ``PULSE_RUN``, ``PULSE_ABORT``, ``PULSE_FAIL_ADDR``
     - RO
     - Pulse side status
   * - 0x100 to 0x134
     - Configuration
     - RW
     - Shadowed into each job when it starts
   * - 0x138
     - ``BUS_TIMEOUT``
     - RW
     - AXI response timeout
   * - 0x13C
     - ``RINGDOWN``
     - RW
     - Pulse-side ring-down time, shadowed
   * - 0x140 to 0x148
     - Detector thresholds
     - RW
     - Threshold mode and noise multiples, shadowed
   * - 0x14C to 0x150
     - ``LO_FREQ``, ``FIT_RESIDUAL_LIMIT``
     - RW
     - Circle fit, shadowed
   * - 0x200 to 0x25C
     - Rings
     - mixed
     - Trace, report and readout rings
   * - 0x260
     - ``SHOT_DROPS``
     - RO
     - Dropped shot records
   * - 0x264
     - ``CAND_DROPS``
     - RO
     - Candidates dropped by the keep rule
   * - 0x400 to 0x4FC
     - ``TONE_STAGE``
     - RW
     - Tone staging entries
   * - 0x500
     - ``TONE_COMMIT``
     - WO
     - Commit staging entries
   * - 0x504
     - ``TONE_PENDING``
     - RO
     - Committed entries not yet active
   * - 0x600 to 0x6FC
     - ``TONE_ACTIVE``
     - RO
     - Active tone table
   * - 0x800 to 0x808
     - ``MEM_SELECT``, ``MEM_ADDR``, ``MEM_DATA``
     - mixed
     - Host writes to the pulse-side memories

Identification and control
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C525641
     - [31:0] constant ``"LRVA"``
   * - 0x004
     - ``BUILD``
     - RO
     - see fields
     - [7:0] ``NUM_SLOTS`` (16 or 8), [15:8] ``LANES`` (4 or 2), [23:16]
       queue depth (16), [31:24] version (1)
   * - 0x008
     - ``CMD``
     - WO
     - 0
     - [0] sweep abort, [1] pulse abort, [2] queue flush
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [4:0] queued descriptors (0 to 16), [8] sweep active, [9] pulse
       active, [10] bus fault, [11] queue full
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] sweep done, [1] pulse done, [2] sweep abnormal end, [3] pulse
       abnormal end, [4] bus fault
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``

``CMD`` bits are pulses. An abort bit pulses the abort of its side in the
next cycle when a job of that side is active in the cycle of the write and
does not end in it, and is ignored otherwise. It is taken in every state of
the job, also after its normal end (*Interface specification*, section
*Errors and job end*).
A flush removes every queued descriptor that has not started. Flushed
descriptors leave no record. Writing 0x5 aborts the sweep job and flushes the
queue in the same cycle, so nothing queued starts in its place.

A done bit of ``IRQ_STATUS`` is set at every end of a job of that side whose
descriptor had its interrupt bit set. An abnormal-end bit is set at every
end with a status other than 0 (ok), whatever the descriptor says. The bus
fault bit is set when the DMA bus fault rises. A cause arriving in the same
cycle as a write that clears it stays set. ``irq`` is the registered OR of
``IRQ_STATUS & IRQ_ENABLE``, so it follows a change one cycle later.

Job queue
---------

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x020 + 4n
     - ``DESCn``
     - RW
     - 0
     - Descriptor word ``n`` (``n`` = 0 to 7)
   * - 0x040
     - ``PUSH``
     - WO
     - 0
     - Any write copies ``DESC0`` to ``DESC7`` to the tail of the queue

The descriptor words are laid out as in *Interface specification*, section
*Descriptor* (``DESC0`` holds word 0, the control word). The staging
registers keep their contents after a push, so a series of similar jobs
needs only the changed words.

The queue holds 16 descriptors. Its head starts as soon as its side is idle
(search and track run on the sweep side, readout and sequence on the pulse
side). The job becomes active in the cycle after the decision, and the next
job of a side can start no earlier than the cycle after the previous job's
done. A head whose side is busy waits, and nothing overtakes it, even a job
of the idle side. A push is refused when the queue is full in the access
cycle, even if the head starts in that cycle.

Side status
-----------

The sweep side's registers are at 0x050 and the pulse side's at 0x060.

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x0
     - ``RUN``
     - RO
     - 0
     - [7:0] tag of the running job (0 when idle), [8] active, [23:16] tag of
       the last ended job, [27:24] its end status
   * - +0x4
     - ``ABORT``
     - RO
     - 0
     - [3:0] status of the last abnormal end, [5:4] AXI response of the
       first failed transaction of that job, [15:8] its tag, [16] valid
   * - +0x8
     - ``FAIL_ADDR``
     - RO
     - 0
     - [31:0] address of the first failed AXI transaction of the last job
       of this side that had one

End status codes are 0 ok, 1 host abort, 2 watchdog, 3 descriptor error,
4 AXI error, 5 bus fault, 6 ring not set up (a ring of the side below its
``MIN_SIZE`` at the job's start) and 7 program error (pulse side). ``ABORT`` is updated at every abnormal end and
keeps its contents until the next one. Its valid bit clears only on reset.
The AXI response field is 0 when the job saw no failed transaction.

Shadowed configuration
----------------------

Each job takes a copy of these registers in the cycle its dispatch is
decided, which is the cycle before its start. A write completing in that
cycle, or during the job, affects only later jobs.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - ``DELAY``
     - RW
     - 0
     - [23:0] loop and cable delay, samples with 8 fraction bits
   * - 0x104
     - ``CLAMP``
     - RW
     - 0x00000001
     - [23:0] threshold mantissa, [31:24] exponent (signed)
   * - 0x108
     - ``MAG_SHIFT``
     - RW
     - 0
     - [7:0] magnitude shift (signed)
   * - 0x10C
     - ``SG_TAPS``
     - RW
     - 2
     - [3:0] filter half taps ``h``, held within 2 to 7
   * - 0x110
     - ``SG_COEF0``
     - RW
     - 0x199A0CCD
     - [15:0] ``c1``, [31:16] ``c2`` (Q1.15, signed)
   * - 0x114
     - ``SG_COEF1``
     - RW
     - 0
     - [15:0] ``c3``, [31:16] ``c4``
   * - 0x118
     - ``SG_COEF2``
     - RW
     - 0
     - [15:0] ``c5``, [31:16] ``c6``
   * - 0x11C
     - ``SG_COEF3``
     - RW
     - 0
     - [15:0] ``c7``
   * - 0x120
     - ``HYSTERESIS``
     - RW
     - 0
     - [31:0] derivative arming level below zero
   * - 0x124
     - ``PROMINENCE``
     - RW
     - 0
     - [31:0] minimum prominence of an accepted dip
   * - 0x128
     - ``TOLERANCE``
     - RW
     - 0
     - [31:0] design match tolerance, frequency word, unsigned
   * - 0x12C
     - ``MIN_SPACING``
     - RW
     - 0x01000000
     - [31:0] minimum tone spacing, frequency word, unsigned
   * - 0x130
     - ``RETUNE_THRESHOLD``
     - RW
     - 0
     - [31:0] smallest drift that retunes, frequency word
   * - 0x134
     - ``CAPTURE_RANGE``
     - RW
     - 0
     - [31:0] largest drift that retunes, frequency word
   * - 0x13C
     - ``RINGDOWN``
     - RW
     - 0x00000100
     - [15:0] ring-down time ``R``, cycles
   * - 0x140
     - ``THRESH_MODE``
     - RW
     - 1
     - [0] 1 takes the detector thresholds from each slot's noise level,
       0 from ``HYSTERESIS`` and ``PROMINENCE``
   * - 0x144
     - ``HYST_MULT``
     - RW
     - 0x00000040
     - [15:0] hysteresis as a multiple of the noise level, 8 fraction bits
   * - 0x148
     - ``PROM_MULT``
     - RW
     - 0x00000380
     - [15:0] prominence as a multiple of the noise level, 8 fraction bits
   * - 0x14C
     - ``LO_FREQ``
     - RW
     - 0
     - [30:0] RF frequency of frequency word 0, in units of 2\ :sup:`16`
       frequency words, [31] lower sideband
   * - 0x150
     - ``FIT_RESIDUAL_LIMIT``
     - RW
     - 0x000CCCCD
     - [31:0] relative RMS residual above which a fit is flagged, 24
       fraction bits

The filter resets to the 5-tap Savitzky-Golay first derivative
(``c1`` = 0.1, ``c2`` = 0.2). A write to ``SG_TAPS`` below 2 stores 2 and one
above 7 stores 7. The clamp resets to a threshold of one unit, which only
guards against a zero reference.

The reset values make a search that the host starts without writing any of
these registers a correct unattended search of a feedline with no design
list:

- ``THRESH_MODE`` resets to 1, so the detector takes its thresholds from
  each slot's measured noise level. The noise multiples reset to 0.25 and
  3.5 times that level, which suit an unattended search at any noise level
  (see *Dip detector*, section *Thresholds*).
- ``MIN_SPACING`` resets to 2\ :sup:`24`, 1/256 of the sample rate
  (1.5 MHz in the large build and 0.75 MHz in the small one). This is
  narrower than the spacing of the resonators of one feedline, and it keeps
  two candidates near the bottom of one dip from taking two slots, which a
  spacing of zero would allow.
- ``TOLERANCE`` resets to zero. No one value suits the fabrication spread
  of every chip, so a search that matches against the design list is
  refused with a descriptor error while its ``TOLERANCE`` is zero (see
  *Interface specification*, section *Descriptor*). A search without the
  design list does not read it.
- ``HYSTERESIS`` and ``PROMINENCE`` reset to zero and are read only when
  ``THRESH_MODE`` is 0. A host that selects the absolute thresholds must set
  them to the scale of the measurement first.

Unused bits of ``THRESH_MODE``, ``HYST_MULT`` and ``PROM_MULT`` read as
zero. Offset 0x154 is unmapped.

``LO_FREQ`` and ``FIT_RESIDUAL_LIMIT`` are read only by fit jobs (see
*Interface specification*, section *Circle fit*). The LO frequency and its
sideband share one register, so that a job never shadows half of an update.
One unit of ``LO_FREQ`` is 2\ :sup:`16` frequency words, about 5.9 kHz in
the large build, which keeps the RF frequency within 10\ :sup:`-6`. At its
reset value 0 a fit reports no quality factors. The residual limit resets to
0.05.

``RINGDOWN`` sets how long before the end of a free interval, and for how
long at the start of every pulse job, the pulse side is not quiet (see
*Interface specification*, section *Quiet time*). Its reset value of 256
cycles covers the ring-down of a high-Q readout resonator. Note that the
register sits after ``BUS_TIMEOUT``, which is not shadowed.

Rings and bus
-------------

Ring ``r`` (0 trace, 1 report, 2 readout) has its registers at
0x200 + 0x20 r. The trace and report rings belong to the sweep side and the
readout ring to the pulse side.

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x0
     - ``BASE``
     - RW
     - 0
     - [31:3] base byte address, [2:0] read as zero
   * - +0x4
     - ``SIZE``
     - RW
     - 0
     - [23:3] size in bytes, [2:0] read as zero
   * - +0x8
     - ``HEAD``
     - RO
     - 0
     - [23:0] head byte offset, owned by the block
   * - +0xC
     - ``TAIL``
     - RW
     - 0
     - [23:3] tail byte offset, owned by the host, [2:0] read as zero
   * - +0x10
     - ``MIN_SIZE``
     - RO
     - see text
     - [23:3] smallest size that ``SIZE`` takes, bytes, [2:0] read as zero
   * - 0x138
     - ``BUS_TIMEOUT``
     - RW
     - 0x1000
     - [15:0] cycles to wait for an AXI response, 0 disables
   * - 0x260
     - ``SHOT_DROPS``
     - RO
     - 0
     - [31:0] shot records dropped in the readout engine's queue or on a
       full readout ring, saturating
   * - 0x264
     - ``CAND_DROPS``
     - RO
     - 0
     - [15:0] candidates dropped by the bin assigner's keep rule in the
       current or last sweep-side job, saturating at 65,535

Offsets +0x14 to +0x1C of each ring are unmapped. An accepted write to
``BASE`` or ``SIZE`` initializes the ring in the next cycle: its head and
sequence number return to zero. ``MIN_SIZE`` is twice the ring's longest
record: 16 (``NUM_SLOTS`` + 1) bytes for the trace ring, 112 for the report
ring (its longest record is the 7-word FIT record) and 16 (``NUM_SLOTS`` + 2)
for the readout ring (272, 112 and 288 in the large build, 144, 112 and 160
in the small one). A write to ``SIZE`` below it
gets ``pslverr``, so ``SIZE`` is either 0, its reset value, or at least
``MIN_SIZE``. A ring of size 0 takes no record, and a job that starts while a
ring of its side has size 0 ends with status 6 (*Interface specification*,
section *Records and rings*). ``SHOT_DROPS`` is cleared by reset and by an
initialization of the readout ring. ``CAND_DROPS`` is cleared by reset and
at the start of every sweep-side job, and counts each cycle with
``err_events.cand_overflow``. ``BUS_TIMEOUT`` is not
shadowed and acts on the DMA at once.

Tone table
----------

Slot ``s`` has a staging entry at 0x400 + 0x10 s and an active entry at
0x600 + 0x10 s, with the same layout.

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x0
     - ``FREQ``
     - RW (stage), RO (active)
     - 0
     - [31:0] frequency word
   * - +0x4
     - ``AMP``
     - RW (stage), RO (active)
     - 0
     - [15:0] amplitude, unsigned
   * - +0x8
     - ``ANGLE``
     - RW (stage), RO (active)
     - 0
     - [15:0] discriminator rotation, turns times 2\ :sup:`16`
   * - +0xC
     - ``THRESHOLD``
     - RW (stage), RO (active)
     - 0
     - [31:0] discriminator threshold, signed
   * - 0x500
     - ``TONE_COMMIT``
     - WO
     - 0
     - [15:0] one bit per slot
   * - 0x504
     - ``TONE_PENDING``
     - RO
     - 0
     - [15:0] committed entries waiting for their slot's pulse boundary

Every slot keeps three copies of its entry: the staging copy that the host
writes, a pending copy and the active copy that the tone generator and the
pulse side use. Writing ``TONE_COMMIT`` copies each selected slot's staging
entry whole into its pending copy and marks it pending. Bits of slots at or
above ``NUM_SLOTS`` are ignored. A pending entry is copied whole into the
active copy in the first cycle in which the slot is not busy with a pulse
(a play, or an acquisition issued and not ended), and the pending bit clears
in the same step. With the slot idle the new entry is active two cycles
after the commit write.

The sweep side also commits whole entries, one slot per cycle, straight into
the pending copy. When the host and the sweep side commit the same slot in
the same cycle, the host's entry is kept and the sweep side's is lost. A
commit to a slot that is already pending replaces the pending entry.

Pulse-side memories
-------------------

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x800
     - ``MEM_SELECT``
     - RW
     - 0
     - [1:0] target: 0 envelope, 1 weight, 2 program, 3 design list
   * - 0x804
     - ``MEM_ADDR``
     - RW
     - 0
     - [15:0] word address of the next write
   * - 0x808
     - ``MEM_DATA``
     - WO
     - 0
     - [31:0] data written to the selected memory at ``MEM_ADDR``

Each write to ``MEM_DATA`` sends one word to the selected memory in the next
cycle and then increments ``MEM_ADDR`` (wrapping at 2\ :sup:`16`), so a
block is loaded by one address write and a series of data writes. The word
layout of each memory is given with the unit that owns it. The program
memory (``MEM_SELECT`` 2) takes two words per instruction, as described in
*Interface specification*, section *Sequence job*.

The envelope (``MEM_SELECT`` 0) and weight (``MEM_SELECT`` 1) memories hold
1,024 rows of one 16-bit value per slot. Word address ``w`` holds the values
of slots ``2m`` (bits 15:0) and ``2m + 1`` (bits 31:16) of row ``w / H``,
with ``H = NUM_SLOTS / 2`` and ``m = w mod H``. Addresses of ``1,024 H`` and
above are ignored. Envelope values are unsigned and weights are signed. A
word is written whole and takes effect before any later APB access
completes. The memories keep their contents over reset, and their contents
after power-up are unknown.

The envelope, weight and program memories can be loaded only while no pulse
job is active, and the design list only while no sweep job is active. A
``MEM_DATA`` write that breaks this rule, or that completes in the cycle in
which a job of that side is dispatched, gets ``pslverr``, writes nothing and
leaves ``MEM_ADDR`` unchanged. A write that completes in the cycle before the
dispatch decision lands in the memory before the job starts.

Design list
~~~~~~~~~~~

With ``MEM_SELECT`` 3, word ``n`` is design frequency ``n`` of the bin
assigner, a 32-bit frequency word (signed). The list holds ``NUM_SLOTS``
words, and writes at ``MEM_ADDR`` ``NUM_SLOTS`` or above are ignored. The
list is cleared by reset and keeps its contents from job to job. A search
uses it when its descriptor word 7 bit 7 is set, and then takes its first
``min(E, NUM_SLOTS)`` words, ``E`` being word 7 bits 6:0. The host must
load it sorted ascending. The load rule below keeps the list unchanged
while a search runs. The host cannot read the list back.

``TOLERANCE`` and ``MIN_SPACING`` are used as given in *Interface
specification*, section *Resonator assignment*. The bin assigner needs no
register of its own.
