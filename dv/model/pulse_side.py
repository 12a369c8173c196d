import math

import numpy as np

from .build import Build
from .nco import PHASE_MASK, unit_phasor
from .readout import (
    BUSY_TO_OWNER,
    ROWS,
    ShotRecord,
    ToneEntry,
    integral,
    play_amplitude,
    rotate,
    state,
)


class ToneTable:
    """Active and pending entries per slot, with activation held off while the slot is busy."""

    def __init__(self, build: Build):
        self.build = build
        self.history = [[(-math.inf, ToneEntry())] for _ in range(build.num_slots)]
        self.pending = [None] * build.num_slots  # (entry, first cycle it may activate)

    def set_active(self, slot, entry, cycle=-math.inf):
        """An entry known to be active from a cycle on, with no pulse job running."""
        self.history[slot] = [(cycle, entry)] if cycle == -math.inf else self.history[slot] + [(cycle, entry)]
        self.pending[slot] = None

    def commit(self, slot, entry, write_cycle):
        """A host commit whose APB access phase is in write_cycle."""
        self.pending[slot] = (entry, write_cycle + 1)

    def step(self, cycle, busy_mask):
        """Activation decided in this cycle, effective in the next."""
        for slot, pending in enumerate(self.pending):
            if pending is None:
                continue
            entry, first = pending
            if cycle >= first and not (busy_mask >> slot) & 1:
                self.history[slot].append((cycle + 1, entry))
                self.pending[slot] = None

    def pending_mask(self):
        return sum(1 << slot for slot, pending in enumerate(self.pending) if pending is not None)

    def entry(self, slot, cycle):
        found = self.history[slot][0][1]
        for first, entry in self.history[slot]:
            if first <= cycle:
                found = entry
            else:
                break
        return found


class PulseTones:
    """Oscillators, ownership and play amplitudes of the pulse side, one DAC beat at a time."""

    def __init__(self, build: Build, envelope, table: ToneTable, early_advance=False):
        self.build = build
        self.early_advance = early_advance
        self.lanes = build.lanes
        self.slots = build.num_slots
        self.envelope = envelope  # envelope[row][slot]
        self.table = table
        self.reset()

    def reset(self):
        self.base = np.zeros(self.slots, dtype=np.int64)
        self.inc = np.zeros(self.slots, dtype=np.int64)
        self.history = {}  # cycle -> (base, inc) of the DAC beat

    def beat(self, cycle, busy, plays):
        """Amplitude per slot and the phases of DAC beat cycle, then advance.

        busy(c) gives the busy mask of cycle c, plays the accepted play commands.
        """
        owner_mask = busy(cycle - BUSY_TO_OWNER)
        amp = np.zeros(self.slots, dtype=np.int64)
        for slot in range(self.slots):
            if (owner_mask >> slot) & 1:
                word = self.table.entry(slot, cycle - BUSY_TO_OWNER).freq & PHASE_MASK
                if self.early_advance and word != self.inc[slot]:
                    # the beat where the word changes has already advanced by the new word
                    self.base[slot] = (self.base[slot] + self.lanes * (word - self.inc[slot])) & PHASE_MASK
                self.inc[slot] = word
        for command in plays:
            row_index = cycle - command.issue - 12
            if not 0 <= row_index < command.length:
                continue
            row = (command.row + row_index) % ROWS
            for slot in range(self.slots):
                if (command.slots >> slot) & 1 and (owner_mask >> slot) & 1:
                    amp[slot] = play_amplitude(self.table.entry(slot, command.issue).amp, self.envelope[row][slot])
        self.history[cycle] = (self.base.copy(), self.inc.copy())
        phases = self.phases(self.base, self.inc)
        self.base = (self.base + self.lanes * self.inc) & PHASE_MASK
        return amp, phases

    def phases(self, base, inc):
        lanes = np.arange(self.lanes, dtype=np.int64)
        return (base[:, None] + lanes[None, :] * (inc[:, None] & PHASE_MASK)) & PHASE_MASK

    def phasor(self, slot, cycle):
        base, inc = self.history[cycle]
        lanes = np.arange(self.lanes, dtype=np.int64)
        return unit_phasor((base[slot] + lanes * (inc[slot] & PHASE_MASK)) & PHASE_MASK)


def acquisition_result(build: Build, command, tones: PulseTones, table: ToneTable, weights, stream, tag, integrals, last_integral):
    """State mask, rotated values and shot record of one acquisition.

    stream(first, last) returns the logged ADC beats (i, q, valid) of cycles first..last-1.
    last_integral holds each slot's last readout integral, updated here. A window without a valid
    beat integrates to zero.
    """
    adc_i, adc_q, valid = stream(command.first_beat, command.last_beat + 1)
    mask = 0
    values = []
    sums = {}
    for slot in range(build.num_slots):
        if not (command.slots >> slot) & 1:
            continue
        beats = []
        for index in range(command.length):
            cycle = command.first_beat + index
            cosine, sine = tones.phasor(slot, cycle)
            weight = weights[(command.row + index) % ROWS][slot]
            beats.append((adc_i[index], adc_q[index], bool(valid[index]), cosine, sine, weight))
        found = integral(beats, build)
        if found is None:
            found = (0, 0)
        last_integral[slot] = found
        sums[slot] = found
        entry = table.entry(slot, command.issue)
        v_re, v_im = rotate(found[0], found[1], entry.angle)
        mask |= state(v_re, entry.threshold) << slot
        values.append((v_re, v_im))
    record = ShotRecord(tag, command.index, mask, command.slots, values if integrals else [])
    return mask, sums, record


def discriminator_setting(state0, state1, scale):
    """Angle (turns times 2^16) and threshold that split two expected complex integrals.

    scale turns a complex integral into v_re units. The angle puts state 1 to the right.
    """
    axis = state1 - state0
    angle = int(round(math.atan2(axis.imag, axis.real) / (2 * math.pi) * 65536)) & 0xFFFF
    turn = np.exp(-2j * math.pi * angle / 65536)
    middle = ((state0 + state1) / 2 * turn).real * scale
    return angle, int(math.floor(middle))
