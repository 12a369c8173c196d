from dataclasses import dataclass, field

MASK32 = (1 << 32) - 1
RESEARCH_POINTS = 64
LIST_ENTRIES = 64
MAX_REPEATS_LOG2 = 4
REC_ASSIGN = 0x03
ASSIGN_WORDS = 3

# Outcome flags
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

# Detector flag bits
FLAG_UNRELIABLE = 1 << 6


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & (1 << 31) else value


@dataclass
class Candidate:
    freq: int
    frac: int
    width: int
    flags: int = 0
    slot: int = 0
    depth: int = 0
    prominence: int = 0
    step: int = 0
    research: bool = False

    @property
    def unreliable(self):
        return bool(self.flags & FLAG_UNRELIABLE)


def candidate_word(cand, step):
    """cf = freq + round(frac * step / 2^16), step signed, half up, modulo 2^32."""
    return (cand.freq + ((cand.frac * signed32(step) + (1 << 15)) >> 16)) & MASK32


@dataclass
class Job:
    tag: int
    slot_mask: int
    points: int
    start: int
    step: int
    repeats_log2: int
    comb: bool
    expected: int
    use_design: bool
    tolerance: int
    min_spacing: int
    delay: int


@dataclass
class Outcome:
    windows: list = field(default_factory=list)
    records: list = field(default_factory=list)  # three 64-bit words each
    commits: list = field(default_factory=list)  # (slot, freq, amp, angle, threshold)


def masked_slots(job, num_slots):
    return [s for s in range(num_slots) if job.slot_mask >> s & 1]


def design_count(job, num_slots):
    return min(job.expected, num_slots) if job.use_design else 0


def sort_list(entries):
    # Stable, so equal keys keep their arrival order
    return sorted(entries, key=lambda item: signed32(item[0]))


def match(entries, designs, tolerance):
    """Per design index the nearest usable entry within tolerance, lower on a tie."""
    result = []
    for design in designs:
        best = None
        for index, (cf, cand) in enumerate(entries):
            if cand.unreliable:
                continue
            distance = abs(signed32(cf) - signed32(design))
            if distance > tolerance:
                continue
            if best is None or distance < best[0]:
                best = (distance, index)
        result.append(None if best is None else best[1])
    return result


def nearest_grid(design, job, grid):
    """g* from the distance along the sweep, (D - start) mod 2^32 signed, negated when the step is."""
    step = signed32(job.step)
    distance = signed32(design - job.start)
    if step < 0:
        distance = -distance
    if distance < 0:
        return 0
    magnitude = abs(step)
    if magnitude == 0:
        return grid - 1
    quotient, remainder = divmod(distance, magnitude)
    nearest = quotient + 1 if 2 * remainder >= magnitude else quotient
    return min(nearest, grid - 1)


