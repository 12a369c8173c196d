import math
from dataclasses import dataclass

from .build import Build
from .descriptor import JOB_READOUT
from .readout import (
    ACQ_TO_WINDOW,
    CAUSE_ILLEGAL,
    CAUSE_OVERFLOW,
    CAUSE_OVERLAP,
    CAUSE_OVERRUN,
    CAUSE_UNDERFLOW,
    MAX_LENGTH,
    OP_ACQUIRE,
    OP_BRANCH,
    OP_END,
    OP_LOOP,
    OP_NEXT,
    OP_PLAY,
    OP_TRIGGER,
    OP_WAIT,
    PLAY_ACTIVE_TAIL,
    PLAY_TO_DAC,
    PROGRAM_DEPTH,
    STACK_DEPTH,
    WAIT_CYCLES,
    WAIT_RESULT,
    WAIT_TRIGGER,
    WINDOW_TO_FEEDBACK,
    WINDOW_TO_RESULT,
)

NEVER = math.inf


@dataclass
class Command:
    kind: str  # "play" or "acquire"
    issue: int
    slots: int
    row: int
    length: int
    delay: int = 0
    record: bool = False
    index: int = 0  # acquisitions accepted in the job before this one
    accepted: bool = True

    @property
    def last_beat(self):
        """Last window beat on the ADC port (acquisition)."""
        return self.issue + 2 + self.delay + self.length

    @property
    def first_beat(self):
        return self.issue + ACQ_TO_WINDOW + self.delay

    @property
    def result(self):
        return self.last_beat + WINDOW_TO_RESULT

    @property
    def feedback(self):
        return self.last_beat + WINDOW_TO_FEEDBACK

    @property
    def end(self):
        """Last cycle in which the command is outstanding."""
        if self.kind == "play":
            return self.issue + self.length + PLAY_ACTIVE_TAIL
        return self.result

    def rows_on_dac(self):
        """(DAC cycle, envelope row) of every row of a play."""
        first = self.issue + PLAY_TO_DAC
        return [(first + n, (self.row + n) % 1024) for n in range(self.length)]


def clamp_length(value):
    return min(max(value, 1), MAX_LENGTH)


def trigger_edges(high_cycles):
    """Edge cycles for trigger_in driven high in the given cycles (sampled at each cycle's closing edge)."""
    high = set(high_cycles)
    return sorted(k + 2 for k in high if k - 1 not in high)


@dataclass
class Interval:
    first: int
    last: int  # inclusive
    quiet_last: int  # last cycle in which quiet is possible


