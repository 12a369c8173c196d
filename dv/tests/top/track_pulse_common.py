import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from env.pulse import PulseTracker
from model.nco import PHASE_MASK, SAMPLE_MAX, SAMPLE_MIN, unit_phasor
from model.readout import BUSY_TO_OWNER, PLAY_TO_DAC, ROWS, play_amplitude, readout_drop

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


class ShotResetPulseTracker(SweepAwarePulseTracker):
    """Sweep-aware pulse model whose qubits return to state 0 after each acquisition window.

    A track window is measured in the shot gaps, so a dispersive shift left over from the
    last shot would move the dip that the track job sees. Every qubit is therefore reset in
    the ADC beat after the window's last one.

    The DAC port leaves the low bits of a tracked slot's phase open, which moves its
    integrals by a few counts. The model keeps every phase that explains a play, so a shot
    record can be checked against the integrals of all of them.
    """

    def __init__(self, dut, build, loop):
        super().__init__(dut, build, loop)
        self.play_phases = {}  # (slot, play issue) -> [(entry, bases, first cycle)]

    def _find_phases(self, cycle, dac_i, dac_q):
        super()._find_phases(cycle, dac_i, dac_q)
        for slot in self.tracked:
            kept = self.solutions.get(slot)
            issues = [issue for played, issue, _ in self.chosen if played == slot]
            if kept and issues:
                self.play_phases[(slot, issues[-1])] = [(entry, bases, first) for entry, bases, first in kept if bases is not None]

    def possible_values(self, slot, play_issue, played, command, angle, chunk=4096):
        """Rotated integrals (v_re, v_im) of an acquisition over every phase kept for its play."""
        adc_i, adc_q, _, valid, _, _ = self.loop.stream(command.first_beat, command.last_beat + 1)
        weights = np.array([self.weights[(command.row + index) % ROWS][slot] for index in range(command.length)], dtype=np.int64)
        offsets = np.arange(command.first_beat, command.last_beat + 1, dtype=np.int64)
        lanes = np.arange(self.lanes, dtype=np.int64)
        drop = readout_drop(self.build)
        cosine_angle, sine_angle = unit_phasor(np.array([(angle & 0xFFFF) << 16]))
        values = set()
        for entry, bases, first in self.play_phases.get((slot, play_issue), []):
            if entry != played:
                continue
            advance = ((offsets - first) * self.lanes * entry.freq)[:, None] + lanes[None, :] * entry.freq
            for start in range(0, len(bases), chunk):
                phases = (bases[start : start + chunk, None, None] + advance[None, :, :]) & PHASE_MASK
                cosine, sine = unit_phasor(phases)
                y_i = (adc_i[None] * cosine + adc_q[None] * sine).sum(axis=2)
                y_q = (adc_q[None] * cosine - adc_i[None] * sine).sum(axis=2)
                r_i = ((y_i + (1 << (drop - 1))) >> drop) * valid[None]
                r_q = ((y_q + (1 << (drop - 1))) >> drop) * valid[None]
                z_i = (r_i * weights[None]).sum(axis=1)
                z_q = (r_q * weights[None]).sum(axis=1)
                v_re = (z_i * cosine_angle[0] + z_q * sine_angle[0]) >> 33
                v_im = (z_q * cosine_angle[0] - z_i * sine_angle[0]) >> 33
                values.update(zip(v_re.tolist(), v_im.tolist()))
        return values

    def _schedule_states(self, job, cycle):
        fresh = [c for c in job.sequencer.commands if c.kind == "acquire" and c.accepted and id(c) not in self._scheduled]
        super()._schedule_states(job, cycle)
        if self.qubit_states is None:
            return
        for command in fresh:
            self._pending_states[command.last_beat + 1] = (0,) * len(self.loop.feedline.resonators)


class WriteResponses:
    """Write bursts and responses on the AXI manager port, with the cycle of each handshake."""

    def __init__(self, dut, loop):
        self.dut = dut
        self.loop = loop
        self.bursts = {}  # id -> [(cycle, address, beats)]
        self.responses = {}  # id -> [cycle]
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        rising = RisingEdge(dut.clk)
        read_only = ReadOnly()
        while True:
            await rising
            await read_only
            cycle = self.loop.cycle
            if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1:
                burst = (cycle, int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1)
                self.bursts.setdefault(int(dut.m_axi_awid.value), []).append(burst)
            if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1:
                self.responses.setdefault(int(dut.m_axi_bid.value), []).append(cycle)

    def last_response(self, first, last):
        """Cycle of the last write response of the bursts that cover bytes first..last-1, or None."""
        found = None
        for ident, bursts in self.bursts.items():
            responses = self.responses.get(ident, [])
            # responses of one ID come back in the order of its bursts
            for number, (_, address, beats) in enumerate(bursts):
                if address < last and first < address + 8 * beats:
                    if number >= len(responses):
                        return None
                    found = max(found or 0, responses[number])
        return found
