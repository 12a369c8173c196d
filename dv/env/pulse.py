import math
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model import registers as regs
from model.nco import SAMPLE_MAX, SAMPLE_MIN, phasor_int
from model.pulse_side import PulseTones, ToneTable, acquisition_result
from model.readout import (
    MEM_ENVELOPE,
    MEM_PROGRAM,
    MEM_WEIGHT,
    ROWS,
    TONE_LATENCY,
    ToneEntry,
    program_words,
    table_words,
)
from model.sequencer import Sequencer, trigger_edges

from .apb import raw_access


@dataclass
class PulseJob:
    descriptor: object
    program: list
    ringdown: int
    anchor: str = "dac"  # first port event that fixes the start cycle: dac, trigger or feedback
    name: str = "job"
    sequencer: Sequencer = None
    start: int = None
    results: dict = field(default_factory=dict)  # id(command) -> (mask, sums, record)
    feedback_seen: list = field(default_factory=list)  # (cycle, mask)
    halted: int = None  # cycle of a reset or abort that cut the job
    pushed: int = None  # cycle in which the PUSH write returned


def anchor_offset(job, build, envelope, table):
    """Cycles from the start cycle to the job's first port event, from a dry run."""
    dry = Sequencer(build, job.descriptor, job.program, job.ringdown, 0)
    dry.run_to(200_000)
    if job.anchor == "trigger":
        return min(dry.trigger_high)
    if job.anchor == "feedback":
        return min(command.feedback for command in dry.commands if command.kind == "acquire" and command.accepted)
    for command in sorted(dry.commands, key=lambda item: item.issue):
        if command.kind != "play" or not command.accepted:
            continue
        for cycle, row in command.rows_on_dac():
            for slot in range(build.num_slots):
                if (command.slots >> slot) & 1 and table.entry(slot, math.inf).amp and envelope[row][slot]:
                    return cycle
    raise ValueError(f"{job.name}: no play sounds, anchor on trigger or feedback")