class Sequencer:
    """Cycle timing of one pulse job, readout or sequence, from its start cycle.

    run_to() executes the instructions up to a cycle. A branch asks result_mask(command)
    for the state mask of an ended acquisition, so it can run beside a simulation.
    """

    def __init__(self, build: Build, descriptor, program, ringdown, start, edges=(), result_mask=None):
        self.build = build
        self.descriptor = descriptor
        self.program = program
        self.ringdown = ringdown
        self.start = start
        self.edges = sorted(edges)
        self.result_mask = result_mask or (lambda command: 0)
        self.mask_limit = descriptor.slot_mask & build.mask_bits
        self.commands = []
        self.trigger_high = set()
        self.intervals = []
        self.end_cycle = None  # cycle of END
        self.error = None  # (cause bit, cycle)
        self.cycle = start + ringdown + 1  # next instruction
        self.pc = descriptor.program_start
        self.stack = []
        self.acquisitions = 0
        self.shot = 0
        self.executed = []  # (cycle, address)
        self.waiting = None  # (cycle, free) of a trigger wait whose edge has not been seen

    @property
    def finished(self):
        return self.end_cycle is not None or self.error is not None

    # COMMAND SIDE
    def outstanding(self, kind, cycle):
        return [command for command in self.commands if command.kind == kind and command.accepted and command.issue <= cycle <= command.end]

    def _issue(self, kind, cycle, slots, row, length, delay=0, record=False):
        active = [command for command in self.commands if command.kind == kind and command.accepted and command.issue < cycle <= command.end]
        command = Command(kind, cycle, slots & self.mask_limit, row, clamp_length(length), delay, record, self.acquisitions, not active)
        self.commands.append(command)
        if not command.accepted:
            self.error = (CAUSE_OVERLAP, cycle + 1)
        elif kind == "acquire":
            self.acquisitions += 1
        return command

    def latest_mask(self, cycle):
        """State mask of the latest acquisition ended before the cycle."""
        ended = [command for command in self.commands if command.kind == "acquire" and command.accepted and command.result < cycle]
        if not ended:
            return 0
        return self.result_mask(max(ended, key=lambda command: command.result))

    def busy(self, cycle):
        mask = 0
        for command in self.commands:
            if command.accepted and command.issue <= cycle <= command.end:
                mask |= command.slots
        return mask

    def quiet(self, cycle, job_end=NEVER):
        if cycle < self.start or cycle > job_end:
            return True
        if self.busy(cycle) or self.outstanding("play", cycle) or self.outstanding("acquire", cycle):
            return False
        return any(interval.first <= cycle <= interval.quiet_last for interval in self.intervals)

    def acquisitions_ended(self):
        return [command for command in self.commands if command.kind == "acquire" and command.accepted]

    # EXECUTION
    def run_to(self, cycle):
        while not self.finished and self.cycle <= cycle:
            if self.waiting is not None and not self._trigger_arrived(cycle):
                return
            if self.descriptor.job_type == JOB_READOUT:
                self._readout_step()
            else:
                self._instruction()

    def _readout_step(self):
        desc = self.descriptor
        period = desc.period
        e = self.cycle
        if self.shot >= desc.shots:
            self.end_cycle = e
            return
        self.executed.append((e, self.shot))
        self._issue("play", e + 1, desc.slot_mask, desc.play_row, desc.play_length)
        self._issue("acquire", e + 1, desc.slot_mask, desc.weight_row, desc.acq_length, desc.acq_delay, True)
        if desc.free_gaps and period > 1:
            self.intervals.append(Interval(e + 1, e + period - 1, e + period - 1 - self.ringdown))
        self.shot += 1
        self.cycle = e + period

    def _instruction(self):
        e = self.cycle
        address = self.pc
        self.executed.append((e, address))
        word = self.program[address] if address < len(self.program) else 0
        opcode = (word >> 60) & 0xF
        following = e + 1
        jump = None

        if opcode in (OP_PLAY, OP_ACQUIRE):
            length = (word >> 32) & 0x7FF
            if length == 0 or length > MAX_LENGTH:
                self.error = (CAUSE_ILLEGAL, e)
                return
            slots = word & 0xFFFF
            row = (word >> 16) & 0x3FF
            if opcode == OP_PLAY:
                self._issue("play", e + 1, slots, row, length)
            else:
                self._issue("acquire", e + 1, slots, row, length, (word >> 44) & 0xFFFF, bool((word >> 26) & 1))
        elif opcode == OP_WAIT:
            count = max(word & 0xFFFFFFFF, 1)
            mode = (word >> 32) & 3
            free = bool((word >> 34) & 1)
            if mode == WAIT_CYCLES:
                following = e + count
                if free and count > 1:
                    self.intervals.append(Interval(e + 1, e + count - 1, e + count - 1 - self.ringdown))
            elif mode == WAIT_TRIGGER:
                self.waiting = (e, free)
                self.executed.pop()
                if not self._trigger_arrived(math.inf):
                    return
                self.waiting = None
                edge = next(c for c in self.edges if c >= e)
                following = edge + 1 + (self.ringdown if free else 0)
                if free:
                    self.intervals.append(Interval(e + 1, edge, edge))
            elif mode == WAIT_RESULT:
                results = [command.result for command in self.outstanding("acquire", e)]
                following = max([e] + results) + 1
            else:
                self.error = (CAUSE_ILLEGAL, e)
                return
        elif opcode == OP_BRANCH:
            select = word & 0xFFFF
            value = (word >> 16) & 0xFFFF
            if (self.latest_mask(e) & select) == value:
                jump = (word >> 32) & 0xFF
        elif opcode == OP_TRIGGER:
            width = max(word & 0xFF, 1)
            # a restart ends the pulse W cycles after the new instruction
            self.trigger_high = {c for c in self.trigger_high if c <= e}
            self.trigger_high.update(range(e + 1, e + width + 1))
        elif opcode == OP_LOOP:
            if len(self.stack) >= STACK_DEPTH:
                self.error = (CAUSE_OVERFLOW, e)
                return
            self.stack.append([address + 1, max(word & 0xFFFF, 1)])
        elif opcode == OP_NEXT:
            if not self.stack:
                self.error = (CAUSE_UNDERFLOW, e)
                return
            if self.stack[-1][1] > 1:
                self.stack[-1][1] -= 1
                jump = self.stack[-1][0]
            else:
                self.stack.pop()
        elif opcode == OP_END:
            self.end_cycle = e
            return
        else:
            self.error = (CAUSE_ILLEGAL, e)
            return

        if self.error is not None:
            return
        if jump is not None:
            self.pc = jump
        elif address == PROGRAM_DEPTH - 1:
            self.error = (CAUSE_OVERRUN, e + 1)
            return
        else:
            self.pc = address + 1
        self.cycle = following

    def _trigger_arrived(self, cycle):
        """The edge that ends a pending trigger wait is known by this cycle."""
        first, _ = self.waiting
        return any(first <= edge <= cycle for edge in self.edges)

    def add_edges(self, edges):
        self.edges = sorted(set(self.edges) | set(edges))

    # JOB END
    def normal_end(self, records_idle=lambda cycle: True):
        """First cycle after END with nothing outstanding."""
        if self.end_cycle is None:
            return None
        last = max([self.end_cycle] + [command.end for command in self.commands if command.accepted])
        cycle = max(self.end_cycle + 1, last + 1)
        while not records_idle(cycle):
            cycle += 1
        return cycle
