from dataclasses import dataclass, field

from .point import Point

TYPE_PAD = 0x00
TYPE_TRACE = 0x01
TYPE_DIP = 0x02
TYPE_SEGMENT = 0x04
TYPE_ERROR = 0x05
TYPE_DONE = 0x06
TYPE_FIT = 0x08

STATUS_OK = 0
STATUS_ABORT = 1
STATUS_WATCHDOG = 2
STATUS_DESCRIPTOR = 3
STATUS_AXI = 4
STATUS_BUS_FAULT = 5
STATUS_RING = 6

# ERROR CAUSE BITS (word 3, from bit 34)
CAUSE_AXI = 1 << 0
CAUSE_BUS_FAULT = 1 << 1
CAUSE_WATCHDOG = 1 << 2
CAUSE_DESCRIPTOR = 1 << 3
CAUSE_FIFO = 1 << 4
CAUSE_CANDIDATES = 1 << 5
CAUSE_ABORT = 1 << 6

# DIP FLAGS
DIP_EDGE = 1 << 7
DIP_UNRELIABLE = 1 << 6
DIP_STITCHED = 1 << 5

RECORD_LENGTH = {TYPE_DIP: 4, TYPE_SEGMENT: 2, TYPE_ERROR: 4, TYPE_DONE: 2, TYPE_FIT: 7}


@dataclass
class Header:
    kind: int
    length: int
    tag: int
    aux: int
    sequence: int
    info: int

    @classmethod
    def from_word(cls, word):
        return cls(
            kind=word & 0xFF,
            length=(word >> 8) & 0xFF,
            tag=(word >> 16) & 0xFF,
            aux=(word >> 24) & 0xFF,
            sequence=(word >> 32) & 0xFFFF,
            info=(word >> 48) & 0xFFFF,
        )

    def word(self):
        return (
            (self.kind & 0xFF)
            | ((self.length & 0xFF) << 8)
            | ((self.tag & 0xFF) << 16)
            | ((self.aux & 0xFF) << 24)
            | ((self.sequence & 0xFFFF) << 32)
            | ((self.info & 0xFFFF) << 48)
        )


@dataclass
class Record:
    header: Header
    body: list = field(default_factory=list)
    address: int = 0

    @property
    def kind(self):
        return self.header.kind

    # TRACE
    def points(self):
        return [Point.from_word(word) for word in self.body]

    # DIP
    def dip(self):
        first, second, third = self.body
        return {
            "left_word": first & 0xFFFFFFFF,
            "fraction": ((first >> 32) & 0xFFFF) / 65536.0,
            "width": ((first >> 48) & 0xFFFF) / 16.0,
            "depth": second & 0xFFFFFFFF,
            "prominence": (second >> 32) & 0xFFFFFFFF,
            "left_step": third & 0x3FF,
            "slot": (third >> 16) & 0xF,
            "flags": (third >> 24) & 0xFF,
            "noise": third >> 32,
        }

    # SEGMENT
    def segment(self):
        body = self.body[0]
        return {
            "attenuation": body & 3,
            "clip_retries": (body >> 2) & 3,
            "gap_retries": (body >> 4) & 3,
            "verdict": (body >> 6) & 7,
            "clipped_seen": (body >> 9) & 1,
            "unlock_seen": (body >> 10) & 1,
            "gap_seen": (body >> 11) & 1,
        }

    # ERROR
    def error(self):
        first, second, third = self.body
        counters = [(first >> (16 * k)) & 0xFFFF for k in range(4)] + [(second >> (16 * k)) & 0xFFFF for k in range(4)]
        names = ["adc_over", "dac_clip", "gap", "unlock", "clamp", "retries", "flagged_segments", "dropped"]
        result = dict(zip(names, counters))
        result["address"] = third & 0xFFFFFFFF
        result["response"] = (third >> 32) & 3
        result["causes"] = (third >> 34) & 0x7F
        return result

    # FIT
    def fit_header(self):
        info = self.header.info
        return {"status": info & 0xFF, "window": (info >> 8) & 3, "zero": info >> 10}

    # DONE
    def done(self):
        body = self.body[0]
        return {
            "status": body & 0xF,
            "candidates": self.header.info,
            "zero": (body >> 4) & 0xFFF,
            "points": (body >> 16) & 0xFFFF,
            "cycles": (body >> 32) & 0xFFFFFFFF,
        }


class RingFormatError(AssertionError):
    pass


class RingWalk(list):
    """Records of one ring walk, with the number of pads passed."""

    pads = 0


def read_ring(read_word, base, size, start, end, expect_sequence=None):
    """Records between byte offsets start and end of a ring, in order.

    read_word(address) returns the 64-bit word at a byte address. Pads are skipped, and
    sequence numbers are checked when expect_sequence is the number of the first record.
    """
    records = RingWalk()
    offset = start
    words = size // 8
    sequence = expect_sequence
    guard = 0
    while offset != end:
        guard += 1
        if guard > words + 1:
            raise RingFormatError("ring walk does not reach the head")
        header = Header.from_word(read_word(base + offset))
        left = words - offset // 8
        if header.length == 0 or header.length > left:
            raise RingFormatError(f"record at offset {offset:#x} has length {header.length} with {left} words left")
        if header.kind == TYPE_PAD:
            if header.length != left:
                raise RingFormatError(f"pad at offset {offset:#x} does not reach the ring end")
            records.pads += 1
            offset = 0
            continue
        body = [read_word(base + offset + 8 * (k + 1)) for k in range(header.length - 1)]
        if sequence is not None:
            if header.sequence != sequence & 0xFFFF:
                raise RingFormatError(f"sequence {header.sequence} where {sequence & 0xFFFF} was expected")
            sequence += 1
        records.append(Record(header, body, base + offset))
        offset = (offset + 8 * header.length) % size
    return records
