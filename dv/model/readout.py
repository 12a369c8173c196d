from dataclasses import dataclass, field

from .build import Build
from .descriptor import JOB_READOUT, JOB_SEQUENCE
from .nco import PHASE_MASK, phasor_int, to_signed
from .records import Header

ROWS = 1024
MAX_LENGTH = 1024
PROGRAM_DEPTH = 256
STACK_DEPTH = 4

# MEMORY SELECT
MEM_ENVELOPE = 0
MEM_WEIGHT = 1
MEM_PROGRAM = 2
MEM_DESIGN = 3

# LATENCIES
PLAY_TO_DAC = 12
PLAY_ACTIVE_TAIL = 3
ACQ_TO_WINDOW = 3
WINDOW_TO_RESULT = 14
WINDOW_TO_FEEDBACK = 15
BUSY_TO_OWNER = 9
TONE_LATENCY = 8
FEEDBACK_LIMIT = 24  # the requirement, cycles after the window ends

RECORD_QUEUE = 2
TYPE_SHOT = 0x10

# OPCODES
OP_PLAY = 0x1
OP_ACQUIRE = 0x2
OP_WAIT = 0x3
OP_BRANCH = 0x4
OP_TRIGGER = 0x5
OP_LOOP = 0x6
OP_NEXT = 0x7
OP_END = 0x8

WAIT_CYCLES = 0
WAIT_TRIGGER = 1
WAIT_RESULT = 2

# PROGRAM ERROR CAUSES (error record word 3, from bit 41)
CAUSE_ILLEGAL = 1 << 0
CAUSE_OVERFLOW = 1 << 1
CAUSE_UNDERFLOW = 1 << 2
CAUSE_OVERRUN = 1 << 3
CAUSE_OVERLAP = 1 << 4

STATUS_PROGRAM = 7


def readout_drop(build: Build):
    return 9 if build.small else 10


# INSTRUCTIONS
def play(slots, row, length):
    return (OP_PLAY << 60) | ((length & 0x7FF) << 32) | ((row & 0x3FF) << 16) | (slots & 0xFFFF)


def acquire(slots, row, length, delay=0, record=True):
    return (OP_ACQUIRE << 60) | ((delay & 0xFFFF) << 44) | ((length & 0x7FF) << 32) | (int(record) << 26) | ((row & 0x3FF) << 16) | (slots & 0xFFFF)


def wait(count, mode=WAIT_CYCLES, free=False):
    return (OP_WAIT << 60) | (int(free) << 34) | ((mode & 3) << 32) | (count & 0xFFFFFFFF)


def branch(select, value, target):
    return (OP_BRANCH << 60) | ((target & 0xFF) << 32) | ((value & 0xFFFF) << 16) | (select & 0xFFFF)


def trigger(width):
    return (OP_TRIGGER << 60) | (width & 0xFF)


def loop(count):
    return (OP_LOOP << 60) | (count & 0xFFFF)


def next_():
    return OP_NEXT << 60


def end():
    return OP_END << 60


def program_words(instructions):
    """MEM_DATA words of a program loaded from address 0: low word, then high word."""
    words = []
    for instruction in instructions:
        words += [instruction & 0xFFFFFFFF, (instruction >> 32) & 0xFFFFFFFF]
    return words


def table_words(build: Build, rows):
    """MEM_DATA words of envelope or weight rows, rows[r][s] for each slot, from row 0."""
    half = build.num_slots // 2
    words = []
    for values in rows:
        for pair in range(half):
            words.append((values[2 * pair] & 0xFFFF) | ((values[2 * pair + 1] & 0xFFFF) << 16))
    return words