def plan_window(design, job, num_slots, last):
    slots = masked_slots(job, num_slots)
    k = len(slots) if job.comb else 1
    grid = k * job.points
    nearest = nearest_grid(design, job, grid)
    if grid <= RESEARCH_POINTS:
        first = 0
    else:
        first = min(max(nearest - RESEARCH_POINTS // 2, 0), grid - RESEARCH_POINTS)
    return {
        "slot": slots[0],
        "start": (job.start + first * job.step) & MASK32,
        "points": min(grid, RESEARCH_POINTS),
        "first_pos": first // job.points,
        "first_step": first % job.points,
        "repeats_log2": min(job.repeats_log2 + 2, MAX_REPEATS_LOG2),
        "last": int(last),
    }


class BinAssignModel:
    def __init__(self, job, num_slots, designs, active):
        self.job = job
        self.num_slots = num_slots
        self.designs = list(designs[: design_count(job, num_slots)])
        self.active = active  # slot -> (freq, amp, angle, threshold)
        self.entries = []
        self.missing_first = set()
        self.researched = False
        self.windows = []
        self.widths = []  # usable widths that joined the list, replaced ones included
        self.dropped = 0

    def add(self, cand, research=False):
        cand.research = research
        cf = candidate_word(cand, self.job.step)
        if research:
            near = any(
                abs(signed32(cf) - signed32(self.designs[n])) <= self.job.tolerance
                for n in self.missing_first
            )
            if not near:
                return
        # Keep rule: own-sweep entries rank below re-search ones, ties go to the lowest entry
        if len(self.entries) == LIST_ENTRIES:
            least = min(range(LIST_ENTRIES),
                        key=lambda index: (self.entries[index][1].research, self.entries[index][1].prominence, index))
            victim = self.entries[least][1]
            self.dropped += 1
            if not ((research and not victim.research) or cand.prominence > victim.prominence):
                return
            del self.entries[least]
        self.entries = sort_list(self.entries + [(cf, cand)])
        if not cand.unreliable:
            self.widths.append(cand.width)

    def first_pass(self):
        """Windows to request after the first pass, empty when none."""
        if not self.job.use_design:
            return []
        matches = match(self.entries, self.designs, self.job.tolerance)
        missing = [n for n, m in enumerate(matches) if m is None]
        if not missing:
            return []
        self.missing_first = set(missing)
        self.researched = True
        self.windows = [plan_window(self.designs[n], self.job, self.num_slots, n == missing[-1]) for n in missing]
        return self.windows

    # RECORDS
    def _record(self, outcome, slot, cand_entry, design_index):
        header = REC_ASSIGN | ASSIGN_WORDS << 8 | (self.job.tag & 0xFF) << 16
        if slot is not None:
            header |= (0x80 | slot) << 24
        header |= (outcome & 0xFFFF) << 48
        word1 = word2 = 0
        if cand_entry is not None:
            cf, cand = cand_entry
            word1 = cand.freq | cand.frac << 32 | cand.width << 48
            word2 = cf | cand.flags << 40 | cand.slot << 48
        if design_index is not None:
            word2 |= design_index << 32 | 1 << 39
        return (header, word1, word2)

    def _wide(self, cand):
        return bool(self.widths) and cand.width >= 2 * min(self.widths) + 16

    def finish(self):
        job = self.job
        out = Outcome(windows=list(self.windows))
        slots_left = masked_slots(job, self.num_slots)
        assigned = {}
        last = None

        def spacing_ok(cf):
            return last is None or ((cf - last) & MASK32) >= job.min_spacing

        if job.use_design:
            matches = match(self.entries, self.designs, job.tolerance)
            owners = {}
            for n, m in enumerate(matches):
                if m is not None:
                    owners.setdefault(m, []).append(n)
            for n, m in enumerate(matches):
                slot = slots_left.pop(0) if slots_left else None
                flags = 0
                record_slot = None
                if n in self.missing_first and self.researched:
                    flags |= RESEARCHED
                if m is None:
                    flags |= MISSING
                    out.records.append(self._record(flags, None, None, n))
                    continue
                cf, cand = self.entries[m]
                flags |= MATCHED
                if len(owners[m]) > 1:
                    flags |= MERGED
                if self._wide(cand):
                    flags |= WIDE
                if cand.research:
                    flags |= FROM_RESEARCH
                if owners[m][0] == n:
                    if not spacing_ok(cf):
                        flags |= SPACING
                    else:
                        last = cf
                        if slot is None:
                            flags |= NO_SLOT
                        else:
                            flags |= ASSIGNED
                            record_slot = slot
                            assigned[slot] = cf
                out.records.append(self._record(flags, record_slot, self.entries[m], n))
            taken = {m for m in matches if m is not None}
            for index, (cf, cand) in enumerate(self.entries):
                if index in taken:
                    continue
                flags = FROM_RESEARCH if cand.research else 0
                if cand.unreliable:
                    flags |= UNRELIABLE
                else:
                    flags |= EXTRA
                    if self._wide(cand):
                        flags |= WIDE
                out.records.append(self._record(flags, None, self.entries[index], None))
        else:
            counted = 0
            for cf, cand in self.entries:
                flags = FROM_RESEARCH if cand.research else 0
                record_slot = None
                if cand.unreliable:
                    flags |= UNRELIABLE
                else:
                    if self._wide(cand):
                        flags |= WIDE
                    if not spacing_ok(cf):
                        flags |= SPACING
                    elif job.expected == 0 or counted < job.expected:
                        counted += 1
                        last = cf
                        flags |= MATCHED
                        if slots_left:
                            slot = slots_left.pop(0)
                            flags |= ASSIGNED
                            record_slot = slot
                            assigned[slot] = cf
                        else:
                            flags |= NO_SLOT
                    else:
                        flags |= EXTRA
                out.records.append(self._record(flags, record_slot, (cf, cand), None))
            for _ in range(max(job.expected - counted, 0)):
                out.records.append(self._record(MISSING, None, None, None))

        for slot in sorted(assigned):
            out.commits.append(commit_entry(self.active[slot], assigned[slot], job.delay, slot))
        return out


def retune_angle(angle, old_freq, new_freq, delay):
    """angle_new = (angle_old - round(delta * DELAY / 2^24)) mod 2^16, half up."""
    delta = signed32(new_freq - old_freq)
    rotation = (delta * delay + (1 << 23)) >> 24
    return (angle - rotation) & 0xFFFF


def commit_entry(active, new_freq, delay, slot):
    freq, amp, angle, threshold = active
    return (slot, new_freq, amp, retune_angle(angle, freq, new_freq, delay), threshold)
