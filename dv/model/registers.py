from dataclasses import dataclass

from .build import Build

ID_VALUE = 0x4C525641
QUEUE_DEPTH = 16
VERSION = 1


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str  # RO, RW, WO, W1C
    reset: int = 0
    mask: int = 0xFFFFFFFF  # bits that store on a write (RW) or read back (RO)
    minimum: int = 0  # a write of a smaller value is refused (ring sizes)


# CONTROL
ID = 0x000
BUILD = 0x004
CMD = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
DESC = 0x020
PUSH = 0x040
SWEEP_RUN = 0x050
SWEEP_ABORT = 0x054
SWEEP_FAIL_ADDR = 0x058
PULSE_RUN = 0x060
PULSE_ABORT = 0x064
PULSE_FAIL_ADDR = 0x068

# CONFIGURATION
DELAY = 0x100
CLAMP = 0x104
MAG_SHIFT = 0x108
SG_TAPS = 0x10C
SG_COEF = 0x110
HYSTERESIS = 0x120
PROMINENCE = 0x124
TOLERANCE = 0x128
MIN_SPACING = 0x12C
RETUNE_THRESHOLD = 0x130
CAPTURE_RANGE = 0x134
BUS_TIMEOUT = 0x138
RINGDOWN = 0x13C
THRESH_MODE = 0x140
HYST_MULT = 0x144
PROM_MULT = 0x148
LO_FREQ = 0x14C
FIT_RESIDUAL_LIMIT = 0x150

# RINGS
RING_TRACE = 0
RING_REPORT = 1
RING_READOUT = 2
SHOT_DROPS = 0x260
CAND_DROPS = 0x264

# TONE TABLE AND MEMORIES
TONE_STAGE = 0x400
TONE_COMMIT = 0x500
TONE_PENDING = 0x504
TONE_ACTIVE = 0x600
MEM_SELECT = 0x800
MEM_ADDR = 0x804
MEM_DATA = 0x808

# DETECTOR THRESHOLDS
THRESH_ABSOLUTE = 0
THRESH_NOISE = 1
MULT_ONE = 0x100
HYST_MULT_RESET = 0x0040
PROM_MULT_RESET = 0x0380
MIN_SPACING_RESET = 1 << 24  # 1/256 of the sample rate

# CIRCLE FIT
LO_FREQ_LOWER = 1 << 31  # lower sideband
LO_FREQ_UNITS_MASK = 0x7FFFFFFF
FIT_RESIDUAL_RESET = 0x000CCCCD  # 0.05 with 24 fraction bits

# CMD BITS
CMD_SWEEP_ABORT = 1 << 0
CMD_PULSE_ABORT = 1 << 1
CMD_FLUSH = 1 << 2

# IRQ BITS
IRQ_SWEEP_DONE = 1 << 0
IRQ_PULSE_DONE = 1 << 1
IRQ_SWEEP_ABNORMAL = 1 << 2
IRQ_PULSE_ABNORMAL = 1 << 3
IRQ_BUS_FAULT = 1 << 4

# STATUS BITS
STATUS_SWEEP_ACTIVE = 1 << 8
STATUS_PULSE_ACTIVE = 1 << 9
STATUS_BUS_FAULT = 1 << 10
STATUS_QUEUE_FULL = 1 << 11


def ring_base(ring):
    return 0x200 + 0x20 * ring


def ring_min_size(ring, num_slots):
    """MIN_SIZE: twice the ring's longest record, in bytes."""
    words = {RING_TRACE: num_slots + 1, RING_REPORT: 7, RING_READOUT: num_slots + 2}[ring]
    return 16 * words


def build_value(build: Build):
    return build.num_slots | (build.lanes << 8) | (QUEUE_DEPTH << 16) | (VERSION << 24)


