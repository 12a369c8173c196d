from bisect import bisect_right
from collections import deque
from dataclasses import dataclass

import numpy as np

from model.nco import PHASE_MASK, PHASOR_INDEX_MASK, PHASOR_SHIFT, SAMPLE_MAX, SAMPLE_MIN, phasor_int, phasor_table, tone_sum, unit_phasor

# Largest number of silent cycles searched for the cycle in which a slot took its new word
SEARCH_LIMIT = 200_000

# Up to this many sounding slots a beat is predicted with plain integers, which is faster
SCALAR_SLOTS = 4

# Beats searched back for the first beat of new settings. A small frequency step can
# round to the old beat for a few beats, most of all with two lanes.
REWIND_BEATS = 64


def as_list(values):
    return values.tolist() if isinstance(values, np.ndarray) else list(values)


@dataclass
class Event:
    cycle: int  # first beat on the DAC port with these settings
    base: np.ndarray  # base phase per slot in that beat
    word: np.ndarray
    amp: np.ndarray
    atten: np.ndarray
    label: object = None


class ToneTracker:
    """Follows the tone generator through the DAC stream with exact integer arithmetic.

    Each beat is predicted from the current settings. When the prediction misses, the
    candidates offered by the plan are tried in order, and a beat that none of them
    explains is a DAC mismatch.
    """

    def __init__(self, build):
        self.build = build
        self.lanes = build.lanes
        self.slots = build.num_slots
        self.plan = None
        self.mismatches = []
        self.listeners = []
        self.reset()

    def reset(self):
        self.base = np.zeros(self.slots, dtype=np.int64)
        self.word = np.zeros(self.slots, dtype=np.int64)
        self.amp = np.zeros(self.slots, dtype=np.int64)
        self.atten = np.zeros(self.slots, dtype=np.int64)
        self.label = None
        self.events = []
        self.offsets = []  # phase offsets that explained the first beat after silence equally well
        self.offset_event = None
        self._sounding = None
        self._beat_contributions = None
        self.history = deque(maxlen=REWIND_BEATS)  # beats since the last event, as matched
        self.alternatives = []  # other starts of the last event that explained its beats as well
        self.rewound = []  # (cycle, clip, contributions) of earlier beats that the last beat re-explained

    # PREDICTION
    def phases(self, base, word):
        lanes = np.arange(self.lanes, dtype=np.int64)
        return (base[:, None] + lanes[None, :] * (word[:, None] & PHASE_MASK)) & PHASE_MASK

    def predict(self, base, word, amp, atten):
        active = np.nonzero(amp)[0]
        if active.size == 0:
            zero = np.zeros(self.lanes, dtype=np.int64)
            return zero, zero, False
        if active.size <= SCALAR_SLOTS:
            return self._predict_scalar(base, word, amp, atten, active)
        out_i, out_q, clip = tone_sum(self.phases(base[active], word[active])[None], amp[active][None], atten[active][None])
        return out_i[0], out_q[0], bool(clip[0])

    def _predict_scalar(self, base, word, amp, atten, active):
        totals_i = [0] * self.lanes
        totals_q = [0] * self.lanes
        for slot in active:
            slot_base = int(base[slot])
            slot_word = int(word[slot]) & PHASE_MASK
            scale = int(amp[slot]) << (3 - int(atten[slot]))
            for lane in range(self.lanes):
                cosine, sine = phasor_int((slot_base + lane * slot_word) & PHASE_MASK)
                totals_i[lane] += scale * cosine
                totals_q[lane] += scale * sine
        out_i = [(value + (1 << 17)) >> 18 for value in totals_i]
        out_q = [(value + (1 << 17)) >> 18 for value in totals_q]
        clip = any(value > SAMPLE_MAX or value < SAMPLE_MIN for value in out_i + out_q)
        out_i = np.array([min(max(value, SAMPLE_MIN), SAMPLE_MAX) for value in out_i], dtype=np.int64)
        out_q = np.array([min(max(value, SAMPLE_MIN), SAMPLE_MAX) for value in out_q], dtype=np.int64)
        return out_i, out_q, clip

    def contributions(self):
        """Per-slot complex lane values in DAC counts before the final rounding."""
        if self._beat_contributions is not None:
            return self._beat_contributions
        return self._contributions_of(self.base, self.word, self.amp, self.atten)

    def _contributions_of(self, base, word, amp, atten):
        result = []
        for slot in np.nonzero(amp)[0]:
            slot_base = int(base[slot])
            slot_word = int(word[slot]) & PHASE_MASK
            scale = (int(amp[slot]) << (3 - int(atten[slot]))) / 2**18
            values = []
            for lane in range(self.lanes):
                cosine, sine = phasor_int((slot_base + lane * slot_word) & PHASE_MASK)
                values.append(complex(scale * cosine, scale * sine))
            result.append((int(word[slot]), values))
        return result

    # ONE BEAT
    def observe(self, cycle, dac_i, dac_q, advance=True):
        """Match one DAC beat. Returns the DAC clip flag of the beat.

        When the beat dates new settings to an earlier beat, self.rewound lists the
        earlier beats with their clip flags and contributions under those settings.
        """
        self.rewound = []
        clip = self._observe_current(dac_i, dac_q)
        if clip is None:
            clip = self._try_alternatives(cycle, dac_i, dac_q)
        if clip is None:
            clip = self._try_offsets(dac_i, dac_q)
            if clip is not None:
                self.history.clear()
                self.alternatives = []
            else:
                clip = self._relock(cycle, dac_i, dac_q)
        else:
            if len(self.history) == REWIND_BEATS:
                self.alternatives = []  # they are checked against every beat since the event only
            self.history.append((cycle, as_list(dac_i), as_list(dac_q), self.base.copy()))
        if advance:
            self.advance()
        return clip

    def advance(self):
        self.base = (self.base + self.lanes * self.word) & PHASE_MASK
        self._beat_contributions = None

    def _sounding_slots(self):
        """Per sounding slot: slot, word, lane phase offsets, integer and float scale."""
        if self._sounding is None:
            self._sounding = []
            for slot in np.nonzero(self.amp)[0].tolist():
                word = int(self.word[slot])
                offsets = [(lane * (word & PHASE_MASK)) & PHASE_MASK for lane in range(self.lanes)]
                scale = int(self.amp[slot]) << (3 - int(self.atten[slot]))
                self._sounding.append((slot, word, offsets, scale, scale / 2**18))
        return self._sounding

    def _observe_current(self, dac_i, dac_q):
        """The beat of the current settings, as predict and contributions give it, in one pass.

        Returns the clip flag and keeps the contributions when the beat matches, else None.
        """
        self._beat_contributions = None
        table = phasor_table()
        bases = self.base.tolist()
        lanes = self.lanes
        totals_i = [0] * lanes
        totals_q = [0] * lanes
        contributions = []
        for slot, word, offsets, scale, float_scale in self._sounding_slots():
            base = bases[slot]
            values = []
            for lane in range(lanes):
                cosine, sine = table[((base + offsets[lane]) >> PHASOR_SHIFT) & PHASOR_INDEX_MASK]
                totals_i[lane] += scale * cosine
                totals_q[lane] += scale * sine
                values.append(complex(float_scale * cosine, float_scale * sine))
            contributions.append((word, values))
        out_i = [(value + (1 << 17)) >> 18 for value in totals_i]
        out_q = [(value + (1 << 17)) >> 18 for value in totals_q]
        clip = False
        for value in out_i + out_q:
            if value > SAMPLE_MAX or value < SAMPLE_MIN:
                clip = True
        if clip:
            out_i = [min(max(value, SAMPLE_MIN), SAMPLE_MAX) for value in out_i]
            out_q = [min(max(value, SAMPLE_MIN), SAMPLE_MAX) for value in out_q]
        if out_i != as_list(dac_i) or out_q != as_list(dac_q):
            return None
        self._beat_contributions = contributions
        return clip

    def _try_offsets(self, dac_i, dac_q):
        """Another phase hypothesis from the last search, applied back to its event."""
        if not self.offsets:
            return None
        count = len(self.offsets)
        bases = (self.base[None, :] + np.array(self.offsets)) & PHASE_MASK
        lanes = np.arange(self.lanes, dtype=np.int64)
        phases = (bases[:, :, None] + lanes[None, None, :] * (self.word[None, :, None] & PHASE_MASK)) & PHASE_MASK
        shape = (count, self.slots)
        out_i, out_q, clips = tone_sum(phases, np.broadcast_to(self.amp, shape), np.broadcast_to(self.atten, shape))
        hits = np.nonzero((out_i == dac_i).all(axis=1) & (out_q == dac_q).all(axis=1))[0]
        if not hits.size:
            return None
        index = int(hits[0])
        offset = self.offsets[index]
        for event in self.events[self.offset_event :]:
            event.base = (event.base + offset) & PHASE_MASK
        self.base = bases[index].copy()
        self._beat_contributions = None
        others = [other for position, other in enumerate(self.offsets) if position != index]
        self.offsets = [(other - offset) & PHASE_MASK for other in others] + [(-offset) & PHASE_MASK]
        return bool(clips[index])

    def _candidates(self):
        silent = (self.word.copy(), np.zeros_like(self.amp), self.atten.copy(), "silence")
        options = [silent]
        if self.plan is not None:
            for label, settings in self.plan.successors(self.label):
                word, amp, atten = self.word.copy(), np.zeros_like(self.amp), self.atten.copy()
                for slot, (slot_word, slot_amp, slot_atten) in settings.items():
                    word[slot] = slot_word
                    amp[slot] = slot_amp
                    atten[slot] = slot_atten
                options.append((word, amp, atten, label))
        return options

    def _fits(self, beats, base, word, amp, atten):
        """Clip flags of consecutive beats from base with these settings, None if any beat differs.

        The last beat is tried first, because a wrong start shows most there.
        """
        last = len(beats) - 1
        order = [last] + list(range(last))
        clips = [False] * len(beats)
        for index in order:
            _, beat_i, beat_q, _ = beats[index]
            phase = (base + index * self.lanes * word) & PHASE_MASK
            out_i, out_q, clip = self.predict(phase, word, amp, atten)
            if as_list(out_i) != beat_i or as_list(out_q) != beat_q:
                return None
            clips[index] = clip
        return clips

    def _relock(self, cycle, dac_i, dac_q):
        """New settings from this beat, or from an earlier beat that the old ones also explained.

        Every start that explains all beats from it on is kept. The latest is taken, and the
        others stay as alternatives until a later beat tells them apart.
        """
        beats = list(self.history) + [(cycle, as_list(dac_i), as_list(dac_q), self.base.copy())]
        starts = np.array([beat[3] for beat in beats[::-1]])  # start base per number of beats back
        backs = np.arange(len(beats), dtype=np.int64)
        lanes = np.arange(self.lanes, dtype=np.int64)
        found = []
        for word, amp, atten, label in self._candidates():
            # This beat alone for every start at once, then every beat for the starts it leaves
            bases = (starts + backs[:, None] * self.lanes * word[None, :]) & PHASE_MASK
            phases = (bases[:, :, None] + lanes[None, None, :] * (word[None, :, None] & PHASE_MASK)) & PHASE_MASK
            shape = (len(beats), self.slots)
            out_i, out_q, _ = tone_sum(phases, np.broadcast_to(amp, shape), np.broadcast_to(atten, shape))
            hits = np.nonzero((out_i == dac_i).all(axis=1) & (out_q == dac_q).all(axis=1))[0]
            for back in hits.tolist():
                first = len(beats) - 1 - back
                clips = self._fits(beats[first:], beats[first][3], word, amp, atten)
                if clips is not None:
                    found.append((back, beats[first:], word, amp, atten, label, clips))
        found = [item[1:] for item in sorted(found, key=lambda item: item[0])]
        if found:
            self.alternatives = [(span[0][0], span[0][3], word, amp, atten, label) for span, word, amp, atten, label, _ in found[1:]]
            return self._take_span(*found[0])
        self.history.clear()
        if not self.amp.any():
            found = self._search_silence(cycle, dac_i, dac_q)
            if found is not None:
                return found
        else:
            found = self._search_silence(cycle, dac_i, dac_q, new_slots_only=True)
            if found is not None:
                return found
        self.mismatches.append((cycle, as_list(dac_i), as_list(dac_q), self.label))
        self.alternatives = []
        return False

    def _take_span(self, span, word, amp, atten, label, clips):
        """Take settings that began on the first beat of span, which ends with this beat."""
        alternatives = self.alternatives
        start_base = span[0][3]
        self._take(span[0][0], start_base, word, amp, atten, label)
        self.alternatives = alternatives
        for index, (cycle, _, _, _) in enumerate(span[:-1]):
            base = (start_base + index * self.lanes * word) & PHASE_MASK
            self.rewound.append((cycle, clips[index], self._contributions_of(base, word, amp, atten)))
        self.base = (start_base + (len(span) - 1) * self.lanes * word) & PHASE_MASK
        return clips[-1]

    def _try_alternatives(self, cycle, dac_i, dac_q):
        """Another start of the last event that explains every beat since it, which then replaces it."""
        if not self.alternatives:
            return None
        event = self.events[-1]
        beats = list(self.history) + [(cycle, as_list(dac_i), as_list(dac_q), None)]
        for start_cycle, start_base, word, amp, atten, label in self.alternatives:
            base = (start_base + (beats[0][0] - start_cycle) * self.lanes * word) & PHASE_MASK
            clips = self._fits(beats, base, word, amp, atten)
            if clips is None:
                continue
            self.alternatives = [item for item in self.alternatives if item[0] != start_cycle or item[5] != label]
            event.cycle, event.base, event.label = start_cycle, start_base.copy(), label
            event.word, event.amp, event.atten = word.copy(), amp.copy(), atten.copy()
            self.word, self.amp, self.atten, self.label = word.copy(), amp.copy(), atten.copy(), label
            self.base = (start_base + (cycle - start_cycle) * self.lanes * word) & PHASE_MASK
            rebased = [(when, beat_i, beat_q, (start_base + (when - start_cycle) * self.lanes * word) & PHASE_MASK) for when, beat_i, beat_q, _ in self.history]
            self.history = deque(rebased, maxlen=REWIND_BEATS)
            self._sounding = None
            self._beat_contributions = None
            for earlier in range(start_cycle, cycle):
                base = (start_base + (earlier - start_cycle) * self.lanes * word) & PHASE_MASK
                _, _, clip = self.predict(base, word, amp, atten)
                self.rewound.append((earlier, clip, self._contributions_of(base, word, amp, atten)))
            return clips[-1]
        return None

    def _search_silence(self, cycle, dac_i, dac_q, new_slots_only=False):
        """A tone after silence: find the cycle in which the slots took their new words.

        When the plan leaves the amplitude open, it is fitted per hypothesis and learnt. With
        new_slots_only, other slots are sounding and the search is limited to settings whose
        slots were all silent until now. Such a slot may have taken its word some time before
        it sounds, so its phase is unknown, while a sounding slot's phase never is.
        """
        events = [event for event in self.events if not event.amp.any()]
        start = events[-1].cycle if events else 0
        for word, amp, atten, label in self._candidates()[1:]:
            owned = amp != 0
            if not owned.any():
                continue
            if new_slots_only:
                if (owned & (self.amp != 0)).any():
                    continue
                sounded = [event.cycle for event in self.events if (event.amp[owned] != 0).any()]
                start = sounded[-1] if sounded else 0
            span = min(cycle - start, SEARCH_LIMIT)
            changed = np.arange(span + 1, dtype=np.int64)  # cycles spent with the new words
            old_steps = (span - changed)[:, None] * (self.lanes * self.word)[None, :]
            new_steps = changed[:, None] * (self.lanes * word)[None, :]
            base_then = self.base - span * self.lanes * self.word
            bases = (base_then[None, :] + old_steps + new_steps) & PHASE_MASK
            lanes = np.arange(self.lanes, dtype=np.int64)
            phases = (bases[:, :, None] + lanes[None, None, :] * (word[None, :, None] & PHASE_MASK)) & PHASE_MASK
            beats = phases.shape[0]
            trials = [amp]
            if self.plan is not None and self.plan.amplitude is None:
                trials = self._fit_amplitudes(phases, owned, atten, dac_i, dac_q)
            for trial in trials:
                amps = np.broadcast_to(trial, (beats, self.slots)) if trial.ndim == 1 else trial
                out_i, out_q, clip = tone_sum(phases, amps, np.broadcast_to(atten, (beats, self.slots)))
                hits = np.nonzero((out_i == dac_i).all(axis=1) & (out_q == dac_q).all(axis=1))[0]
                if hits.size:
                    found = np.asarray(amps[hits[0]])
                    self.offsets = [(bases[hit] - bases[hits[0]]) & PHASE_MASK for hit in hits[1:]]
                    self.offset_event = len(self.events)
                    if self.plan is not None and self.plan.amplitude is None:
                        self.plan.amplitude = int(found[owned][0])
                        label = self.plan.relabel(label)
                    self._take(cycle, bases[hits[0]], word, found, atten, label)
                    return bool(clip[hits[0]])
        return None

    def _fit_amplitudes(self, phases, owned, atten, dac_i, dac_q):
        """Least-squares amplitude per hypothesis, shared by the owned slots, and its neighbours."""
        cosine, sine = unit_phasor(phases)
        gain = (1 << (3 - atten)).astype(float) / 2**18
        model_i = (cosine * (gain * owned)[None, :, None]).sum(axis=1)
        model_q = (sine * (gain * owned)[None, :, None]).sum(axis=1)
        power = (model_i**2 + model_q**2).sum(axis=1)
        power[power == 0] = 1
        estimate = np.rint(((dac_i * model_i + dac_q * model_q).sum(axis=1)) / power).astype(np.int64)
        trials = []
        for offset in (0, -1, 1, -2, 2):
            values = np.clip(estimate + offset, 0, 0xFFFF)
            trials.append(values[:, None] * owned[None, :].astype(np.int64))
        return trials

    def _take(self, cycle, base, word, amp, atten, label):
        self.history.clear()
        self.alternatives = []
        self.base = base.copy()
        self.word = word.copy()
        self.amp = amp.copy()
        self.atten = atten.copy()
        self.label = label
        self._sounding = None
        self._beat_contributions = None
        event = Event(cycle, self.base.copy(), self.word.copy(), self.amp.copy(), self.atten.copy(), label)
        self.events.append(event)
        for listener in self.listeners:
            listener(event)

    # PHASORS FOR THE MODEL
    def phasors_between(self, slot, first, last):
        """Integer unit phasors (cos, sin) of a slot for beats first..last-1, lanes in columns."""
        cycles = np.arange(first, last, dtype=np.int64)
        bases = np.zeros(cycles.size, dtype=np.int64)
        words = np.zeros(cycles.size, dtype=np.int64)
        # Events come in cycle order, so the last one at or before first and those
        # inside the span set every beat.
        starts = [event.cycle for event in self.events]
        earliest = max(bisect_right(starts, first) - 1, 0)
        for event in self.events[earliest:]:
            if event.cycle >= last:
                break
            mask = cycles >= event.cycle
            bases[mask] = (event.base[slot] + (cycles[mask] - event.cycle) * self.lanes * event.word[slot]) & PHASE_MASK
            words[mask] = event.word[slot]
        lanes = np.arange(self.lanes, dtype=np.int64)
        phases = (bases[:, None] + lanes[None, :] * (words[:, None] & PHASE_MASK)) & PHASE_MASK
        return unit_phasor(phases)
