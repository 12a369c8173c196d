"""Reference model of the derivative filter and the dip detector.

The detection rules run in two arithmetics. The integer mode follows the
fixed-point definitions in doc/dip_detect.rst and doc/deriv_filter.rst bit for
bit. The float mode applies the same rules with exact Savitzky-Golay
coefficients and real-valued levels and fractions.
"""

from dataclasses import dataclass, field

MAG_MASK = (1 << 32) - 1
FREQ_MASK = (1 << 32) - 1
STEP_MASK = (1 << 10) - 1
DERIV_MAX = (1 << 31) - 1
DERIV_MIN = -(1 << 31)
HISTORY = 32
DECISION_LAG = 32
MAX_CANDIDATES = 64  # the bin assigner's list
FRAC_BITS = 16
EDGE_FRAC_BITS = 4
HEAD_POINTS = 64
SUPPRESS_POINTS = 32
NOISE_SHIFT = 6  # the level is T / 64, and a settled level weighs each value by 1/64
NOISE_CLIP_SHIFT = 4  # values above T / 16, four times the level, are left out
NOISE_CLIP_FROM = 8  # updates before values are left out
NOISE_ARM_FROM = 24  # with noise thresholds a slot arms from this many level updates on
NOISE_COUNT_MAX = 64
MULT_SHIFT = 8  # the threshold multiples have 8 fraction bits
THRESH_ABSOLUTE = 0
THRESH_NOISE = 1
HYST_MULT_RESET = 0x0040
PROM_MULT_RESET = 0x0380
START_PROM_FACTOR = 2  # with noise thresholds a start window must reach 2 P

# point_flags_t, MSB first
FLAG_ADC_OVER = 0x80
FLAG_DAC_CLIP = 0x40
FLAG_GAP = 0x20
FLAG_UNLOCK = 0x10
FLAG_CLAMP = 0x08
FLAG_RETRIED = 0x04
FLAG_FLAGGED = 0x02
BAD_FLAGS = FLAG_ADC_OVER | FLAG_DAC_CLIP | FLAG_GAP | FLAG_UNLOCK | FLAG_CLAMP | FLAG_FLAGGED

# cand_flags_t, MSB first
CAND_EDGE = 0x80
CAND_UNRELIABLE = 0x40
CAND_STITCHED = 0x20


@dataclass
class Point:
    """One point of the normalizer output as the filter sees it."""

    slot: int
    step: int
    freq: int
    mag: int
    flags: int = 0
    slot_pos: int = 0
    last: bool = False
    sweep_last: bool = False
    stitch: bool = False


@dataclass
class DerivPoint:
    slot: int
    step: int
    freq: int
    mag: int
    deriv: float
    flags: int
    slot_pos: int
    last: bool
    sweep_last: bool
    stitch: bool = False


@dataclass
class Candidate:
    slot: int
    step: int
    freq: int
    frac: float  # integer sixteenth-bit code in integer mode, fraction in float mode
    depth: float
    prominence: float
    width: float  # sixteenths of a step in integer mode, steps in float mode
    flags: int
    noise: float = 0

    def position(self, integer):
        """Crossing position in steps from step 0 of the slot."""
        return self.step + (self.frac / (1 << FRAC_BITS) if integer else self.frac)


def sg_coefficients(half_taps):
    """Exact first-derivative Savitzky-Golay weights c_1..c_h (quadratic fit)."""
    norm = 2 * sum(k * k for k in range(1, half_taps + 1))
    return [k / norm for k in range(1, half_taps + 1)]


def sg_coefficients_q15(half_taps):
    return [int(round(c * (1 << 15))) for c in sg_coefficients(half_taps)]


def stitched_input(points, positions, points_per_slot, step_word):
    """The filter's input in a comb search with a stitch pass.

    points is the live stream of every sub-band. The live ends of all but the
    top sub-band and the sweep end move to the stitch pass, which follows the
    sweep row by row over the head window of the next sub-band.
    """
    if positions < 2:
        return list(points)
    top = positions - 1
    out = []
    head = {}
    slot_of = {}
    end = {}
    for point in points:
        slot_of[point.slot_pos] = point.slot
        head.setdefault(point.slot_pos, [])
        if len(head[point.slot_pos]) < HEAD_POINTS:
            head[point.slot_pos].append(point)
        end[point.slot] = (point.step, point.freq)
        out.append(
            Point(
                slot=point.slot,
                step=point.step,
                freq=point.freq,
                mag=point.mag,
                flags=point.flags,
                slot_pos=point.slot_pos,
                last=point.last and point.slot_pos == top,
                sweep_last=False,
            )
        )
    rows = min(points_per_slot, HEAD_POINTS)
    for row in range(rows):
        for position in range(top):
            slot = slot_of[position]
            step, freq = end[slot]
            step = (step + 1) & STEP_MASK
            freq = (freq + step_word) & FREQ_MASK
            end[slot] = (step, freq)
            source = head[position + 1][row]
            out.append(
                Point(
                    slot=slot,
                    step=step,
                    freq=freq,
                    mag=source.mag,
                    flags=source.flags,
                    slot_pos=position,
                    last=row == rows - 1,
                    sweep_last=row == rows - 1 and position == top - 1,
                    stitch=True,
                )
            )
    return out


