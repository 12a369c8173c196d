import math

import numpy as np

from model import LARGE, SMALL
from model import assign as am
from model.descriptor import Descriptor

STEP = 1 << 20


def candidate(word, order, width=24, flags=0, depth=1000, frac=0, slot=0):
    return am.Candidate(freq=word & 0xFFFFFFFF, frac=frac, width=width, depth=depth, prominence=depth, step=0, slot=slot, flags=flags, order=order)


def search(mask=0xF, expected=4, design=True, points=256, start=0x01000000, comb=False, repeats=0):
    return Descriptor(slot_mask=mask, points=points, start=start, step=STEP, expected=expected, match_design=design, comb=comb, repeats_log2=repeats, dwell=16)


def test_angle_correction_against_float_phase():
    rng = np.random.default_rng(7)
    for _ in range(2000):
        old = int(rng.integers(0, 1 << 16))
        delta = int(rng.integers(-(1 << 31), 1 << 31))
        delay = int(rng.integers(0, 1 << 24))
        # loop delay of delay/256 samples turns a tone of delta/2^32 turns per sample by this much
        turns = delta / 2**32 * delay / 256
        exact = (old - turns * 2**16) % 2**16
        got = am.corrected_angle(old, delta, delay)
        error = (got - exact + 2**15) % 2**16 - 2**15
        assert -0.5 < error <= 0.5, (old, delta, delay, got, exact)


def test_angle_correction_rounds_half_up():
    assert am.corrected_angle(0, 1 << 23, 1) == 0xFFFF
    assert am.corrected_angle(10, 1, (1 << 23) - 1) == 10
    assert am.corrected_angle(10, -1, 1 << 23) == 10
    assert am.corrected_angle(10, -1, (1 << 23) + 1) == 11
    assert am.corrected_angle(0, 1 << 24, 1) == 0xFFFF


def test_candidate_word_against_float():
    rng = np.random.default_rng(3)
    for _ in range(2000):
        freq = int(rng.integers(0, 1 << 32))
        frac = int(rng.integers(0, 1 << 16))
        step = int(rng.integers(0, 1 << 32))
        signed_step = step - (1 << 32) if step >= 1 << 31 else step
        exact = freq + frac * signed_step / 65536
        got = am.candidate_word(freq, frac, step)
        assert got == math.floor(exact + 0.5) % 2**32


def test_grid_index_against_numpy_rounding():
    """Upward sweeps that stay below 2^31, with the design word less than half a turn from the start."""
    rng = np.random.default_rng(11)
    for _ in range(2000):
        start = int(rng.integers(-(1 << 30), 1 << 30))
        step = int(rng.integers(1, 1 << 22))
        grid = int(rng.integers(1, 4096))
        design = start + int(rng.integers(-(1 << 24), min(grid * step + (1 << 24), 1 << 31)))
        design = min(max(design, -(1 << 31)), (1 << 31) - 1)
        expected = int(np.clip(np.floor((design - start) / step + 0.5), 0, grid - 1))
        assert am.grid_index(design & 0xFFFFFFFF, start & 0xFFFFFFFF, step, grid) == expected
    assert am.grid_index(5, 0, 0, 100) == 99


def signed_step(step):
    return step - (1 << 32) if step >> 31 else step


def test_grid_index_any_direction_against_numpy_rounding():
    """Any start and step word, the design word within half a turn along the sweep."""
    rng = np.random.default_rng(12)
    for _ in range(4000):
        start = int(rng.integers(0, 1 << 32))
        step = int(rng.integers(1, 1 << 32))
        size = abs(signed_step(step))
        grid = int(rng.integers(1, 4096))
        distance = int(rng.integers(-min(64 * size, (1 << 31) - 1), min((grid + 64) * size, (1 << 31) - 1)))
        design = (start + (distance if step < 1 << 31 else -distance)) & 0xFFFFFFFF
        expected = int(np.clip(np.floor(distance / size + 0.5), 0, grid - 1))
        assert am.grid_index(design, start, step, grid) == expected, (hex(design), hex(start), hex(step), grid)


