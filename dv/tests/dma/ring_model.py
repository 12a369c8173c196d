"""Reference rules for record rings and reference read plans."""

REC_PAD = 0x00
REC_TRACE = 0x01
REC_DIP = 0x02
REC_SEGMENT = 0x04
REC_ERROR = 0x05
REC_DONE = 0x06
REC_SHOT = 0x10
REC_ACQ = 0x11

MASK64 = (1 << 64) - 1


def pack_header(kind, length, tag=0, aux=0, seq=0, info=0):
    return (
        (kind & 0xFF)
        | (length & 0xFF) << 8
        | (tag & 0xFF) << 16
        | (aux & 0xFF) << 24
        | (seq & 0xFFFF) << 32
        | (info & 0xFFFF) << 48
    )


def unpack_header(word):
    return {
        "kind": word & 0xFF,
        "length": (word >> 8) & 0xFF,
        "tag": (word >> 16) & 0xFF,
        "aux": (word >> 24) & 0xFF,
        "seq": (word >> 32) & 0xFFFF,
        "info": (word >> 48) & 0xFFFF,
    }


def with_seq(word, seq):
    return (word & ~(0xFFFF << 32) & MASK64) | ((seq & 0xFFFF) << 32)


class RingPlacement:
    """Where the next committed record goes: pad rule and sequence numbers."""

    def __init__(self, size):
        self.size = size
        self.alloc = 0
        self.seq = 0

    def place(self, length):
        """Return (pad offset or None, pad words, record offset, sequence)."""
        pad_offset = None
        pad_words = 0
        offset = self.alloc
        if self.alloc + 8 * length > self.size:
            pad_offset = self.alloc
            pad_words = (self.size - self.alloc) // 8
            offset = 0
        self.alloc = offset + 8 * length
        if self.alloc == self.size:
            self.alloc = 0
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFFFF
        return pad_offset, pad_words, offset, seq


def fits(alloc, tail, size, length):
    """A record fits when it and its pad leave at least one word free."""
    used = (alloc - tail) % size
    need = 8 * length
    if alloc + need > size:
        need += size - alloc
    return used + need + 8 <= size


def plan_addresses(base, rec_slots, rec_points, first_pos, first_step, count, window):
    """Entry addresses of a reference read plan in point order."""
    addresses = []
    if not window:
        start = first_step * rec_slots + first_pos
        for n in range(count):
            addresses.append((base + 8 * (start + n)) & 0xFFFFFFFF)
        return addresses
    pos = first_pos
    step = first_step
    for _ in range(count):
        addresses.append((base + 8 * (step * rec_slots + pos)) & 0xFFFFFFFF)
        step += 1
        if step == rec_points:
            step = 0
            pos += 1
    return addresses