def _saturate_deriv(value):
    return max(DERIV_MIN, min(DERIV_MAX, value))


def derivative_stream(points, half_taps, coef_q15, step_word, integer=True):
    """Derivative filter over an arrival-ordered point list, in output order."""
    exact = sg_coefficients(half_taps)
    seen = {}
    centred = set()  # slots that have had their first centre since their last end
    out = []
    for point in points:
        window = seen.setdefault(point.slot, [])
        window.append(point)
        if len(window) >= 2 * half_taps + 1:
            centre = window[-1 - half_taps]
            if integer:
                total = 0
                for k in range(1, half_taps + 1):
                    total += coef_q15[k - 1] * (window[-1 - half_taps + k].mag - window[-1 - half_taps - k].mag)
                deriv = _saturate_deriv(total >> 15)
            else:
                deriv = 0.0
                for k in range(1, half_taps + 1):
                    deriv += exact[k - 1] * (window[-1 - half_taps + k].mag - window[-1 - half_taps - k].mag)
            # The first centre carries the smallest magnitude of points 0 to h.
            if point.slot in centred:
                mag = centre.mag
            else:
                mag = min(entry.mag for entry in window[: half_taps + 1])
                centred.add(point.slot)
            out.append(
                DerivPoint(
                    slot=point.slot,
                    step=(point.step - half_taps) & STEP_MASK,
                    freq=(point.freq - half_taps * step_word) & FREQ_MASK,
                    mag=mag,
                    deriv=deriv,
                    flags=centre.flags,
                    slot_pos=point.slot_pos,
                    last=point.last,
                    sweep_last=point.sweep_last,
                    stitch=point.stitch,
                )
            )
            del window[0]
        elif point.last:
            # A slot too short for one centre still ends with a marker point.
            out.append(
                DerivPoint(
                    slot=point.slot,
                    step=point.step,
                    freq=point.freq,
                    mag=point.mag,
                    deriv=0,
                    flags=point.flags,
                    slot_pos=point.slot_pos,
                    last=True,
                    sweep_last=point.sweep_last,
                    stitch=point.stitch,
                )
            )
        if point.last:
            seen[point.slot] = []
            centred.discard(point.slot)
    return out


def _fraction(numerator, denominator, bits, integer):
    if integer:
        if numerator >= denominator:
            return (1 << bits) - 1
        return (numerator << bits) // denominator
    if denominator <= 0 or numerator >= denominator:
        return 1.0
    return max(0.0, numerator / denominator)


def side_maximum(values, minimum):
    """Largest value walked outwards from a dip, up to the first value below its minimum."""
    top = minimum
    for index, value in enumerate(values):
        if value < minimum and index >= 3:
            break
        top = max(top, value)
    return top


@dataclass
class _Window:
    freq: int
    step: int
    slot: int
    deriv_left: float
    deriv_right: float
    min_mag: float
    left_max: float
    right_max: float
    level: float
    left_k: int
    left_num: float
    left_den: float
    right_found: bool
    right_r: int
    right_num: float
    right_den: float
    lag: int
    unreliable: bool
    edge: bool
    start: bool = False
    noise: float = 0  # magnitude noise level when the window was decided
    right_open: bool = True  # no window point below min_mag yet


@dataclass
class _Slot:
    armed: bool = False
    window: _Window = None
    deriv_prev: float = 0
    history: list = field(default_factory=list)  # (mag, bad), newest first
    noise_mag: float = 0  # T, 64 times the level of the magnitude's |second difference|
    noise_count: int = 0  # n, level updates so far, at most 64


