import math

import numpy as np
from cocotb.triggers import ClockCycles

from env.apb import raw_access
from env.env import LurioTest
from env.pulse import PulseJob, PulseTracker
from model import registers as regs
from model.descriptor import JOB_READOUT, JOB_SEQUENCE
from model.feedline import Resonator
from model.pulse_side import discriminator_setting
from model.readout import MEM_ENVELOPE, MEM_WEIGHT, TYPE_SHOT, PulseDescriptor, ShotRecord, ToneEntry, play_amplitude, readout_drop
from model.records import TYPE_DONE, TYPE_ERROR

AMPLITUDE = 2000
CHI_HZ = 1.0e6
RESONATOR_SPACING_HZ = 10e6
LOOP_DELAY = 4  # sample loop, cycles
MATCHED_DELAY = 9 + LOOP_DELAY  # acquisition delay that integrates the returning pulse
ROTATE_SCALE = 32767 / 2**33  # complex integral to v_re


def hz_to_word(build, hz):
    return int(round(hz / build.sample_rate * 2**32)) & 0xFFFFFFFF


async def load_slot_table(test, select, rows, slots):
    """Rows of the envelope or weight memory from row 0, in the pairs of the given slots only.

    The accesses are driven by hand at two cycles each, with MEM_ADDR written only where the
    words are not consecutive. Other slots stay unknown to the model, so a play or window on
    one of them fails on its unknown row.
    """
    half = test.build.num_slots // 2
    pairs = sorted({slot // 2 for slot in slots})
    table = test.pulse.weights if select == MEM_WEIGHT else test.pulse.envelope
    apb = test.apb
    await apb.quiet()
    refused = 0

    async def access(address, data):
        nonlocal refused
        _, error, _ = await raw_access(test.dut, True, address, data)
        apb._note(True, address, data, bool(error), 0xF)
        refused += error

    await access(regs.MEM_SELECT, select)
    following = None
    for row, values in enumerate(rows):
        for pair in pairs:
            address = row * half + pair
            if address != following:
                await access(regs.MEM_ADDR, address)
            await access(regs.MEM_DATA, (values[2 * pair] & 0xFFFF) | ((values[2 * pair + 1] & 0xFFFF) << 16))
            following = address + 1
            for slot in (2 * pair, 2 * pair + 1):
                value = values[slot] & 0xFFFF
                table[row][slot] = value - 0x10000 if select == MEM_WEIGHT and value & 0x8000 else value
    test.scoreboard.check(refused == 0, f"{refused} memory loads refused")


def flat_top(length, rise=8, peak=0xFFFF):
    values = []
    for index in range(length):
        edge = min(index + 1, length - index, rise)
        values.append(int(peak * edge / rise))
    return values


class PulseTest(LurioTest):
    """Pulse-side test: the sample loop's tracker is replaced by the lockstep pulse model."""

    slots_used = None  # default: every slot of the build

    def connect_phase(self):
        super().connect_phase()
        self.pulse = PulseTracker(self.dut, self.build, self.loop)
        self.loop.tracker = self.pulse
        self.rng = np.random.default_rng(self.seed)
        self.feedline.noise_rms = 1.0
        self.feedline.gain = 0.5 * np.exp(0.4j)

    def check_tracker(self):
        pulse = self.pulse
        board = self.scoreboard
        if pulse.mismatches:
            cycle, dac_i, dac_q, label = pulse.mismatches[0]
            board.fail(f"DAC stream differs from the pulse model on {len(pulse.mismatches)} beats, first at cycle {cycle} (I {dac_i}, Q {dac_q}, {label})")
        if pulse.feedback_errors:
            cycle, valid, mask, expected, held = pulse.feedback_errors[0]
            board.fail(f"feedback output differs from the model on {len(pulse.feedback_errors)} cycles, first at cycle {cycle}: fb_valid {valid} fb_mask {mask:#06x}, model valid {int(expected is not None)} mask {held:#06x}")
        if pulse.trigger_errors:
            cycle, seen, expected = pulse.trigger_errors[0]
            board.fail(f"trigger_out differs from the model on {len(pulse.trigger_errors)} cycles, first at cycle {cycle}: {seen}, model {expected}")
        if pulse.early_beats:
            board.fail(f"{len(pulse.early_beats)} non-zero DAC beats before the pulse job's first event, first at cycle {pulse.early_beats[0]}")
        for job in pulse.queue:
            board.fail(f"{job.name}: the job never showed its first event ({job.anchor}) at the ports")

    # FEEDLINE AND TONES
    def slots(self):
        return list(self.slots_used if self.slots_used is not None else range(self.build.num_slots))

    def place_resonators(self, slots):
        """One dispersively shifted resonator per slot, and each slot's probe between its two states."""
        first = -RESONATOR_SPACING_HZ * (self.build.num_slots // 2) + 5e6
        self.feedline.resonators = []
        probes = {}
        for index, slot in enumerate(slots):
            centre = first + RESONATOR_SPACING_HZ * slot
            self.feedline.resonators.append(Resonator(centre, loaded_q=8_000, coupling_q=12_000, mismatch=0.1, dispersive_shift=CHI_HZ))
            probes[slot] = hz_to_word(self.build, centre + CHI_HZ / 2)
        return probes

    def state_response(self, slot_index, word, state):
        saved = self.feedline.qubit_states
        states = [0] * len(self.feedline.resonators)
        states[slot_index] = state
        self.feedline.qubit_states = tuple(states)
        value = self.feedline.response_for_word(word)
        self.feedline.qubit_states = saved
        turn = word * self.loop.loop_delay * self.build.lanes / 2**32
        return value * np.exp(-2j * math.pi * turn)

    def state_integrals(self, probes, envelope, weights, amplitude=AMPLITUDE):
        """Expected complex integrals of the two states of each slot's resonator."""
        integrals = {}
        lanes = self.build.lanes
        drop = readout_drop(self.build)
        for index, (slot, word) in enumerate(probes.items()):
            gain = sum(play_amplitude(amplitude, e) * 8 * 32767 / 2**18 * lanes * 32767 / 2**drop * w for e, w in zip(envelope, weights))
            integrals[slot] = (self.state_response(index, word, 0) * gain, self.state_response(index, word, 1) * gain)
        return integrals

    def entries_for(self, probes, envelope, weights, amplitude=AMPLITUDE, delay_turns=None):
        """Tone entries whose angle and threshold split the two states of each slot's resonator."""
        entries = {}
        for slot, (state0, state1) in self.state_integrals(probes, envelope, weights, amplitude).items():
            angle, threshold = discriminator_setting(state0, state1, ROTATE_SCALE)
            entries[slot] = ToneEntry(probes[slot], amplitude, angle, threshold & 0xFFFFFFFF)
        return entries

    async def load_tables(self, envelope_rows, weight_rows):
        """The same column on the test's slots from row 0. Rows and slots not loaded stay unknown to the model."""
        slots = self.build.num_slots
        await load_slot_table(self, MEM_ENVELOPE, [[value] * slots for value in envelope_rows], self.slots())
        await load_slot_table(self, MEM_WEIGHT, [[value] * slots for value in weight_rows], self.slots())

    def random_states(self, count):
        table = self.rng.integers(0, 2, size=(4096, count))
        return lambda index: tuple(int(value) for value in table[index % 4096])

    # JOBS
    async def run_job(self, descriptor, program=None, ringdown=0, anchor="dac", name="job", timeout=200_000):
        _, error = await self.apb.access(True, regs.RINGDOWN, ringdown)
        self.scoreboard.check(not error, f"{name}: RINGDOWN write refused")
        job = self.pulse.expect(PulseJob(descriptor, program or [], ringdown, anchor, name))
        await self.host.push(descriptor)
        job.pushed = self.loop.cycle
        return job

    def check_start(self, job, name):
        """The start cycle found from the first port event cannot precede the push.

        The push-to-start delay is not specified, so it is only reported. A lead shorter than
        RINGDOWN would put the start found this way before the push.
        """
        delay = job.start - job.pushed
        self.logger.info(f"{name}: start cycle {delay} cycles after the PUSH write returned")
        self.scoreboard.check(delay >= -2, f"{name}: start cycle {job.start} found from the first port event lies before the push in {job.pushed}")

    async def wait_pulse_idle(self, timeout_cycles, poll=100):
        waited = 0
        while True:
            status = await self.host.status()
            if (status & 0x1F) == 0 and not status & regs.STATUS_PULSE_ACTIVE:
                return waited
            if waited >= timeout_cycles:
                raise TimeoutError(f"pulse side still busy after {waited} cycles (STATUS {status:#x})")
            await ClockCycles(self.dut.clk, poll)
            waited += poll

    def check_shot_records(self, job, records, name):
        """Shot records of a job against the model, in order. Returns the model's records."""
        board = self.scoreboard
        shots = [record for record in records if record.kind == TYPE_SHOT]
        expected = [job.results[id(command)][2] for command in job.sequencer.acquisitions_ended() if command.record and id(command) in job.results]
        board.check(len(shots) == len(expected), f"{name}: {len(shots)} shot records, model {len(expected)}")
        for seen, model in zip(shots, expected):
            got = ShotRecord.from_record(seen)
            same = (got.tag, got.index, got.mask, got.slots, got.values, got.dropped) == (model.tag, model.index, model.mask, model.slots, model.values, 0)
            board.check(same and seen.header.length == 2 + len(model.values), f"{name}: shot {model.index} record {got}, model {model}")
        return expected

    def check_end(self, records, tag, status, acquisitions, name, causes=None):
        board = self.scoreboard
        kinds = [record.kind for record in records]
        if not board.check(len(records) >= 2 and kinds[-2:] == [TYPE_ERROR, TYPE_DONE], f"{name}: job does not end with error and done records ({kinds[-4:]})"):
            return None
        error = records[-2]
        done = records[-1].done()
        board.check(records[-1].header.tag == tag and error.header.tag == tag, f"{name}: end record tags {error.header.tag} {records[-1].header.tag}, expected {tag}")
        board.check(done["status"] == status, f"{name}: done status {done['status']}, expected {status}")
        board.check(done["points"] == min(acquisitions, 0xFFFF) and done["candidates"] == 0, f"{name}: done counts {done['points']} acquisitions and {done['candidates']} candidates, model {acquisitions} and 0")
        board.check(error.body[0] == 0 and error.body[1] == 0, f"{name}: error record words 1 and 2 {error.body[0]:#x} {error.body[1]:#x}, expected zero")
        if causes is not None:
            board.check((error.body[2] >> 34) == causes, f"{name}: error causes {error.body[2] >> 34:#x}, expected {causes:#x}")
        return done


def readout_descriptor(build, tag, slots, length=48, shots=8, period=120, **fields):
    mask = sum(1 << slot for slot in slots)
    return PulseDescriptor(
        job_type=JOB_READOUT,
        tag=tag,
        slot_mask=mask,
        play_length=length,
        acq_length=length,
        period=period,
        shots=shots,
        acq_delay=MATCHED_DELAY,
        **fields,
    )


def sequence_descriptor(tag, slots, start=0, **fields):
    return PulseDescriptor(job_type=JOB_SEQUENCE, tag=tag, slot_mask=sum(1 << slot for slot in slots), program_start=start, **fields)