class PulseTracker:
    """Lockstep model of the pulse side beside the simulation.

    Takes the sample loop's tracker place: predicts every DAC beat from the sequencer
    model, hands the per-slot tones to the feedline and checks the feedback and
    trigger outputs in every cycle. Sweep tones are accepted only where the model's
    quiet time allows them, and are then passed to the feedline at sweep_word.
    """

    def __init__(self, dut, build, loop):
        self.dut = dut
        self.build = build
        self.loop = loop
        self.lanes = build.lanes
        # rows the host has not loaded are unknown after power-up, and the model refuses to use them
        self.envelope = [[None] * build.num_slots for _ in range(ROWS)]
        self.weights = [[None] * build.num_slots for _ in range(ROWS)]
        self.table = ToneTable(build)
        # the first beat of a new word may or may not have advanced by it, so both are followed until one fails
        self.hypotheses = [PulseTones(build, self.envelope, self.table), PulseTones(build, self.envelope, self.table, early_advance=True)]
        self.queue = []
        self.jobs = []
        self.trigger_in_high = set()
        self.qubit_states = None  # function of the acquisition index, set before each acquisition
        self.sweep_word = None
        self.sweep_beats = []
        self.mismatches = []
        self.feedback_errors = []
        self.trigger_errors = []
        self.events = []
        self.plan = None
        self.last_integral = {}
        self.fb_mask = 0
        self.log = {}  # cycle -> (fb_valid, fb_mask, trigger_out)
        self.early_beats = []  # non-zero beats while no job was anchored
        self._contributions = []
        self._cycle = None
        self._pending_states = {}
        self._scheduled = set()
        loop.cycle_hooks.append(self._hook)

    # SET-UP
    def expect(self, job):
        self.queue.append(job)
        return job

    def drive_trigger(self, cycles):
        """Drive trigger_in high in these cycles, and give the running job the edges."""
        self.trigger_in_high |= set(cycles)
        edges = trigger_edges(self.trigger_in_high)
        for job in self.jobs:
            job.sequencer.add_edges(edges)

    @property
    def tones(self):
        return self.hypotheses[0]

    @property
    def current(self):
        return self.jobs[-1] if self.jobs else None

    def all_commands(self):
        return [command for job in self.jobs for command in job.sequencer.commands]

    def busy(self, cycle):
        mask = 0
        for job in self.jobs:
            if job.halted is not None and cycle >= job.halted:
                continue
            mask |= job.sequencer.busy(cycle)
        return mask

    def quiet(self, cycle):
        for job in self.jobs:
            if job.halted is not None and cycle >= job.halted:
                continue
            if not job.sequencer.quiet(cycle, job_end=job.sequencer.normal_end() or math.inf):
                return False
        return True

    def reset(self):
        """The block is in reset: pulse state, oscillators and the feedback mask clear."""
        cycle = self._cycle if self._cycle is not None else 0
        for job in self.jobs:
            if job.halted is None:
                job.halted = cycle
        for tones in self.hypotheses:
            tones.reset()
        self.table.__init__(self.build)
        self.fb_mask = 0
        self.last_integral = {}

    # LOOP HOOK
    def _hook(self, cycle, loop):
        if self.trigger_in_high is not None:
            self.dut.trigger_in.value = int(cycle in self.trigger_in_high)
        states = self._pending_states.pop(cycle, None)
        if states is not None:
            loop.feedline.qubit_states = tuple(states)

    # ONE BEAT
    def observe(self, cycle, dac_i, dac_q, advance=True):
        self._cycle = cycle
        fb_valid = int(self.dut.fb_valid.value)
        fb_mask = int(self.dut.fb_mask.value)
        trigger_out = int(self.dut.trigger_out.value)
        self.log[cycle] = (fb_valid, fb_mask, trigger_out)
        silent = not (np.any(dac_i) or np.any(dac_q))

        job = self.current
        anchored = None
        if self.queue and (job is None or self._job_over(job, cycle)):
            anchored = self._try_anchor(cycle, silent, fb_valid, trigger_out)
        for job in self.jobs:
            if job.halted is None:
                job.sequencer.run_to(cycle)
                self._schedule_states(job, cycle)
        if anchored is not None:
            self._replay(anchored.start, cycle)
        self.table.step(cycle, self.busy(cycle))

        plays = [c for c in self.all_commands() if c.kind == "play" and c.accepted and not self._cut(c)]
        predictions = []
        for tones in self.hypotheses:
            amp, phases = tones.beat(cycle, self.busy, plays)
            predictions.append((tones, amp) + self._predict(tones, amp, phases))
        matching = [entry for entry in predictions if np.array_equal(entry[2], dac_i) and np.array_equal(entry[3], dac_q)]
        if matching and len(matching) < len(predictions):
            self.hypotheses = [entry[0] for entry in matching]
        _, amp, out_i, out_q, clip, contributions = (matching or predictions)[0]
        self._contributions = contributions
        if not (np.array_equal(out_i, dac_i) and np.array_equal(out_q, dac_q)):
            if self.sweep_word is not None and not amp.any() and self.quiet(cycle - TONE_LATENCY):
                self.sweep_beats.append(cycle)
                self._contributions = [(self.sweep_word, [complex(int(i), int(q)) for i, q in zip(dac_i, dac_q)])]
                clip = False
            elif not self.jobs and not silent:
                self.early_beats.append(cycle)
                self._contributions = []
            else:
                self.mismatches.append((cycle, dac_i.tolist(), dac_q.tolist(), f"pulse model, expected I {out_i.tolist()} Q {out_q.tolist()}"))
        self._check_outputs(cycle, fb_valid, fb_mask, trigger_out)
        return clip

    def advance(self):
        pass

    def contributions(self):
        return self._contributions

    # HELPERS
    def _cut(self, command):
        for job in self.jobs:
            if command in job.sequencer.commands:
                return job.halted is not None and command.issue >= job.halted
        return False

    def _job_over(self, job, cycle):
        if job.halted is not None:
            return True
        if job.sequencer.error is not None:
            return cycle > max([job.sequencer.error[1]] + [c.end for c in job.sequencer.commands if c.accepted])
        end = job.sequencer.normal_end()
        return end is not None and cycle > end

    def _try_anchor(self, cycle, silent, fb_valid, trigger_out):
        job = self.queue[0]
        seen = {"dac": not silent, "trigger": trigger_out == 1, "feedback": fb_valid == 1}[job.anchor]
        if not seen:
            return None
        self.queue.pop(0)
        offset = anchor_offset(job, self.build, self.envelope, self.table)
        job.start = cycle - offset
        edges = trigger_edges(self.trigger_in_high or ())
        job.sequencer = Sequencer(self.build, job.descriptor, job.program, job.ringdown, job.start, edges, lambda command, job=job: self.result(job, command)[0])
        self.jobs.append(job)
        return job

    def _replay(self, first, cycle):
        """The job's beats so far were silent, but its busy slots already ran their oscillators."""
        first = max(first, min(self.tones.history, default=cycle))
        if first not in self.tones.history:
            return
        plays = [c for c in self.all_commands() if c.kind == "play" and c.accepted]
        for tones in self.hypotheses:
            base, inc = tones.history[first]
            tones.base = base.copy()
            tones.inc = inc.copy()
            for replayed in range(first, cycle):
                tones.beat(replayed, self.busy, plays)

    def _schedule_states(self, job, cycle):
        if self.qubit_states is None:
            return
        for command in job.sequencer.commands:
            if command.kind == "acquire" and command.accepted and id(command) not in self._scheduled:
                self._scheduled.add(id(command))
                self._pending_states[max(command.issue + 1, cycle + 1)] = self.qubit_states(command.index)

    def result(self, job, command):
        key = id(command)
        if key not in job.results:
            job.results[key] = acquisition_result(
                self.build, command, self.tones, self.table, self.weights, self._stream, job.descriptor.tag, job.descriptor.integrals, self.last_integral
            )
        return job.results[key]

    def _stream(self, first, last):
        adc_i, adc_q, _, valid, _, _ = self.loop.stream(first, last)
        return adc_i, adc_q, valid

    def _predict(self, tones, amp, phases):
        totals_i = [0] * self.lanes
        totals_q = [0] * self.lanes
        contributions = []
        for slot in np.nonzero(amp)[0]:
            scale = int(amp[slot]) << 3
            values = []
            for lane in range(self.lanes):
                cosine, sine = phasor_int(int(phases[slot][lane]))
                totals_i[lane] += scale * cosine
                totals_q[lane] += scale * sine
                values.append(complex(scale * cosine, scale * sine) / 2**18)
            contributions.append((int(tones.inc[slot]), values))
        out_i = [(value + (1 << 17)) >> 18 for value in totals_i]
        out_q = [(value + (1 << 17)) >> 18 for value in totals_q]
        clip = any(value > SAMPLE_MAX or value < SAMPLE_MIN for value in out_i + out_q)
        out_i = np.array([min(max(value, SAMPLE_MIN), SAMPLE_MAX) for value in out_i], dtype=np.int64)
        out_q = np.array([min(max(value, SAMPLE_MIN), SAMPLE_MAX) for value in out_q], dtype=np.int64)
        return out_i, out_q, clip, contributions

    def _check_outputs(self, cycle, fb_valid, fb_mask, trigger_out):
        expected_fb = None
        expected_trigger = 0
        for job in self.jobs:
            if job.halted is not None and cycle >= job.halted:
                continue
            sequencer = job.sequencer
            for command in sequencer.commands:
                if command.kind == "acquire" and command.accepted and command.feedback == cycle:
                    expected_fb = self.result(job, command)[0]
            expected_trigger |= int(cycle in sequencer.trigger_high)
        if fb_valid and self.jobs:
            self.jobs[-1].feedback_seen.append((cycle, fb_mask))
        if expected_fb is not None:
            self.fb_mask = expected_fb
        if fb_valid != int(expected_fb is not None) or fb_mask != self.fb_mask:
            self.feedback_errors.append((cycle, fb_valid, fb_mask, expected_fb, self.fb_mask))
        if trigger_out != expected_trigger:
            self.trigger_errors.append((cycle, trigger_out, expected_trigger))