class DipDetector:
    """Dip detection rules on a derivative stream, in either arithmetic."""

    def __init__(
        self,
        hysteresis,
        prominence,
        step_word,
        integer=True,
        stitch_points=None,
        thresh_mode=THRESH_ABSOLUTE,
        hyst_mult=HYST_MULT_RESET,
        prom_mult=PROM_MULT_RESET,
    ):
        self.hysteresis = hysteresis
        self.prominence = prominence
        self.thresh_mode = thresh_mode
        self.hyst_mult = hyst_mult
        self.prom_mult = prom_mult
        self.step_word = step_word
        self.integer = integer
        self.stitch_points = stitch_points  # points per sub-band of a stitched comb, else None
        self.slots = {}
        self.decisions = []
        self.candidates = []
        self.overflow = 0  # the detector drops no candidate, so this stays 0
        self.thresholds = []  # (slot, step, level, H) of every point, for diagnosis
        self.paired_points = 0  # points that gave two candidates at once

    def _half(self, value):
        return value >> 1 if self.integer else value / 2

    def _level(self, total):
        return total >> NOISE_SHIFT if self.integer else total / (1 << NOISE_SHIFT)

    def _update_noise(self, slot, second):
        """One update of the level, with the weight 1/2^s of the first 63 updates growing to 1/64."""
        shift = min(NOISE_SHIFT, (slot.noise_count + 1).bit_length() - 1)
        if self.integer:
            slot.noise_mag += ((second << NOISE_SHIFT) - slot.noise_mag) >> shift
        else:
            slot.noise_mag += (second * (1 << NOISE_SHIFT) - slot.noise_mag) / (1 << shift)
        slot.noise_count = min(slot.noise_count + 1, NOISE_COUNT_MAX)

    def _noise_takes(self, slot, second):
        """The update rule's conditions, on the slot's state before the point."""
        if len(slot.history) < 2:
            return False
        if slot.noise_count >= NOISE_CLIP_FROM:
            limit = slot.noise_mag >> NOISE_CLIP_SHIFT if self.integer else slot.noise_mag / (1 << NOISE_CLIP_SHIFT)
            if second > limit:
                return False
        return True

    def _threshold(self, level, absolute, multiple):
        if self.thresh_mode != THRESH_NOISE:
            return absolute
        if self.integer:
            return min((level * multiple) >> MULT_SHIFT, MAG_MASK)
        return level * multiple / (1 << MULT_SHIFT)


    def run(self, stream):
        for point in stream:
            self.push(point)
        return self.candidates

    def push(self, point):
        slot = self.slots.setdefault(point.slot, _Slot())
        bad = bool(point.flags & BAD_FLAGS)
        mag = point.mag
        deriv = point.deriv
        have_prev = len(slot.history) > 0
        prev_mag = slot.history[0][0] if have_prev else 0
        cross = slot.armed and have_prev and slot.deriv_prev < 0 and deriv >= 0
        start = not have_prev and not point.last
        noise = self._level(slot.noise_mag)
        hysteresis = self._threshold(noise, self.hysteresis, self.hyst_mult)
        may_arm = self.thresh_mode != THRESH_NOISE or slot.noise_count >= NOISE_ARM_FROM
        armed_next = (not cross) and (slot.armed or (may_arm and deriv < -hysteresis))
        self.thresholds.append((point.slot, point.step, noise, hysteresis))
        second = None
        if len(slot.history) >= 2:
            second = abs(mag - 2 * slot.history[0][0] + slot.history[1][0])
            if self.integer:
                second = min(second, MAG_MASK)
        noise_update = second is not None and self._noise_takes(slot, second)
        decided = []

        # Open window takes this point
        window = slot.window
        if window is not None:
            if window.right_open and mag < window.min_mag and window.lag >= 3:
                window.right_open = False
            elif window.right_open:
                window.right_max = max(window.right_max, mag)
            window.unreliable = window.unreliable or bad
            lag = window.lag + 1
            if not window.right_found and mag >= window.level:
                window.right_found = True
                window.right_r = window.lag
                window.right_num = window.level - prev_mag
                window.right_den = mag - prev_mag
            elif not window.right_found:
                window.right_r = lag
                window.right_num = 0
                window.right_den = 1
            window.lag = lag
            if point.last and not cross and lag != DECISION_LAG:
                window.edge = True
            if lag == DECISION_LAG or cross or point.last:
                window.noise = noise
                decided.append(window)
                slot.window = None

        # New crossing
        if cross:
            valid = slot.history[:HISTORY]
            min_mag = min(prev_mag, mag)
            left_max = side_maximum([entry[0] for entry in valid], min_mag)
            level = self._half(left_max + min_mag)
            index = next(i for i, entry in enumerate(valid) if entry[0] >= level)
            above = valid[index][0]
            below = mag if index == 0 else valid[index - 1][0]
            found = mag >= level
            opened = _Window(
                freq=(point.freq - self.step_word) & FREQ_MASK,
                step=(point.step - 1) & STEP_MASK,
                slot=point.slot,
                deriv_left=slot.deriv_prev,
                deriv_right=deriv,
                min_mag=min_mag,
                left_max=left_max,
                right_max=mag,
                level=level,
                left_k=index + 1,
                left_num=above - level,
                left_den=above - below if above > below else 0,
                right_found=found,
                right_r=0 if found else 1,
                right_num=level - prev_mag if (found and level > prev_mag) else 0,
                right_den=mag - prev_mag if (found and mag > prev_mag) else 1,
                lag=1,
                unreliable=any(entry[1] for entry in valid) or bad,
                edge=len(valid) != HISTORY or point.last,
            )
            if point.last:
                opened.noise = noise
                decided.append(opened)
            else:
                slot.window = opened
        elif start:
            # No left shoulder and no crossing: the right shoulder stands for both.
            slot.window = _Window(
                freq=(point.freq - self.step_word) & FREQ_MASK,
                step=(point.step - 1) & STEP_MASK,
                slot=point.slot,
                deriv_left=0,
                deriv_right=1,
                min_mag=mag,
                left_max=0,
                right_max=mag,
                level=0,
                left_k=1,
                left_num=0,
                left_den=1,
                right_found=True,
                right_r=0,
                right_num=0,
                right_den=1,
                lag=1,
                unreliable=bad,
                edge=True,
                start=True,
            )

        # Noise level, from the state before the point
        if noise_update:
            self._update_noise(slot, second)

        slot.armed = armed_next and not point.last
        slot.deriv_prev = deriv
        slot.history.insert(0, (mag, bad))
        del slot.history[HISTORY:]
        if point.last:
            slot.history = []
            slot.window = None
            slot.noise_mag = 0
            slot.noise_count = 0

        before = len(self.candidates)
        for window in decided:
            self._decide(window, point)
        if len(self.candidates) - before == 2:
            self.paired_points += 1

    def _suppressed(self, window, point):
        if self.stitch_points is None:
            return False
        # a window is judged by the data it opened in: a step before the
        # sub-band's end belongs to the slot's own data, even in a stitch pass
        into_next = (window.step - self.stitch_points) & STEP_MASK
        if point.stitch and into_next < (1 << 9):
            return into_next >= SUPPRESS_POINTS
        return point.slot_pos != 0 and window.step < SUPPRESS_POINTS

    def _decide(self, window, point):
        if self._suppressed(window, point):
            return
        left_max = window.right_max if window.start else window.left_max
        prominence = min(left_max, window.right_max) - window.min_mag
        depth = self._half(left_max + window.right_max) - window.min_mag
        self.decisions.append((window, prominence))
        threshold = self._threshold(window.noise, self.prominence, self.prom_mult)
        if window.start and self.thresh_mode == THRESH_NOISE:
            threshold *= START_PROM_FACTOR
        if prominence < threshold:
            return
        integer = self.integer
        frac = _fraction(-window.deriv_left, window.deriv_right - window.deriv_left, FRAC_BITS, integer)
        left_frac = _fraction(window.left_num, window.left_den, EDGE_FRAC_BITS, integer)
        right_frac = _fraction(window.right_num, window.right_den, EDGE_FRAC_BITS, integer)
        if integer:
            width = max(0, 16 * (window.right_r + window.left_k - 1) + right_frac - left_frac)
        else:
            width = max(0.0, window.right_r + window.left_k - 1 + right_frac - left_frac)
        flags = (CAND_EDGE if window.edge else 0) | (CAND_UNRELIABLE if window.unreliable else 0)
        if point.stitch:
            flags |= CAND_STITCHED
        self.candidates.append(
            Candidate(
                slot=window.slot,
                step=window.step,
                freq=window.freq,
                frac=frac,
                depth=depth,
                prominence=prominence,
                width=width,
                flags=flags,
                noise=window.noise,
            )
        )


def dip_record(candidate, tag):
    """The four 64-bit words of a DIP record for an integer-mode candidate."""
    header = (candidate.step << 48) | (candidate.slot << 24) | (tag << 16) | (4 << 8) | 0x02
    word1 = (candidate.width << 48) | (candidate.frac << 32) | candidate.freq
    word2 = (candidate.prominence << 32) | candidate.depth
    word3 = (candidate.noise << 32) | (candidate.flags << 24) | (candidate.slot << 16) | candidate.step
    return [header, word1, word2, word3]