def register_map(build: Build):
    """Every mapped register with its access type, reset value and stored bits."""
    regs = [
        Register("ID", ID, "RO", ID_VALUE),
        Register("BUILD", BUILD, "RO", build_value(build)),
        Register("CMD", CMD, "WO"),
        Register("STATUS", STATUS, "RO"),
        Register("IRQ_STATUS", IRQ_STATUS, "W1C", 0, 0x1F),
        Register("IRQ_ENABLE", IRQ_ENABLE, "RW", 0, 0x1F),
    ]
    regs += [Register(f"DESC{n}", DESC + 4 * n, "RW") for n in range(8)]
    regs += [
        Register("PUSH", PUSH, "WO"),
        Register("SWEEP_RUN", SWEEP_RUN, "RO"),
        Register("SWEEP_ABORT", SWEEP_ABORT, "RO"),
        Register("SWEEP_FAIL_ADDR", SWEEP_FAIL_ADDR, "RO"),
        Register("PULSE_RUN", PULSE_RUN, "RO"),
        Register("PULSE_ABORT", PULSE_ABORT, "RO"),
        Register("PULSE_FAIL_ADDR", PULSE_FAIL_ADDR, "RO"),
        Register("DELAY", DELAY, "RW", 0, 0x00FFFFFF),
        Register("CLAMP", CLAMP, "RW", 1),
        Register("MAG_SHIFT", MAG_SHIFT, "RW", 0, 0xFF),
        Register("SG_TAPS", SG_TAPS, "RW", 2, 0xF),
        Register("SG_COEF0", SG_COEF, "RW", 0x199A0CCD),
        Register("SG_COEF1", SG_COEF + 4, "RW"),
        Register("SG_COEF2", SG_COEF + 8, "RW"),
        Register("SG_COEF3", SG_COEF + 12, "RW", 0, 0xFFFF),
        Register("HYSTERESIS", HYSTERESIS, "RW"),
        Register("PROMINENCE", PROMINENCE, "RW"),
        Register("TOLERANCE", TOLERANCE, "RW"),
        Register("MIN_SPACING", MIN_SPACING, "RW", MIN_SPACING_RESET),
        Register("RETUNE_THRESHOLD", RETUNE_THRESHOLD, "RW"),
        Register("CAPTURE_RANGE", CAPTURE_RANGE, "RW"),
        Register("BUS_TIMEOUT", BUS_TIMEOUT, "RW", 0x1000, 0xFFFF),
        Register("RINGDOWN", RINGDOWN, "RW", 0x100, 0xFFFF),
        Register("THRESH_MODE", THRESH_MODE, "RW", THRESH_NOISE, 0x1),
        Register("HYST_MULT", HYST_MULT, "RW", HYST_MULT_RESET, 0xFFFF),
        Register("PROM_MULT", PROM_MULT, "RW", PROM_MULT_RESET, 0xFFFF),
        Register("LO_FREQ", LO_FREQ, "RW"),
        Register("FIT_RESIDUAL_LIMIT", FIT_RESIDUAL_LIMIT, "RW", FIT_RESIDUAL_RESET),
    ]
    for ring, name in enumerate(("TRACE", "REPORT", "READOUT")):
        base = ring_base(ring)
        regs += [
            Register(f"{name}_BASE", base, "RW", 0, 0xFFFFFFF8),
            Register(f"{name}_SIZE", base + 4, "RW", 0, 0x00FFFFF8, ring_min_size(ring, build.num_slots)),
            Register(f"{name}_HEAD", base + 8, "RO", 0, 0x00FFFFFF),
            Register(f"{name}_TAIL", base + 12, "RW", 0, 0x00FFFFF8),
            Register(f"{name}_MIN_SIZE", base + 16, "RO", ring_min_size(ring, build.num_slots), 0x00FFFFF8),
        ]
    regs.append(Register("SHOT_DROPS", SHOT_DROPS, "RO"))
    regs.append(Register("CAND_DROPS", CAND_DROPS, "RO", 0, 0xFFFF))
    for slot in range(build.num_slots):
        for table, access in ((TONE_STAGE, "RW"), (TONE_ACTIVE, "RO")):
            prefix = "TONE_STAGE" if table == TONE_STAGE else "TONE_ACTIVE"
            base = table + 0x10 * slot
            regs += [
                Register(f"{prefix}{slot}_FREQ", base, access),
                Register(f"{prefix}{slot}_AMP", base + 4, access, 0, 0xFFFF),
                Register(f"{prefix}{slot}_ANGLE", base + 8, access, 0, 0xFFFF),
                Register(f"{prefix}{slot}_THRESHOLD", base + 12, access),
            ]
    regs += [
        Register("TONE_COMMIT", TONE_COMMIT, "WO"),
        Register("TONE_PENDING", TONE_PENDING, "RO"),
        Register("MEM_SELECT", MEM_SELECT, "RW", 0, 0x3),
        Register("MEM_ADDR", MEM_ADDR, "RW", 0, 0xFFFF),
        Register("MEM_DATA", MEM_DATA, "WO"),
    ]
    return regs


def slot_register_out_of_build(offset, build: Build):
    """True for a per-slot tone register of a slot at or above NUM_SLOTS."""
    for table in (TONE_STAGE, TONE_ACTIVE):
        if table <= offset < table + 0x100:
            return (offset - table) // 0x10 >= build.num_slots
    return False


def unmapped_offsets(build: Build):
    """A sample of word offsets that hold no register."""
    mapped = {reg.offset for reg in register_map(build)}
    candidates = [0x018, 0x01C, 0x044, 0x04C, 0x05C, 0x06C, 0x070, 0x0FC, 0x14C, 0x150, 0x154, 0x158, 0x1FC, 0x264, 0x268, 0x3FC,
                  0x508, 0x5FC, 0x700, 0x7FC, 0x80C, 0xFFC]
    unmapped = [offset for offset in candidates if offset not in mapped and not slot_register_out_of_build(offset, build)]
    unaligned = [ID + 1, DELAY + 2, ring_base(RING_TRACE) + 3, TONE_STAGE + 1]
    return unmapped + unaligned
