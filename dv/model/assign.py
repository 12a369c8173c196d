from dataclasses import dataclass, field

from .nco import PHASE_MASK, to_signed

RESEARCH_POINTS = 64
LIST_ENTRIES = 64
MAX_RESEARCH_REPEATS_LOG2 = 4
TYPE_ASSIGN = 0x03

# ASSIGN OUTCOME FLAGS
MATCHED = 1 << 0
ASSIGNED = 1 << 1
MISSING = 1 << 2
EXTRA = 1 << 3
MERGED = 1 << 4
WIDE = 1 << 5
SPACING = 1 << 6
UNRELIABLE = 1 << 7
NO_SLOT = 1 << 8
RESEARCHED = 1 << 9
FROM_RESEARCH = 1 << 10

DIP_UNRELIABLE = 1 << 6


@dataclass
class Candidate:
    """One accepted candidate as its DIP record carries it."""

    freq: int
    frac: int
    width: int  # sixteenths of a step
    depth: int
    prominence: int
    step: int
    slot: int
    flags: int
    order: int = 0  # arrival order over the job
    from_research: bool = False

    @classmethod
    def from_dip_body(cls, body, order=0, from_research=False):
        first, second, third = body
        return cls(
            freq=first & 0xFFFFFFFF,
            frac=(first >> 32) & 0xFFFF,
            width=(first >> 48) & 0xFFFF,
            depth=second & 0xFFFFFFFF,
            prominence=(second >> 32) & 0xFFFFFFFF,
            step=third & 0x3FF,
            slot=(third >> 16) & 0xF,
            flags=(third >> 24) & 0xFF,
            order=order,
            from_research=from_research,
        )

    @property
    def usable(self):
        return not self.flags & DIP_UNRELIABLE


# ARITHMETIC
def candidate_word(freq, frac, step):
    """Assigner frequency word: the fraction times the signed step, rounded half up."""
    return (freq + ((frac * to_signed(step & PHASE_MASK, 32) + (1 << 15)) >> 16)) & PHASE_MASK


def spacing_ok(later, earlier, min_spacing):
    return ((later - earlier) & PHASE_MASK) >= (min_spacing & PHASE_MASK)


def match_distance(word, design):
    return abs(to_signed(word & PHASE_MASK, 32) - to_signed(design & PHASE_MASK, 32))


def corrected_angle(angle_old, delta, delay):
    """New discriminator angle after a frequency change delta (signed 32 bits)."""
    correction = (delta * delay + (1 << 23)) >> 24
    return (angle_old - correction) & 0xFFFF


def frequency_change(new, old):
    return to_signed((new - old) & PHASE_MASK, 32)


# RE-SEARCH GRID
def grid_index(design, start, step, grid):
    """Nearest index of the job's grid to a design frequency, counted along the sweep.

    The distance from the start wraps modulo 2^32 and is read as signed, negated for a
    downward step, so a sweep down or across 2^31 finds the same index as one upward.
    """
    step = step & PHASE_MASK
    distance = to_signed((design - start) & PHASE_MASK, 32)
    size = step
    if step >> 31:
        distance, size = -distance, (1 << 32) - step
    if distance < 0:
        index = 0
    elif step == 0:
        index = grid - 1
    else:
        quotient, remainder = divmod(distance, size)
        index = quotient + 1 if 2 * remainder >= size else quotient
    return min(index, grid - 1)


@dataclass
class Window:
    slot: int
    start: int
    points: int
    first_pos: int
    first_step: int
    repeats_log2: int
    last: bool = False
    design_index: int = None
    carry: bool = True  # search windows walk into the next grid position

    def walk(self, points_per_slot, measured=None):
        """(position, step) of every measured point."""
        count = self.points if measured is None else measured
        if not self.carry:
            return [(0, n) for n in range(count)]
        origin = self.first_pos * points_per_slot + self.first_step
        return [divmod(origin + n, points_per_slot) for n in range(count)]

    def word(self, n, step):
        return (self.start + n * step) & PHASE_MASK


