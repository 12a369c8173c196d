from model import LARGE
from model import track as tm
from model.assign import DIP_UNRELIABLE, Candidate
from model.descriptor import JOB_TRACK, Descriptor

STEP = 1 << 16
F0 = 0x02000000


def job(points=64, mask=0x1):
    return Descriptor(job_type=JOB_TRACK, slot_mask=mask, points=points, step=STEP, dwell=16)


def at(word, order=0, depth=100, flags=0, slot=0):
    return Candidate(freq=word & 0xFFFFFFFF, frac=0, width=20, depth=depth, prominence=depth, step=0, slot=slot, flags=flags, order=order)


def decide(drift, threshold, capture, **options):
    tracker = tm.Tracker(job(), LARGE, threshold, capture, 0, {0: (F0, 1000, 0, 0)})
    windows = tracker.first_pass()
    tracker.decide(windows, {0: [at(F0 + drift)]}, set())
    return tracker.slots[0]


def test_boundaries():
    assert decide(99, 100, 1000).outcome == tm.HOLD
    assert decide(-100, 100, 1000).outcome == tm.RETUNE
    assert decide(1000, 100, 1000).outcome == tm.RETUNE
    state = decide(-1001, 100, 1000)
    assert not state.final and state.kind == tm.WIDE
    assert decide(50, 100, 60).outcome == tm.HOLD
    assert decide(0, 0, 0).outcome == tm.RETUNE
    assert not decide(1, 0, 0).final


def test_track_word_uses_signed_step():
    assert tm.track_word(10, 0x8000, 3) == 12
    assert tm.track_word(0, 0x8000, 0xFFFFFFFE) == 0xFFFFFFFF
    assert tm.track_word(100, 0xC000, 0xFFFFFFF0) == 88


def test_windows_and_wide_research():
    tracker = tm.Tracker(job(points=64, mask=0x5), LARGE, 100, 1000, 0, {0: (F0, 1, 0, 0), 2: (F0 + 10 * STEP, 1, 0, 0)})
    first = tracker.first_pass()
    assert [(w.slot, w.start, w.points, w.last) for w in first] == [(0, F0 - 32 * STEP, 64, False), (2, F0 - 22 * STEP, 64, True)]
    second = tracker.decide(first, {0: [at(F0 + 5)], 2: [at(F0 + 30 * STEP, slot=2)]}, set())
    assert [(w.slot, w.start, w.points, w.last) for w in second] == [(2, F0 - 54 * STEP, 128, True)]
    assert tracker.decide(second, {2: [at(F0 + 10 * STEP + 500, slot=2)]}, set()) == []
    result = tracker.finish()
    slots = [(slot, info & 3) for slot, info, _ in result.records]
    assert slots == [(0, tm.HOLD), (2, tm.RETUNE)]
    assert result.records[1][1] & tm.WIDE_RAN and result.records[1][1] & tm.CHOSEN
    assert result.commits == [(2, (F0 + 10 * STEP + 500, 1, 0, 0))]


def test_unlock_remeasure_then_lost():
    tracker = tm.Tracker(job(), LARGE, 100, 1000, 0, {0: (F0, 1, 7, 0)})
    first = tracker.first_pass()
    again = tracker.decide(first, {0: [at(F0 + 200)]}, {0})
    assert [(w.start, w.points) for w in again] == [(first[0].start, 64)]
    assert tracker.decide(again, {0: [at(F0 + 300)]}, set()) == []
    slot, info, body = tracker.finish().records[0]
    assert info == tm.RETUNE | tm.UNLOCK_RAN | tm.CHOSEN
    # A loss by a second unlock is final, with no wide re-search
    tracker = tm.Tracker(job(), LARGE, 100, 1000, 0, {0: (F0, 1, 7, 0)})
    first = tracker.first_pass()
    again = tracker.decide(first, {}, {0})
    assert tracker.decide(again, {0: [at(F0 + 200)]}, {0}) == []
    slot, info, body = tracker.finish().records[0]
    assert info == tm.LOST | tm.UNLOCK_RAN | tm.LOST_UNLOCK | tm.CHOSEN
    assert body[0] == F0 | (F0 << 32) and (body[1] >> 48) == 7
    # A loss without an unlock still gives the wide re-search, whose second unlock is final
    tracker = tm.Tracker(job(), LARGE, 100, 1000, 0, {0: (F0, 1, 7, 0)})
    first = tracker.first_pass()
    wide = tracker.decide(first, {}, set())
    assert [w.points for w in wide] == [128]
    again = tracker.decide(wide, {0: [at(F0 + 200)]}, {0})
    assert [w.points for w in again] == [128]
    assert tracker.decide(again, {0: [at(F0 + 200)]}, {0}) == []
    slot, info, body = tracker.finish().records[0]
    assert info == tm.LOST | tm.UNLOCK_RAN | tm.WIDE_RAN | tm.LOST_UNLOCK | tm.CHOSEN


def test_choice_prefers_deeper_then_first():
    tracker = tm.Tracker(job(), LARGE, 0, 1 << 20, 0, {0: (F0, 1, 0, 0)})
    first = tracker.first_pass()
    cands = [at(F0 - 40, 0, depth=50), at(F0 + 40, 1, depth=90), at(F0 + 40, 2, depth=90), at(F0 + 1, 3, flags=DIP_UNRELIABLE)]
    tracker.decide(first, {0: cands}, set())
    state = tracker.slots[0]
    assert state.chosen is cands[1] and state.chosen_drift == 40 and state.count == 4


def test_dropped_candidate_makes_final_lost():
    tracker = tm.Tracker(job(), LARGE, 100, 1000, 0, {0: (F0, 1, 0, 0)})
    assert tracker.decide(tracker.first_pass(), {0: [at(F0 + 500)]}, set(), dropped=True) == []
    slot, info, _ = tracker.finish().records[0]
    assert info == tm.LOST | tm.LOST_DROPPED | tm.CHOSEN
