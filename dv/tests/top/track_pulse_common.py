import numpy as np

from env.pulse import PulseTracker
from model.nco import PHASE_MASK, SAMPLE_MAX, SAMPLE_MIN, unit_phasor
from model.readout import BUSY_TO_OWNER, PLAY_TO_DAC, ROWS, play_amplitude

LOW_BITS = 14  # phase bits below the sine table's interpolation input


class SweepAwarePulseTracker(PulseTracker):
    """Pulse model beside a track job.

    A sweep beat is handed to the feedline at the grid word nearest to the frequency seen
    between its lanes. The sweep side also runs the oscillator of a tracked slot at words
    that no port shows while its tones are muted, so a tracked slot's phase is found again
    from the first beat of each of its plays, and then checked on every later beat. The
    slot may play with any of its candidate entries (before and after a retune).
    """

    def __init__(self, dut, build, loop):
        super().__init__(dut, build, loop)
        self.grids = []  # (f0, step, lowest, highest) grid of window words
        self.unsnapped = []
        self.tracked = {}  # slot -> candidate entries
        self.solutions = {}  # slot -> list of (entry, bases at the reference cycle, reference cycle)
        self.chosen = []  # (slot, play issue, entry) of every play found again

    # SWEEP WORDS
    def snap(self, dac_i, dac_q):
        lanes = dac_i + 1j * dac_q
        if not np.any(lanes) or len(lanes) < 2:
            return None
        turn = np.angle(np.sum(lanes[1:] * np.conj(lanes[:-1]))) / (2 * np.pi)
        estimate = int(round(turn * 2**32)) & PHASE_MASK
        for f0, step, lowest, highest in self.grids:
            offset = ((estimate - f0 + (1 << 31)) & PHASE_MASK) - (1 << 31)
            index = int(round(offset / step))
            if lowest <= index <= highest and abs(offset - index * step) < step // 4:
                return (f0 + index * step) & PHASE_MASK
        return None

    def observe(self, cycle, dac_i, dac_q, advance=True):
        word = self.snap(np.asarray(dac_i), np.asarray(dac_q))
        self.sweep_word = word if word is not None else self.sweep_word
        if self.jobs and self.tracked:
            self._find_phases(cycle, np.asarray(dac_i), np.asarray(dac_q))
        before = len(self.sweep_beats)
        clip = super().observe(cycle, dac_i, dac_q, advance)
        if len(self.sweep_beats) > before and word is None:
            self.unsnapped.append(cycle)
        return clip

    # TRACKED SLOTS
    def _find_phases(self, cycle, dac_i, dac_q):
        owner = self.busy(cycle - BUSY_TO_OWNER)
        plays = [c for c in self.all_commands() if c.kind == "play" and c.accepted and not self._cut(c)]
        for slot, entries in self.tracked.items():
            if not (owner >> slot) & 1:
                self.solutions.pop(slot, None)
                continue
            command, row = self._playing(slot, plays, cycle)
            if command is None:
                continue
            if slot not in self.solutions:
                self.solutions[slot] = [(entry, None, cycle) for entry in entries]
            known_i, known_q = self._others(cycle, plays, slot)
            kept = []
            for entry, bases, first in self.solutions[slot]:
                scale = play_amplitude(entry.amp, self.envelope[row][slot]) << 3
                if bases is None:
                    bases, first = self._coarse(entry.freq, scale, known_i, known_q, dac_i, dac_q), cycle
                current = (bases + (cycle - first) * self.lanes * entry.freq) & PHASE_MASK
                fits = self._fits(current, entry.freq, scale, known_i, known_q, dac_i, dac_q)
                if fits.any():
                    kept.append((entry, bases[fits], first))
            if not kept:
                # nothing explains the beat, so the base check reports it as a mismatch
                self.solutions[slot] = []
                continue
            self.solutions[slot] = kept
            entry, bases, first = kept[0]
            latest = self.chosen[-1] if self.chosen and self.chosen[-1][:2] == (slot, command.issue) else None
            if latest is None:
                self.chosen.append((slot, command.issue, entry))
            elif latest[2] != entry:
                self.chosen[-1] = (slot, command.issue, entry)
            if latest is None or latest[2] != entry:
                self.table.set_active(slot, entry, command.issue)
            for tones in self.hypotheses:
                tones.base[slot] = (int(bases[0]) + (cycle - first) * self.lanes * entry.freq) & PHASE_MASK
                tones.inc[slot] = entry.freq

    def _playing(self, slot, plays, cycle):
        for command in plays:
            row = cycle - command.issue - PLAY_TO_DAC
            if (command.slots >> slot) & 1 and 0 <= row < command.length:
                index = (command.row + row) % ROWS
                if self.envelope[index][slot]:
                    return command, index
        return None, None

    def _others(self, cycle, plays, slot):
        """Pre-rounding lane sums of every other slot, from a dry run of the model's beat."""
        tones = self.tones
        saved = (tones.base.copy(), tones.inc.copy(), tones.history.get(cycle))
        amp, phases = tones.beat(cycle, self.busy, plays)
        tones.base, tones.inc = saved[0], saved[1]
        if saved[2] is None:
            tones.history.pop(cycle, None)
        else:
            tones.history[cycle] = saved[2]
        known_i = np.zeros(self.lanes, dtype=np.int64)
        known_q = np.zeros(self.lanes, dtype=np.int64)
        for other in np.nonzero(amp)[0]:
            if other == slot:
                continue
            cosine, sine = unit_phasor(phases[other])
            known_i += (int(amp[other]) << 3) * cosine
            known_q += (int(amp[other]) << 3) * sine
        return known_i, known_q

    def _fits(self, bases, word, scale, known_i, known_q, dac_i, dac_q, lanes=None):
        lanes = np.arange(self.lanes, dtype=np.int64) if lanes is None else lanes
        phases = (bases[:, None] + lanes[None, :] * word) & PHASE_MASK
        cosine, sine = unit_phasor(phases)
        out_i = np.clip((known_i[lanes][None, :] + scale * cosine + (1 << 17)) >> 18, SAMPLE_MIN, SAMPLE_MAX)
        out_q = np.clip((known_q[lanes][None, :] + scale * sine + (1 << 17)) >> 18, SAMPLE_MIN, SAMPLE_MAX)
        return np.all((out_i == dac_i[lanes][None, :]) & (out_q == dac_q[lanes][None, :]), axis=1)

    def _coarse(self, word, scale, known_i, known_q, dac_i, dac_q):
        """Every base phase that explains lane 0, whose sine depends on bits 31:14 only."""
        high = np.arange(1 << (32 - LOW_BITS), dtype=np.int64) << LOW_BITS
        high = high[self._fits(high, word, scale, known_i, known_q, dac_i, dac_q, np.array([0]))]
        return (high[:, None] + np.arange(1 << LOW_BITS, dtype=np.int64)[None, :]).ravel()