def test_grid_index_is_nearest_grid_word():
    """A design word on the sweep's span lies nearest, modulo 2^32, to the grid word the index names."""
    rng = np.random.default_rng(13)
    for _ in range(300):
        start = int(rng.integers(0, 1 << 32))
        step = int(rng.integers(1, 1 << 32))
        size = abs(signed_step(step))
        grid = int(rng.integers(2, min(512, (1 << 31) // size) + 2)) if size < 1 << 30 else 2
        design = (start + int(rng.uniform(0, grid - 1)) * signed_step(step) + int(rng.integers(-size // 2, size // 2 + 1))) & 0xFFFFFFFF
        distances = [abs(signed_step((design - start - g * step) & 0xFFFFFFFF)) for g in range(grid)]
        nearest = min(distances)
        # Half-way ties go to the later index
        expected = max(g for g in range(grid) if distances[g] == nearest)
        assert am.grid_index(design, start, step, grid) == expected, (hex(design), hex(start), hex(step), grid)


REPORT_STEP = 5 << 20


def test_research_window_downward_step():
    """The window of a downward sweep centres on the design word, as the same upward sweep does."""
    down = search(mask=0xF, points=128, start=0x38000000)
    down.step = (-REPORT_STEP) & 0xFFFFFFFF
    up = search(mask=0xF, points=128, start=0x38000000)
    up.step = REPORT_STEP
    for steps, first in ((110.4, 64), (70.2, 38), (45.4, 13), (20.3, 0), (-3.0, 0), (140.0, 64)):
        offset = int(round(steps * REPORT_STEP))
        window = am.research_window((down.start - offset) & 0xFFFFFFFF, down, LARGE)
        assert (window.first_pos, window.first_step, window.points) == (0, first, 64), steps
        assert window.start == (down.start - first * REPORT_STEP) & 0xFFFFFFFF
        upward = am.research_window((up.start + offset) & 0xFFFFFFFF, up, LARGE)
        assert upward.first_step == first and upward.start == up.start + first * REPORT_STEP


def test_research_window_across_2_31():
    """Sweeps that cross 2^31 upward and downward, with design words on both sides of it."""
    up = search(mask=0xF, points=128, start=0x80000000 - 61 * REPORT_STEP // 2)
    up.step = REPORT_STEP
    down = search(mask=0xF, points=128, start=0x80000000 + 61 * REPORT_STEP // 2)
    down.step = (-REPORT_STEP) & 0xFFFFFFFF
    for steps, first in ((20.3, 0), (45.4, 13), (70.2, 38), (110.4, 64)):
        offset = int(round(steps * REPORT_STEP))
        design = (up.start + offset) & 0xFFFFFFFF
        assert (design >= 0x80000000) == (steps > 30.5)
        window = am.research_window(design, up, LARGE)
        assert window.first_step == first and window.start == (up.start + first * REPORT_STEP) & 0xFFFFFFFF, steps
        window = am.research_window((down.start - offset) & 0xFFFFFFFF, down, LARGE)
        assert window.first_step == first and window.start == (down.start - first * REPORT_STEP) & 0xFFFFFFFF, steps


def test_research_window_grid_and_clipping():
    descriptor = search(mask=0xF, comb=True, points=128, repeats=3)
    window = am.research_window(descriptor.start + 130 * STEP, descriptor, LARGE)
    assert (window.first_pos, window.first_step, window.points, window.repeats_log2) == (0, 98, 64, 4)
    assert window.start == descriptor.start + 98 * STEP
    assert window.walk(128)[29:32] == [(0, 127), (1, 0), (1, 1)]
    top = am.research_window(descriptor.start + 600 * STEP, descriptor, LARGE)
    assert top.first_pos * 128 + top.first_step == 4 * 128 - 64
    assert am.clipped_points(top, descriptor, LARGE) == 64
    low = am.research_window(descriptor.start - 10 * STEP, descriptor, LARGE)
    assert (low.first_pos, low.first_step) == (0, 0)
    small = am.research_window(0, search(mask=1, points=40), SMALL)
    assert (small.points, small.first_step) == (40, 0)


def test_design_match_merge_and_extra():
    descriptor = search(expected=3)
    base = descriptor.start
    design = [base + 100 * STEP, base + 100 * STEP + STEP // 4, base + 200 * STEP]
    cands = [candidate(base + 100 * STEP + 10, 0), candidate(base + 150 * STEP, 1), candidate(base + 200 * STEP - 5, 2)]
    model = am.Assigner(descriptor, LARGE, tolerance=STEP, min_spacing=STEP, delay=0, design=design)
    result = model.run(cands)
    flags = [record.flags for record in result.records]
    assert flags[0] == am.MATCHED | am.MERGED | am.ASSIGNED
    assert flags[1] == am.MATCHED | am.MERGED
    assert result.records[1].slot is None
    assert flags[2] == am.MATCHED | am.ASSIGNED and result.records[2].slot == 2
    assert flags[3] == am.EXTRA and result.records[3].candidate.order == 1
    assert [slot for slot, _ in result.commits] == [0, 2]
    assert not result.windows


def test_design_spacing_and_research():
    descriptor = search(expected=3)
    base = descriptor.start
    design = [base + 100 * STEP, base + 103 * STEP, base + 200 * STEP]
    first = [candidate(base + 100 * STEP, 0), candidate(base + 102 * STEP, 1), candidate(base + 200 * STEP, 2, flags=am.DIP_UNRELIABLE)]
    model = am.Assigner(descriptor, LARGE, tolerance=2 * STEP, min_spacing=5 * STEP, delay=0, design=design)
    late = [candidate(base + 199 * STEP, 3), candidate(base + 50 * STEP, 4)]
    for item in late:
        item.from_research = True
    result = model.run(first, late)
    assert len(result.windows) == 1 and result.windows[0].last and result.windows[0].design_index == 2
    flags = [record.flags for record in result.records]
    assert flags[0] == am.MATCHED | am.ASSIGNED
    assert flags[1] == am.MATCHED | am.SPACING
    assert flags[2] == am.MATCHED | am.ASSIGNED | am.RESEARCHED | am.FROM_RESEARCH
    assert flags[3] == am.UNRELIABLE
    assert len(result.records) == 4  # the far re-search candidate is dropped


def test_without_design_list():
    descriptor = search(mask=0x3, expected=4, design=False)
    base = descriptor.start
    cands = [candidate(base + 10 * STEP, 0), candidate(base + 10 * STEP + 3, 1), candidate(base + 40 * STEP, 2, width=100),
             candidate(base + 60 * STEP, 3, flags=am.DIP_UNRELIABLE), candidate(base + 90 * STEP, 4)]
    model = am.Assigner(descriptor, LARGE, tolerance=0, min_spacing=STEP, delay=0)
    records = model.run(cands).records
    flags = [record.flags for record in records]
    assert flags == [am.MATCHED | am.ASSIGNED, am.SPACING, am.MATCHED | am.ASSIGNED | am.WIDE, am.UNRELIABLE,
                     am.MATCHED | am.NO_SLOT, am.MISSING]
    limited = am.Assigner(search(mask=0x3, expected=1, design=False), LARGE, 0, STEP, 0).run(cands).records
    assert [record.flags & am.EXTRA for record in limited].count(am.EXTRA) == 2


def test_commit_entry_keeps_amplitude_and_threshold():
    descriptor = search(mask=0x2, expected=1)
    word = descriptor.start + 7 * STEP
    model = am.Assigner(descriptor, LARGE, tolerance=STEP, min_spacing=0, delay=0x1234,
                        design=[word], active={1: (descriptor.start, 500, 100, -7)})
    result = model.run([candidate(word, 0)])
    slot, entry = result.commits[0]
    assert slot == 1 and entry[0] == word and entry[1] == 500 and entry[3] == -7
    assert entry[2] == am.corrected_angle(100, 7 * STEP, 0x1234)


def test_keep_rule_keeps_the_most_prominent():
    rng = np.random.default_rng(3)
    prominences = [int(value) for value in rng.permutation(200)[:90] + 1]
    cands = [candidate(0x01000000 + index * STEP, index, depth=value) for index, value in enumerate(prominences)]
    result = am.Assigner(search(mask=0x3, expected=0, design=False), LARGE, 0, 0, 0).run(cands)
    assert result.dropped == 90 - am.LIST_ENTRIES
    assert sorted(c.prominence for c in result.kept) == sorted(prominences)[-am.LIST_ENTRIES :]
    assert len(result.records) == am.LIST_ENTRIES


def test_keep_rule_ties_replace_the_lowest_entry():
    # 64 equal entries, then a more prominent candidate: the entry lowest in the list goes
    cands = [candidate(0x02000000 - index * STEP, index, depth=5) for index in range(am.LIST_ENTRIES)]
    cands.append(candidate(0x03000000, 64, depth=6))
    cands.append(candidate(0x03100000, 65, depth=5))  # equal to the least: dropped, not replacing
    result = am.Assigner(search(mask=0x1, expected=0, design=False), LARGE, 0, 0, 0).run(cands)
    words = [c.freq for c in result.kept]
    assert result.dropped == 2
    assert 0x02000000 - 63 * STEP not in words and 0x03000000 in words and 0x03100000 not in words


def test_research_candidate_always_gets_a_place():
    design = [0x01000000 + 100 * STEP]
    descriptor = search(mask=0x1, expected=1, design=True)
    # a full list of candidates far from the design frequency, the least prominent at 7
    first = [candidate(0x01000000 + (150 + index) * STEP, index, depth=50 + index) for index in range(am.LIST_ENTRIES)]
    first[10] = candidate(0x01000000 + 160 * STEP, 10, depth=7)
    late = [am.Candidate(freq=design[0], frac=0, width=24, depth=3, prominence=3, step=0, slot=0, flags=0, order=64, from_research=True)]
    result = am.Assigner(descriptor, LARGE, tolerance=STEP, min_spacing=0, delay=0, design=design).run(first, late)
    assert result.dropped == 1
    assert late[0] in result.kept and first[10] not in result.kept
    outcome = result.records[0]
    assert outcome.flags & am.MATCHED and outcome.flags & am.FROM_RESEARCH and outcome.flags & am.RESEARCHED


def test_replaced_width_still_sets_w_min():
    cands = [candidate(0x01000000 + index * STEP, index, width=40, depth=100 + index) for index in range(am.LIST_ENTRIES)]
    cands[0] = candidate(0x01000000, 0, width=10, depth=1)  # narrow, least prominent, replaced below
    cands.append(candidate(0x01000000 + 80 * STEP, 64, width=40, depth=500))
    result = am.Assigner(search(mask=0x1, expected=0, design=False), LARGE, 0, 0, 0).run(cands)
    assert cands[0] not in result.kept
    assert all(outcome.flags & am.WIDE for outcome in result.records)
