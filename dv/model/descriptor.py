from dataclasses import dataclass

from .build import Build

JOB_SEARCH = 0
JOB_TRACK = 1
JOB_READOUT = 2
JOB_SEQUENCE = 3

MAX_POINTS = 1024
MAX_TRACK_POINTS = 512
MIN_FIT_POINTS = 32
MAX_DWELL = 4096
MAX_REPEATS_LOG2 = 4
MIN_COMB_POINTS = 64
MIN_STEP_CYCLES = 32
SEGMENT_STEPS = 16


@dataclass
class Descriptor:
    job_type: int = JOB_SEARCH
    comb: bool = False
    divide: bool = False
    trace_normalized: bool = False
    trace: bool = True
    done_irq: bool = True
    tag: int = 0
    repeats_log2: int = 0
    slot_mask: int = 1
    points: int = 128
    start: int = 0
    step: int = 0
    settle: int = 32
    dwell: int = 16
    watchdog: int = 0
    reference_base: int = 0
    expected: int = 0
    match_design: bool = False
    fit: bool = False

    def words(self):
        word0 = (
            (self.job_type & 3)
            | (int(self.comb) << 2)
            | (int(self.divide) << 3)
            | (int(self.trace_normalized) << 4)
            | (int(self.trace) << 5)
            | (int(self.done_irq) << 6)
            | (int(self.fit) << 7)
            | ((self.tag & 0xFF) << 8)
            | ((self.repeats_log2 & 7) << 16)
        )
        word1 = (self.slot_mask & 0xFFFF) | ((self.points & 0x7FF) << 16)
        word4 = (self.settle & 0xFFFF) | ((self.dwell & 0x1FFF) << 16)
        word7 = (self.expected & 0x7F) | (int(self.match_design) << 7)
        return [
            word0,
            word1,
            self.start & 0xFFFFFFFF,
            self.step & 0xFFFFFFFF,
            word4,
            self.watchdog & 0xFFFFFFFF,
            self.reference_base & 0xFFFFFFFF,
            word7,
        ]

    # DERIVED VALUES
    @property
    def repeats(self):
        return 1 << self.repeats_log2

    def slots(self, build: Build):
        """Active slots in position order."""
        masked = [slot for slot in range(build.num_slots) if (self.slot_mask >> slot) & 1]
        if not self.comb and masked:
            return masked[:1]
        return masked

    def dwell_cycles(self, build: Build):
        return self.dwell // build.lanes

    def settle_cycles(self, build: Build):
        return max(self.settle, MIN_STEP_CYCLES - self.repeats * self.dwell_cycles(build))

    def step_cycles(self, build: Build):
        return self.settle_cycles(build) + self.repeats * self.dwell_cycles(build)

    def word(self, position, step_index):
        return (self.start + (position * self.points + step_index) * self.step) & 0xFFFFFFFF

    def segments(self):
        return [(first, min(first + SEGMENT_STEPS, self.points)) for first in range(0, self.points, SEGMENT_STEPS)]

    def error(self, build: Build, tolerance=0):
        """Reason for a descriptor error, or None when the job runs. tolerance is the job's shadowed TOLERANCE."""
        if self.job_type in (JOB_READOUT, JOB_SEQUENCE):
            from .readout import PulseDescriptor

            return PulseDescriptor.from_words(self.words()).error(build)
        if self.points == 0 or self.points > MAX_POINTS:
            return "points"
        if self.dwell == 0 or self.dwell > MAX_DWELL or self.dwell % build.lanes:
            return "dwell"
        if self.repeats_log2 > MAX_REPEATS_LOG2:
            return "repeats"
        if not self.slot_mask & build.mask_bits:
            return "mask"
        if self.job_type == JOB_TRACK and self.points > MAX_TRACK_POINTS:
            return "track points"
        if self.job_type == JOB_TRACK and self.fit and self.points < MIN_FIT_POINTS:
            return "fit points"
        if self.job_type == JOB_SEARCH and self.match_design and not tolerance & 0xFFFFFFFF:
            return "tolerance"
        if self.job_type == JOB_SEARCH and self.comb:
            if self.points < MIN_COMB_POINTS:
                return "comb points"
            if self.dwell & (self.dwell - 1):
                return "comb dwell"
            if (self.points * self.step) % ((1 << 32) // self.dwell):
                return "comb spacing"
        return None