def research_window(design, descriptor, build, design_index=None):
    positions = len(descriptor.slots(build))
    grid = positions * descriptor.points
    nearest = grid_index(design, descriptor.start, descriptor.step, grid)
    first = 0 if grid <= RESEARCH_POINTS else min(max(nearest - RESEARCH_POINTS // 2, 0), grid - RESEARCH_POINTS)
    first_pos = first // descriptor.points
    return Window(
        slot=masked_slots(descriptor, build)[0],
        start=(descriptor.start + first * descriptor.step) & PHASE_MASK,
        points=min(grid, RESEARCH_POINTS),
        first_pos=first_pos,
        first_step=first - first_pos * descriptor.points,
        repeats_log2=min(descriptor.repeats_log2 + 2, MAX_RESEARCH_REPEATS_LOG2),
        design_index=design_index,
    )


def clipped_points(window, descriptor, build):
    grid = len(descriptor.slots(build)) * descriptor.points
    return min(window.points, grid - (window.first_pos * descriptor.points + window.first_step))


def masked_slots(descriptor, build):
    return [slot for slot in range(build.num_slots) if (descriptor.slot_mask >> slot) & 1]


# OUTCOME OF ONE RESONATOR
@dataclass
class AssignOutcome:
    flags: int = 0
    slot: int = None  # assigned slot
    candidate: Candidate = None
    word: int = 0
    design_index: int = None

    def record_body(self):
        first = second = 0
        if self.candidate is not None:
            c = self.candidate
            first = c.freq | (c.frac << 32) | (c.width << 48)
            second = self.word | (c.flags << 40) | (c.slot << 48)
        if self.design_index is not None:
            second |= (self.design_index << 32) | (1 << 39)
        return [first, second]

    @property
    def aux(self):
        return 0 if self.slot is None else 0x80 | self.slot


@dataclass
class AssignResult:
    records: list = field(default_factory=list)
    commits: list = field(default_factory=list)  # (slot, entry) in commit order
    windows: list = field(default_factory=list)
    first_pass: list = None  # records the first pass alone would give, for diagnosis
    dropped: int = 0  # candidates dropped by the keep rule, each one cand_overflow pulse
    kept: list = field(default_factory=list)  # the list's candidates at the end, sorted


class KeptList:
    """The assigner's list of at most 64 candidates under the keep rule, in arrival order of its inserts."""

    def __init__(self, assigner):
        self.assigner = assigner
        self.entries = []
        self.dropped = 0
        self.widths = []  # widths of the usable candidates that joined, replaced ones included

    def ordered(self):
        return self.assigner.sorted_list(self.entries)

    def offer(self, candidate):
        """Insert a candidate, replacing the least prominent entry when the list is full."""
        if len(self.entries) < LIST_ENTRIES:
            self._join(candidate)
            return True
        ordered = self.ordered()
        # Entries of the job's own sweep rank below re-search entries, and of equal keys the lowest in the list goes
        least = min(range(len(ordered)), key=lambda index: (int(ordered[index].from_research), ordered[index].prominence, index))
        victim = ordered[least]
        self.dropped += 1
        if (candidate.from_research and not victim.from_research) or candidate.prominence > victim.prominence:
            self.entries.remove(victim)
            self._join(candidate)
            return True
        return False

    def _join(self, candidate):
        self.entries.append(candidate)
        if candidate.usable:
            self.widths.append(candidate.width)


class Assigner:
    """Bin assigner of one search job, fed with the job's candidates in arrival order."""

    def __init__(self, descriptor, build, tolerance, min_spacing, delay, design=(), active=None):
        self.descriptor = descriptor
        self.build = build
        self.tolerance = tolerance & PHASE_MASK
        self.min_spacing = min_spacing & PHASE_MASK
        self.delay = delay & 0xFFFFFF
        self.masked = masked_slots(descriptor, build)
        self.expected = descriptor.expected
        self.use_design = descriptor.match_design
        count = min(self.expected, build.num_slots) if self.use_design else 0
        self.design = [int(value) & PHASE_MASK for value in list(design)[:count]]
        self.design += [0] * (count - len(self.design))
        self.active = active or {}  # slot -> (freq, amp, angle, threshold)
        self.widths = None  # usable widths that joined the list, set by run()

    # LIST
    def word(self, candidate):
        return candidate_word(candidate.freq, candidate.frac, self.descriptor.step)

    def sorted_list(self, candidates):
        return sorted(candidates, key=lambda c: (to_signed(self.word(c), 32), c.order))

    def wide_set(self, ordered, widths=None):
        """Wide candidates against w_min, the smallest usable width that joined the list."""
        widths = [c.width for c in ordered if c.usable] if widths is None else widths
        if not widths:
            return set()
        limit = 2 * min(widths) + 16
        return {id(c) for c in ordered if c.usable and c.width >= limit}

    # DESIGN MATCHING
    def match(self, ordered):
        matched = {}
        for index, design in enumerate(self.design):
            best = None
            for candidate in ordered:
                if not candidate.usable:
                    continue
                distance = match_distance(self.word(candidate), design)
                if distance > self.tolerance:
                    continue
                if best is None or distance < best[0]:
                    best = (distance, candidate)
            if best is not None:
                matched[index] = best[1]
        return matched

    def missing_after(self, matched):
        return [index for index in range(len(self.design)) if index not in matched]

    def windows_for(self, missing):
        windows = [research_window(self.design[index], self.descriptor, self.build, index) for index in missing]
        if windows:
            windows[-1].last = True
        return windows

    def joins(self, candidate, missing):
        word = self.word(candidate)
        return any(match_distance(word, self.design[index]) <= self.tolerance for index in missing)

    # WHOLE JOB
    def run(self, first_pass, research=()):
        """Outcome of the job from the first-pass and re-search candidates, in arrival order."""
        result = AssignResult()
        kept = KeptList(self)
        for candidate in first_pass:
            kept.offer(candidate)
        self.widths = kept.widths
        if not self.use_design:
            ordered = kept.ordered()
            result.records = self.without_design(ordered)
        else:
            ordered = kept.ordered()
            missing = self.missing_after(self.match(ordered))
            result.first_pass = self.with_design(ordered, set())
            if missing:
                result.windows = self.windows_for(missing)
                for candidate in research:
                    if self.joins(candidate, missing):
                        kept.offer(candidate)
                ordered = kept.ordered()
            result.records = self.with_design(ordered, set(missing))
        result.kept = ordered
        result.dropped = kept.dropped
        result.commits = self.commits(result.records)
        return result

    def without_design(self, ordered):
        wide = self.wide_set(ordered, self.widths)
        slots = list(self.masked)
        records = []
        counted = 0
        last = None
        for candidate in ordered:
            word = self.word(candidate)
            outcome = AssignOutcome(candidate=candidate, word=word)
            if id(candidate) in wide:
                outcome.flags |= WIDE
            if not candidate.usable:
                outcome.flags |= UNRELIABLE
            elif last is not None and not spacing_ok(word, last, self.min_spacing):
                outcome.flags |= SPACING
            elif self.expected == 0 or counted < self.expected:
                counted += 1
                last = word
                outcome.flags |= MATCHED
                if slots:
                    outcome.slot = slots.pop(0)
                    outcome.flags |= ASSIGNED
                else:
                    outcome.flags |= NO_SLOT
            else:
                outcome.flags |= EXTRA
            records.append(outcome)
        if self.expected and counted < self.expected:
            records += [AssignOutcome(flags=MISSING) for _ in range(self.expected - counted)]
        return records

    def with_design(self, ordered, researched):
        wide = self.wide_set(ordered, self.widths)
        matched = self.match(ordered)
        owners = {}
        for index in sorted(matched):
            owners.setdefault(id(matched[index]), index)
        shared = {key for key in owners if sum(id(c) == key for c in matched.values()) > 1}
        records = []
        last = None
        for index in range(len(self.design)):
            outcome = AssignOutcome(design_index=index)
            if index in researched:
                outcome.flags |= RESEARCHED
            candidate = matched.get(index)
            if candidate is None:
                outcome.flags |= MISSING
                records.append(outcome)
                continue
            outcome.candidate = candidate
            outcome.word = self.word(candidate)
            outcome.flags |= MATCHED
            if id(candidate) in wide:
                outcome.flags |= WIDE
            if id(candidate) in shared:
                outcome.flags |= MERGED
            if candidate.from_research:
                outcome.flags |= FROM_RESEARCH
            if owners[id(candidate)] == index:
                if last is None or spacing_ok(outcome.word, last, self.min_spacing):
                    last = outcome.word
                    if index < len(self.masked):
                        outcome.slot = self.masked[index]
                        outcome.flags |= ASSIGNED
                    else:
                        outcome.flags |= NO_SLOT
                else:
                    outcome.flags |= SPACING
            records.append(outcome)
        taken = {id(c) for c in matched.values()}
        for candidate in ordered:
            if id(candidate) in taken:
                continue
            outcome = AssignOutcome(candidate=candidate, word=self.word(candidate))
            outcome.flags |= EXTRA if candidate.usable else UNRELIABLE
            if id(candidate) in wide:
                outcome.flags |= WIDE
            if candidate.from_research:
                outcome.flags |= FROM_RESEARCH
            records.append(outcome)
        return records

    # TONE TABLE
    def commits(self, records):
        entries = []
        for outcome in sorted((r for r in records if r.slot is not None), key=lambda r: r.slot):
            freq, amp, angle, threshold = self.active.get(outcome.slot, (0, 0, 0, 0))
            delta = frequency_change(outcome.word, freq)
            entries.append((outcome.slot, (outcome.word, amp, corrected_angle(angle, delta, self.delay), threshold)))
        return entries
