import cocotb
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env.apb import raw_access
from env.env import LurioTest
from env.plan import SearchPlan
from env.scenario import drain_until_idle, set_sweep_amplitude
from env.sweep_check import D_TONE, check_job_end
from model import registers as regs
from model.descriptor import Descriptor
from model.records import CAUSE_DESCRIPTOR, STATUS_DESCRIPTOR, TYPE_DONE, TYPE_ERROR, TYPE_SEGMENT, TYPE_TRACE
from model.sweep import VERDICT_RELEASE, VERDICT_RELEASED_CLIPPED
from tests.top.search_common import comb, hz_to_word, prepare, quiet_feedline
from tests.top.top_runner import run_top

FLAG_DAC_CLIP = 1 << 6
FLAG_RETRIED = 1 << 2
MAX_CLIP_RETRIES = 3


# DAC CLIP IN THE SETTLE CYCLES
def clip_windows(loop, event, descriptor, build):
    """DAC clip seen before a step's flag window and in its two parts, in DAC port cycles.

    The step's first D_TONE settle cycles still show whatever played before on the
    DAC port, and the flag window starts when the step's own tones arrive.
    """
    first = event.cycle - D_TONE
    integrate = first + descriptor.settle_cycles(build)
    stop = integrate + descriptor.repeats * descriptor.dwell_cycles(build)
    clip = loop.stream(first, stop)[5]
    over = loop.stream(first, stop)[2]
    earlier = bool(clip[:D_TONE].any())
    settle = bool(clip[D_TONE : integrate - first].any())
    dwell = bool(clip[integrate - first :].any())
    return earlier, settle, dwell, bool(over[integrate - first :].any())


def measured_steps(events, descriptor, build):
    """Step events that lasted to the end of their integration."""
    kept = []
    for index, event in enumerate(events):
        if not isinstance(event.label, tuple):
            continue
        stop = event.cycle - D_TONE + descriptor.step_cycles(build)
        later = events[index + 1].cycle if index + 1 < len(events) else None
        if later is not None and later < stop:
            continue
        kept.append(event)
    return kept


