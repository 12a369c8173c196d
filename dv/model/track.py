from dataclasses import dataclass, field

from .assign import DIP_UNRELIABLE, Window, corrected_angle, masked_slots
from .nco import PHASE_MASK, to_signed

TYPE_TRACK = 0x07

HOLD = 0
RETUNE = 1
LOST = 2

# TRACK INFORMATION BITS ABOVE THE OUTCOME
WIDE_RAN = 1 << 2
UNLOCK_RAN = 1 << 3
LOST_UNLOCK = 1 << 4
LOST_DROPPED = 1 << 5
CHOSEN = 1 << 6

# WINDOW KINDS
FIRST = "first"
WIDE = "wide"


def track_word(freq, frac, step):
    """Tracking frequency word: fraction times the signed step, rounded half up."""
    step &= PHASE_MASK
    if step & (1 << 31):
        step -= 1 << 32
    return (freq + ((frac * step + (1 << 15)) >> 16)) & PHASE_MASK


def drift(word, reference):
    return to_signed((word - reference) & PHASE_MASK, 32)


@dataclass
class SlotState:
    slot: int
    entry: tuple  # (freq, amp, angle, threshold) at the job start
    kind: str = FIRST
    unlock_remeasured: bool = False
    wide_ran: bool = False
    final: bool = False
    outcome: int = HOLD
    info: int = 0
    chosen: object = None
    chosen_drift: int = 0
    count: int = 0
    new_freq: int = 0
    angle: int = 0


@dataclass
class TrackResult:
    passes: list = field(default_factory=list)  # windows of each pass
    records: list = field(default_factory=list)  # (slot, info, body)
    commits: list = field(default_factory=list)


class Tracker:
    """Tracking decisions of one track job, pass by pass."""

    def __init__(self, descriptor, build, retune_threshold, capture_range, delay, active):
        self.descriptor = descriptor
        self.build = build
        self.threshold = retune_threshold & PHASE_MASK
        self.capture = capture_range & PHASE_MASK
        self.delay = delay & 0xFFFFFF
        self.points = descriptor.points
        self.step = descriptor.step & PHASE_MASK
        self.slots = {slot: SlotState(slot, tuple(active.get(slot, (0, 0, 0, 0)))) for slot in masked_slots(descriptor, build)}

    # WINDOWS
    def window(self, state, last=False):
        f0 = state.entry[0]
        if state.kind == FIRST:
            start, points = f0 - (self.points // 2) * self.step, self.points
        else:
            start, points = f0 - self.points * self.step, 2 * self.points
        # Track windows have no recorded grid, so their steps never carry into a next position
        return Window(slot=state.slot, start=start & PHASE_MASK, points=points, first_pos=0, first_step=0,
                      repeats_log2=self.descriptor.repeats_log2, last=last, carry=False)

    def first_pass(self):
        windows = [self.window(state) for state in self.slots.values()]
        windows[-1].last = True
        return windows

    # ONE WINDOW
    def choose(self, state, candidates):
        best = None
        for candidate in candidates:
            if candidate.flags & DIP_UNRELIABLE:
                continue
            d = drift(track_word(candidate.freq, candidate.frac, self.step), state.entry[0])
            key = (abs(d), -candidate.depth, candidate.order)
            if best is None or key < best[0]:
                best = (key, candidate, d)
        return best

    def decide(self, windows, candidates, unlocked, dropped=False):
        """Decide the slots measured in one pass. Returns the windows of the next pass.

        candidates maps a slot to its candidates from this pass, unlocked is the set of
        slots whose window held an unlocked point.
        """
        again = []
        for window in windows:
            state = self.slots[window.slot]
            found = candidates.get(window.slot, [])
            state.count = min(len(found), 127)
            best = self.choose(state, found)
            state.chosen = best[1] if best else None
            state.chosen_drift = best[2] if best else 0
            state.info &= ~(CHOSEN | LOST_UNLOCK | LOST_DROPPED)
            if best:
                state.info |= CHOSEN
            if window.slot in unlocked:
                if not state.unlock_remeasured:
                    state.unlock_remeasured = True
                    state.info |= UNLOCK_RAN
                    again.append(state)
                    continue
                outcome = LOST
                state.info |= LOST_UNLOCK
            elif best is None or abs(best[2]) > self.capture:
                outcome = LOST
            elif abs(best[2]) < self.threshold:
                outcome = HOLD
            else:
                outcome = RETUNE
            if dropped and outcome != HOLD:
                outcome = LOST
                state.info |= LOST_DROPPED
                state.final = True
            elif outcome == LOST and state.kind == FIRST and window.slot not in unlocked:
                state.kind = WIDE
                state.wide_ran = True
                state.info |= WIDE_RAN
                state.info &= ~(LOST_UNLOCK | CHOSEN)
                again.append(state)
                continue
            state.outcome = outcome
            state.final = True
        next_windows = [self.window(state) for state in sorted(again, key=lambda s: s.slot)]
        if next_windows:
            next_windows[-1].last = True
        return next_windows

    # RECORDS AND COMMITS
    def finish(self):
        result = TrackResult()
        for slot in sorted(self.slots):
            state = self.slots[slot]
            f0, amp, angle, threshold = state.entry
            new_freq, new_angle = f0, angle
            if state.outcome == RETUNE:
                new_freq = track_word(state.chosen.freq, state.chosen.frac, self.step)
                new_angle = corrected_angle(angle, state.chosen_drift, self.delay)
                result.commits.append((slot, (new_freq, amp, new_angle, threshold)))
            flags = state.chosen.flags if state.chosen is not None else 0
            info = state.outcome | state.info
            body = [
                f0 | (new_freq << 32),
                (state.chosen_drift & PHASE_MASK) | (flags << 32) | (min(state.count, 64) << 40) | (new_angle << 48),
            ]
            result.records.append((slot, info, body))
        return result