# DESCRIPTORS
@dataclass
class PulseDescriptor:
    job_type: int = JOB_READOUT
    tag: int = 0
    done_irq: bool = True
    slot_mask: int = 1
    watchdog: int = 0
    # readout job
    play_row: int = 0
    play_length: int = 16
    weight_row: int = 0
    acq_length: int = 16
    period: int = 200
    shots: int = 1
    acq_delay: int = 0
    free_gaps: bool = False
    # both
    integrals: bool = False
    program_start: int = 0

    def words(self):
        word0 = (self.job_type & 3) | (int(self.done_irq) << 6) | ((self.tag & 0xFF) << 8)
        return [
            word0,
            self.slot_mask & 0xFFFF,
            (self.play_row & 0x3FF) | ((self.play_length & 0x7FF) << 16),
            (self.weight_row & 0x3FF) | ((self.acq_length & 0x7FF) << 16),
            self.period & 0xFFFFFF,
            self.watchdog & 0xFFFFFFFF,
            (self.shots & 0xFFFF) | ((self.program_start & 0xFF) << 16),
            (int(self.integrals) << 8) | (int(self.free_gaps) << 9) | ((self.acq_delay & 0xFFFF) << 16),
        ]

    @classmethod
    def from_words(cls, words):
        return cls(
            job_type=words[0] & 3,
            tag=(words[0] >> 8) & 0xFF,
            done_irq=bool((words[0] >> 6) & 1),
            slot_mask=words[1] & 0xFFFF,
            play_row=words[2] & 0x3FF,
            play_length=(words[2] >> 16) & 0x7FF,
            weight_row=words[3] & 0x3FF,
            acq_length=(words[3] >> 16) & 0x7FF,
            period=words[4] & 0xFFFFFF,
            watchdog=words[5],
            shots=words[6] & 0xFFFF,
            program_start=(words[6] >> 16) & 0xFF,
            integrals=bool((words[7] >> 8) & 1),
            free_gaps=bool((words[7] >> 9) & 1),
            acq_delay=(words[7] >> 16) & 0xFFFF,
        )

    def error(self, build: Build):
        if not self.slot_mask & build.mask_bits:
            return "mask"
        if self.job_type == JOB_SEQUENCE:
            return None
        if self.shots == 0 or self.period == 0:
            return "shots or period"
        for length in (self.play_length, self.acq_length):
            if length == 0 or length > MAX_LENGTH:
                return "length"
        return None


# TONE ENTRIES
@dataclass(frozen=True)
class ToneEntry:
    freq: int = 0
    amp: int = 0
    angle: int = 0
    threshold: int = 0


def play_amplitude(amplitude, envelope):
    return (amplitude * envelope + (1 << 15)) >> 16


def angle_after_retune(angle, delta, delay):
    """Discriminator angle corrected for a frequency change, rounded half up."""
    delta = to_signed(delta & PHASE_MASK, 32)
    return (angle - ((delta * delay + (1 << 23)) >> 24)) & 0xFFFF


# ACQUISITION ARITHMETIC
def lane_sum(adc_i, adc_q, cosine, sine):
    """Complex lane sum of one beat mixed with the conjugate unit phasor."""
    total_i = 0
    total_q = 0
    for x_i, x_q, c, s in zip(adc_i, adc_q, cosine, sine):
        x_i = int(x_i)
        x_q = int(x_q)
        c = int(c)
        s = int(s)
        total_i += x_i * c + x_q * s
        total_q += x_q * c - x_i * s
    return total_i, total_q


def round_lane_sum(value, build: Build):
    drop = readout_drop(build)
    return (value + (1 << (drop - 1))) >> drop


def integral(beats, build: Build):
    """Weighted integral over (adc_i, adc_q, valid, cosine, sine, weight) beats, or None without a valid beat."""
    total_i = 0
    total_q = 0
    seen = False
    for adc_i, adc_q, valid, cosine, sine, weight in beats:
        if not valid:
            continue
        seen = True
        y_i, y_q = lane_sum(adc_i, adc_q, cosine, sine)
        total_i += round_lane_sum(y_i, build) * weight
        total_q += round_lane_sum(y_q, build) * weight
    return (total_i, total_q) if seen else None


def rotate(z_i, z_q, angle):
    cosine, sine = phasor_int((angle & 0xFFFF) << 16)
    return (z_i * cosine + z_q * sine) >> 33, (z_q * cosine - z_i * sine) >> 33


def state(v_re, threshold):
    return int(v_re > to_signed(threshold & 0xFFFFFFFF, 32))


# SHOT RECORDS
@dataclass
class ShotRecord:
    tag: int
    index: int
    mask: int
    slots: int
    values: list = field(default_factory=list)  # (v_re, v_im) per slot of the set, when integrals are on
    dropped: int = 0

    def words(self, sequence=0):
        header = Header(TYPE_SHOT, 2 + len(self.values), self.tag, min(self.dropped, 255), sequence, self.index & 0xFFFF)
        body = [(self.mask & 0xFFFF) | ((self.slots & 0xFFFF) << 16)]
        body += [(v_re & 0xFFFFFFFF) | ((v_im & 0xFFFFFFFF) << 32) for v_re, v_im in self.values]
        return [header.word()] + body

    @classmethod
    def from_record(cls, record):
        first = record.body[0]
        values = [(to_signed(word, 32), to_signed(word >> 32, 32)) for word in record.body[1:]]
        return cls(record.header.tag, record.header.info, first & 0xFFFF, (first >> 16) & 0xFFFF, values, record.header.aux)


def ring_capacity(size_bytes, record_words, tail_words=0):
    """Records of one length written into an empty ring whose tail stays put."""
    words = size_bytes // 8
    head = tail_words
    count = 0
    while True:
        used = (head - tail_words) % words
        if head + record_words > words:
            # a pad to the end and the record from offset 0
            if used + (words - head) + record_words > words - 1:
                return count
            head = record_words
        else:
            if used + record_words > words - 1:
                return count
            head += record_words
        count += 1