@test(timeout_time=60, timeout_unit="ms")
class DacClipInSettle(LurioTest):
    """Two comb tones whose sum only just passes full scale, with a settle far longer than the dwell.

    The sum saturates on a small share of beats, so most clipped steps clip only in
    their settle cycles, and every one of them must still flag dac_clip and send the
    segment back at a lower level.
    """

    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        await self.host.setup_rings()
        descriptor = comb(build, 31, 2, points=64, dwell=16)
        descriptor.settle = 100
        descriptor.start = hz_to_word(build, 1e6)
        # Two slots in phase reach 32,775, just above full scale. Both tones start in
        # phase and differ by exactly 2^32 / dwell, so they meet in phase once per dwell
        # and only a small share of those beats saturates.
        amplitude = 16_388
        await prepare(self, descriptor, amplitude=amplitude)
        self.loop.tracker.plan = SearchPlan(descriptor, build, amplitude)
        first_event = len(self.loop.tracker.events)
        await self.host.push(descriptor)
        limit = descriptor.points * descriptor.step_cycles(build) * 8 + 40_000
        trace, report = await drain_until_idle(self, limit)
        check_job_end(board, report, descriptor.tag, 0, descriptor.points * 2, "clip in settle", descriptor)

        # attempts of each segment as the DAC port played them
        attempts = {}
        for event in measured_steps(self.loop.tracker.events[first_event:], descriptor, build):
            step, attenuation = event.label
            segment = attempts.setdefault(step // 16, [])
            if step % 16 == 0 or not segment:
                segment.append({"attenuation": attenuation, "steps": {}})
            segment[-1]["steps"][step] = clip_windows(self.loop, event, descriptor, build)
        board.check(sorted(attempts) == list(range(descriptor.points // 16)), f"segments seen on the DAC port {sorted(attempts)}")

        # expected retries from the clip over the flag window
        settle_only = 0
        earlier_only = 0
        dwell_clipped = 0
        total = 0
        records = {record.header.info: record.segment() for record in report if record.kind == TYPE_SEGMENT}
        released = {}
        for index, tries in sorted(attempts.items()):
            retries = 0
            for number, attempt in enumerate(tries):
                steps = attempt["steps"]
                board.check(attempt["attenuation"] == number, f"segment {index} attempt {number} played at attenuation {attempt['attenuation']}")
                board.check(len(steps) == 16, f"segment {index} attempt {number} measured {len(steps)} steps")
                clipped = any(settle or dwell or over for _, settle, dwell, over in steps.values())
                in_dwell = any(dwell or over for _, _, dwell, over in steps.values())
                total += 1
                dwell_clipped += int(in_dwell)
                if clipped and not in_dwell:
                    settle_only += 1
                    if not any(settle for _, settle, _, _ in steps.values()):
                        earlier_only += 1
                last = number == len(tries) - 1
                if clipped and number < MAX_CLIP_RETRIES:
                    board.check(not last, f"segment {index} attempt {number} clipped (settle only: {not in_dwell}) and was not retried")
                    retries += 1
                else:
                    board.check(last, f"segment {index} attempt {number} did not clip and was measured again")
                if last:
                    released[index] = (len(tries) > 1, steps, clipped)
            word = records.get(index)
            verdict = VERDICT_RELEASED_CLIPPED if released[index][2] else VERDICT_RELEASE
            board.check(
                word is not None and word["clip_retries"] == retries and word["attenuation"] == len(tries) - 1 and word["verdict"] == verdict,
                f"segment {index} record {word}, expected {retries} clip retries at attenuation {len(tries) - 1}, verdict {verdict}",
            )
        self.logger.info(f"clip in settle: {total} attempts, {dwell_clipped} clipped in the dwell, {settle_only} clipped only in settle, {earlier_only} of them only before the new tones reached the DAC")
        board.check(settle_only > 0, "no attempt clipped in its settle cycles only, so the case was not reached")

        # released points carry dac_clip exactly when their flag window clipped
        for record in trace:
            if record.kind != TYPE_TRACE:
                continue
            step = record.header.info
            retried, steps, _ = released.get(step // 16, (False, {}, False))
            window = steps.get(step)
            if window is None:
                continue
            expected = any(window[1:3])
            for position, point in enumerate(record.points()):
                board.check(bool(point.flags & FLAG_DAC_CLIP) == expected, f"step {step} position {position} dac_clip {bool(point.flags & FLAG_DAC_CLIP)}, flag window clipped {expected}")
                board.check(bool(point.flags & FLAG_RETRIED) == retried, f"step {step} position {position} retried {bool(point.flags & FLAG_RETRIED)}, segment measured {'more than once' if retried else 'once'}")


# TONE STAGING
ENTRY_FIELDS = (0x0, 0x4, 0x8, 0xC)
FIELD_MASKS = (0xFFFFFFFF, 0xFFFF, 0xFFFF, 0xFFFFFFFF)


def entry_values(seed):
    return [(seed * 0x9E3779B1 + 0x1234567 * (index + 1)) & mask for index, mask in enumerate(FIELD_MASKS)]


@test(timeout_time=5, timeout_unit="ms")
class ToneStagingAtomic(LurioTest):
    """No job runs, so no slot is busy and a commit reaches the active entry at once."""

    slot = 2

    async def read_entry(self, table):
        return [await self.apb.read(table + 0x10 * self.slot + offset) for offset in ENTRY_FIELDS]

    async def body(self):
        board = self.scoreboard
        dut = self.dut
        stage = regs.TONE_STAGE + 0x10 * self.slot
        bit = 1 << self.slot
        self.outcomes = {}
        self.pending = {}

        # field by field, nothing becomes active
        active = await self.read_entry(regs.TONE_ACTIVE)
        board.check(active == [0, 0, 0, 0], f"active entry {active} after reset")
        first = entry_values(1)
        for offset, value in zip(ENTRY_FIELDS, first):
            await self.apb.write(stage + offset, value)
            seen = await self.read_entry(regs.TONE_ACTIVE)
            board.check(seen == active, f"active entry {seen} after a staging write to +{offset:#x}, expected {active}")
            pending = await self.apb.read(regs.TONE_PENDING)
            board.check(pending == 0, f"TONE_PENDING {pending:#x} before any commit")
        staged = await self.read_entry(regs.TONE_STAGE)
        board.check(staged == first, f"staging entry {staged}, written {first}")

        # commit with the slot idle
        await self.apb.write(regs.TONE_COMMIT, bit)
        await ClockCycles(dut.clk, 4)
        seen = await self.read_entry(regs.TONE_ACTIVE)
        board.check(seen == first, f"active entry {seen} after the commit, staged {first}")
        pending = await self.apb.read(regs.TONE_PENDING)
        board.check(pending == 0, f"TONE_PENDING {pending:#x} with the slot idle")

        # the switch in cycle terms: the pending bit and all four fields move together
        previous = first
        for round_number, delay in enumerate((0, 1, 2, 3)):
            for field, offset in enumerate(ENTRY_FIELDS + (None,)):
                values = entry_values(10 + 5 * round_number + field)
                await self.stage_entry(stage, values)
                await self.apb.quiet()
                await raw_access(dut, True, regs.TONE_COMMIT, bit)
                if delay:
                    await ClockCycles(dut.clk, delay)
                if offset is None:
                    data, error, _ = await raw_access(dut, False, regs.TONE_PENDING)
                    board.check(not error, "pslverr on TONE_PENDING")
                    board.check(data & ~bit == 0, f"TONE_PENDING {data:#x} shows other slots")
                    if delay >= 1:
                        board.check(data == 0, f"TONE_PENDING {data:#x} read with setup {delay + 1} cycles after the commit")
                    self.logger.info(f"TONE_PENDING {data:#x} read with setup {delay + 1} cycles after the commit")
                    self.pending[delay] = bool(data & bit)
                else:
                    data, error, _ = await raw_access(dut, False, regs.TONE_ACTIVE + 0x10 * self.slot + offset)
                    board.check(not error, f"pslverr on the active entry +{offset:#x}")
                    state = "new" if data == values[field] else "old" if data == previous[field] else "other"
                    self.outcomes.setdefault(delay, []).append(state)
                    board.check(state != "other", f"active +{offset:#x} read {data:#x}, neither old {previous[field]:#x} nor new {values[field]:#x}")
                await ClockCycles(dut.clk, 4)
                seen = await self.read_entry(regs.TONE_ACTIVE)
                board.check(seen == values, f"active entry {seen} settled after the commit, staged {values}")
                previous = values
        for delay, states in sorted(self.outcomes.items()):
            board.check(len(set(states)) == 1, f"fields read {delay + 1} cycles after the commit disagree: {states}")
            # the pending bit clears in the cycle the entry turns active
            board.check(self.pending.get(delay) == (states[0] == "old"), f"TONE_PENDING bit {self.pending.get(delay)} while the fields read {states[0]}, {delay + 1} cycles after the commit")
            if delay >= 1:
                board.check(states[0] == "new", f"fields read with setup {delay + 1} cycles after the commit are {states[0]}, the entry is active two cycles after the write")
        self.logger.info(f"active entry after the commit, by read delay: {self.outcomes}")

        # a partial staging write after the commit changes nothing active
        committed = await self.read_entry(regs.TONE_ACTIVE)
        await self.apb.write(stage, 0x5A5A5A5A)
        await self.apb.write(stage + 0x4, 0x0101)
        await ClockCycles(dut.clk, 8)
        seen = await self.read_entry(regs.TONE_ACTIVE)
        board.check(seen == committed, f"active entry {seen} after a partial staging write, committed {committed}")
        pending = await self.apb.read(regs.TONE_PENDING)
        board.check(pending == 0, f"TONE_PENDING {pending:#x} after a staging write without a commit")

        # commit bits of slots that are not built are ignored
        if self.build.num_slots < 16:
            await self.apb.write(regs.TONE_COMMIT, 0xFFFF & ~self.build.mask_bits)
            await ClockCycles(dut.clk, 4)
            seen = await self.read_entry(regs.TONE_ACTIVE)
            board.check(seen == committed, f"active entry {seen} after a commit of unbuilt slots only")
            pending = await self.apb.read(regs.TONE_PENDING)
            board.check(pending == 0, f"TONE_PENDING {pending:#x} after a commit of unbuilt slots only")

    async def stage_entry(self, stage, values):
        for offset, value in zip(ENTRY_FIELDS, values):
            await self.apb.write(stage + offset, value)



# COMB DESCRIPTORS REFUSED
def refused_combs(build):
    spacing = comb(build, 41, 2, points=64, dwell=16)
    spacing.step += 1
    few = comb(build, 42, 2, points=32, dwell=16)
    few.step = (1 << 28) // 32
    odd_dwell = comb(build, 43, 2, points=64, dwell=16)
    odd_dwell.dwell = 24  # a multiple of LANES in both builds
    return [("comb spacing", spacing), ("comb points", few), ("comb dwell", odd_dwell)]


async def watch_dac(dut, seen):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.dac_valid.value) and (int(dut.dac_i.value) or int(dut.dac_q.value)):
            seen.append(1)


@test(timeout_time=10, timeout_unit="ms")
class CombDescriptorRefused(LurioTest):
    async def body(self):
        board = self.scoreboard
        build = self.build
        quiet_feedline(self)
        await self.host.setup_rings()
        await self.apb.write(regs.IRQ_ENABLE, regs.IRQ_SWEEP_ABNORMAL)
        for reason, descriptor in refused_combs(build):
            board.check(descriptor.error(build) == reason, f"{reason}: model refuses the descriptor for {descriptor.error(build)}")
            await set_sweep_amplitude(self, descriptor, 8000)
            dac = []
            watcher = cocotb.start_soon(watch_dac(self.dut, dac))
            await self.host.push(descriptor)
            try:
                waited = await self.host.wait_sweep_idle(4000, poll=16)
            except TimeoutError as problem:
                board.fail(f"{reason}: job did not end at once: {problem}")
                watcher.cancel()
                continue
            await ClockCycles(self.dut.clk, 50)
            watcher.cancel()
            self.logger.info(f"{reason}: sweep side idle {waited} cycles after the push")
            traces = await self.host.collect(regs.RING_TRACE)
            records = await self.host.collect(regs.RING_REPORT)
            board.check(not traces, f"{reason}: {len(traces)} trace records")
            board.check([record.kind for record in records] == [TYPE_ERROR, TYPE_DONE], f"{reason}: report records {[record.kind for record in records]}, expected error and done only")
            done = check_job_end(board, records, descriptor.tag, STATUS_DESCRIPTOR, 0, reason, descriptor)
            if done is not None and len(records) >= 2:
                error = records[-2].error()
                board.check(error["causes"] == CAUSE_DESCRIPTOR, f"{reason}: error record causes {error['causes']:#x}, expected only the descriptor bit (37)")
                counters = [error[name] for name in ("adc_over", "dac_clip", "gap", "unlock", "clamp", "retries", "flagged_segments", "dropped")]
                board.check(not any(counters), f"{reason}: error record counters {counters}")
                board.check(done["candidates"] == 0, f"{reason}: done record reports {done['candidates']} candidates")
            board.check(not dac, f"{reason}: the DAC port played {len(dac)} non-zero beats")
            run = await self.apb.read(regs.SWEEP_RUN)
            board.check((run & 0x1FF) == 0 and ((run >> 16) & 0xFF) == descriptor.tag and ((run >> 24) & 0xF) == STATUS_DESCRIPTOR, f"{reason}: SWEEP_RUN {run:#x}")
            abort = await self.apb.read(regs.SWEEP_ABORT)
            board.check(
                (abort & 0xF) == STATUS_DESCRIPTOR and ((abort >> 4) & 3) == 0 and ((abort >> 8) & 0xFF) == descriptor.tag and (abort >> 16) & 1,
                f"{reason}: SWEEP_ABORT {abort:#x}",
            )
            irq_status = await self.apb.read(regs.IRQ_STATUS)
            # the descriptor asks for the done interrupt, which is set at every end
            board.check(irq_status == regs.IRQ_SWEEP_ABNORMAL | regs.IRQ_SWEEP_DONE, f"{reason}: IRQ_STATUS {irq_status:#x}, expected abnormal end and done")
            board.check(int(self.dut.irq.value) == 1, f"{reason}: irq low with the abnormal end enabled")
            await self.apb.write(regs.IRQ_STATUS, 0x1F)
            irq_status = await self.apb.read(regs.IRQ_STATUS)
            await ClockCycles(self.dut.clk, 2)
            board.check(irq_status == 0 and int(self.dut.irq.value) == 0, f"{reason}: IRQ_STATUS {irq_status:#x} and irq {int(self.dut.irq.value)} after the clear")


@pytest.mark.parametrize("case", ["DacClipInSettle", "ToneStagingAtomic", "CombDescriptorRefused"])
@pytest.mark.parametrize("small", [0, 1])
def test_review(small, case):
    run_top("test_review", small, testcase=case)
