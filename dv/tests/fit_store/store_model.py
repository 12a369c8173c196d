"""Model of the fit window store and result table as the interface specification defines them."""

from dataclasses import dataclass, field

MANT_W = 24
FIT_FRAC_W = 6
FIT_COORD_W = MANT_W + FIT_FRAC_W
COORD_MAX = (1 << (FIT_COORD_W - 1)) - 1
COORD_MIN = -(1 << (FIT_COORD_W - 1))

FIT_FIRST, FIT_REMEASURE, FIT_WIDE, FIT_WIDE_REMEASURE = range(4)

# Point flags that mark a window, as bit positions of point_flags_t
FLAG_ADC_OVER = 7
FLAG_DAC_CLIP = 6
FLAG_GAP = 5
FLAG_UNLOCK = 4
FLAG_CLAMP = 3
FLAG_RETRIED = 2
FLAG_FLAGGED = 1
WINDOW_FLAGS = (1 << FLAG_ADC_OVER) | (1 << FLAG_GAP) | (1 << FLAG_UNLOCK) | (1 << FLAG_CLAMP) | (1 << FLAG_FLAGGED)


# PACKING
# Fields of the packed structs, most significant first

POINT_WORD = (("mant_i", 24), ("mant_q", 24), ("exp", 8), ("flags", 8))
NORM_POINT = (("word", 64), ("mag", 32), ("slot", 4), ("slot_pos", 4), ("step", 10), ("freq", 32),
              ("last", 1), ("sweep_last", 1))
FIT_WINDOW = (("slot", 4), ("window", 2), ("points", 11), ("scale", 8), ("flagged", 1),
              ("first_freq", 32), ("reversed", 1))
FIT_POINT = (("x", FIT_COORD_W), ("y", FIT_COORD_W), ("index", 10), ("last", 1))
SIGNED = {"mant_i", "mant_q", "exp", "scale", "x", "y"}


def pack(layout, **values):
    word = 0
    for name, width in layout:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def unpack(layout, word):
    values = {}
    for name, width in reversed(layout):
        value = word & ((1 << width) - 1)
        if name in SIGNED and value >> (width - 1):
            value -= 1 << width
        values[name] = value
        word >>= width
    return values


# STORE

@dataclass
class Entry:
    mant_i: int
    mant_q: int
    exp: int
    flags: int = 0


@dataclass
class Window:
    slot: int
    first_freq: int
    reversed: bool
    conjugate: bool
    entries: list = field(default_factory=list)
    kind: int = FIT_FIRST

    @property
    def points(self):
        return len(self.entries)

    @property
    def scale(self):
        return max(entry.exp for entry in self.entries)

    @property
    def flagged(self):
        return any(entry.flags & WINDOW_FLAGS for entry in self.entries)

    def fields(self):
        return {"slot": self.slot, "window": self.kind, "points": self.points, "scale": self.scale,
                "flagged": int(self.flagged), "first_freq": self.first_freq, "reversed": int(self.reversed)}

    def coordinate(self, mant, exp):
        # mant * 2^(exp - scale + FIT_FRAC_W), rounded toward minus infinity
        value = (mant << FIT_FRAC_W) >> (self.scale - exp)
        return max(COORD_MIN, min(COORD_MAX, value))

    def pass_points(self, ends):
        n = self.points
        positions = [0, n - 1] if ends else list(range(n))
        result = []
        for count, t in enumerate(positions):
            k = n - 1 - t if self.reversed else t
            entry = self.entries[k]
            q = -entry.mant_q if self.conjugate else entry.mant_q
            result.append({"x": self.coordinate(entry.mant_i, entry.exp), "y": self.coordinate(q, entry.exp),
                           "index": t, "last": int(count == len(positions) - 1)})
        return result


class StoreModel:
    """Windows of one fit job from the points taken, with their kinds."""

    def __init__(self, points_per_slot, step, lo_freq):
        self.points_per_slot = points_per_slot
        self.reversed = bool((lo_freq >> 31) ^ (step >> 31))
        self.conjugate = bool(lo_freq >> 31)
        self.open = None
        self.stored = []
        self.seen = set()
        self.wide = set()

    def take(self, slot, step, freq, last, entry):
        if step == 0:
            self.open = Window(slot, freq, self.reversed, self.conjugate)
        if self.open is None:
            return None
        self.open.entries.append(entry)
        if not last:
            return None
        window, self.open = self.open, None
        n = window.points
        if slot not in self.seen:
            window.kind = FIT_FIRST
        elif n == 2 * self.points_per_slot:
            window.kind = FIT_WIDE_REMEASURE if slot in self.wide else FIT_WIDE
        else:
            window.kind = FIT_REMEASURE
        self.seen.add(slot)
        if n == 2 * self.points_per_slot:
            self.wide.add(slot)
        self.stored.append(window)
        return window