# HOST SIDE
async def load_memory(apb, select, words, address=0):
    await apb.write(regs.MEM_SELECT, select)
    await apb.write(regs.MEM_ADDR, address)
    for word in words:
        await apb.write(regs.MEM_DATA, word)


async def load_envelope(test, rows):
    """rows[r][s], from row 0. The model's copy follows."""
    await load_memory(test.apb, MEM_ENVELOPE, table_words(test.build, rows))
    for index, values in enumerate(rows):
        test.pulse.envelope[index][:] = [value & 0xFFFF for value in values]


async def load_weights(test, rows):
    await load_memory(test.apb, MEM_WEIGHT, table_words(test.build, rows))
    for index, values in enumerate(rows):
        test.pulse.weights[index][:] = [((value + 0x8000) & 0xFFFF) - 0x8000 for value in values]


async def load_program(test, instructions, start=0):
    await load_memory(test.apb, MEM_PROGRAM, program_words(instructions), 2 * start)


async def stage_entry(apb, slot, entry):
    base = regs.TONE_STAGE + 0x10 * slot
    await apb.write(base, entry.freq)
    await apb.write(base + 4, entry.amp)
    await apb.write(base + 8, entry.angle)
    await apb.write(base + 12, entry.threshold)


async def set_entries(test, entries):
    """Stage and commit idle slots' entries before a job, and tell the model."""
    mask = 0
    for slot, entry in entries.items():
        await stage_entry(test.apb, slot, entry)
        mask |= 1 << slot
    await test.apb.write(regs.TONE_COMMIT, mask)
    await ClockCycles(test.dut.clk, 4)
    for slot, entry in entries.items():
        test.pulse.table.set_active(slot, entry, test.loop.cycle - 1)


async def read_active(apb, slot):
    base = regs.TONE_ACTIVE + 0x10 * slot
    values = [await apb.read(base + 4 * field_index) for field_index in range(4)]
    return ToneEntry(*values)


async def timed_write(test, address, data):
    """One APB write driven by hand. Returns the cycle of its access phase and pslverr."""
    await test.apb.quiet()
    dut = test.dut
    cycle = {}

    async def watch():
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle["access"] = test.loop.cycle

    watcher = cocotb.start_soon(watch())
    _, error, waits = await raw_access(dut, True, address, data)
    await watcher
    return cycle["access"], bool(error)
