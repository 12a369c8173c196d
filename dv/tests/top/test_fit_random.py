import random

import numpy as np
import pytest
from pyuvm import test

from env.env import LurioTest
from env.fit_random import AMPLITUDE, AMPLITUDE_LOW, RESTAGE_HZ, check_report_order, check_trace_before_done, draw_job, estimated_cycles, home_hz, hz_to_word, queue_behind, run_random_job, summary, word_to_hz
from env.job_end import WriteWatch, check_no_late_writes, check_ring_order
from env.research import read_active, stage_entries
from env.scenario import set_sweep_amplitude
from model import registers as regs
from model.descriptor import JOB_TRACK, Descriptor
from tests.top.top_runner import run_top

# Seeds of make test, then the further seeds that make regress runs
SEEDS = (3, 8)
REGRESS_SEEDS = (14, 21, 29, 37, 43)

CYCLE_BUDGET = 32_000  # estimated job cycles of one item
FIRST_TAG = 0x40
MAX_JOBS = 12
QUEUED = 0.25  # share of jobs with a fit job queued behind them


class RandomFitJobs(LurioTest):
    """Random track jobs with and without the fit bit, unlocks, host aborts and mid-job register writes."""

    async def body(self):
        board = self.scoreboard
        build = self.build
        rng = random.Random(1009 * self.seed + build.num_slots)

        # RINGS, BUS AND FEEDLINE
        self.memory.set_backpressure(rng.uniform(0.0, 0.5))
        await self.host.setup_rings(trace_size=rng.choice((0x400, 0x1000, 0x8000)), report_size=rng.choice((0x100, 0x400, 0x2000)))
        self.feedline.gain = rng.uniform(0.3, 0.7) * np.exp(1j * rng.uniform(-3, 3))
        self.feedline.cable_delay = rng.uniform(0, 40e-9)
        self.watch = watch = WriteWatch(self.dut, self.loop)

        # TONE TABLE
        every = Descriptor(job_type=JOB_TRACK, slot_mask=(1 << build.num_slots) - 1)
        await set_sweep_amplitude(self, every, AMPLITUDE)
        jitter = rng.uniform(-1e6, 1e6)
        homes = {slot: hz_to_word(build, home_hz(build, slot, jitter)) for slot in range(build.num_slots)}
        amplitudes = {slot: rng.randint(AMPLITUDE_LOW, AMPLITUDE) for slot in range(build.num_slots)}
        entries = {slot: (homes[slot], amplitudes[slot], rng.getrandbits(16), rng.randint(-4000, 4000)) for slot in range(build.num_slots)}
        await stage_entries(self, entries)

        # JOBS
        jobs = []
        used = 0
        while True:
            previous = jobs[-1] if jobs else None
            aborted = previous is not None and previous.status != 0
            if used >= CYCLE_BUDGET and previous is not None and previous.descriptor.fit and not aborted:
                break
            if not board.check(len(jobs) < MAX_JOBS, f"{MAX_JOBS} jobs without a normal fit job to close the item"):
                break
            active = await read_active(self)
            moved = {slot: entry for slot, entry in active.items() if abs(word_to_hz(build, entry[0] - homes[slot])) > RESTAGE_HZ}
            if moved:
                await stage_entries(self, {slot: (homes[slot],) + entry[1:] for slot, entry in moved.items()})
                active = await read_active(self)
            closing = used >= CYCLE_BUDGET
            job = draw_job(rng, self, FIRST_TAG + len(jobs), active, last=closing, fit=True if closing or aborted else None)
            queued = None
            if not closing and job.descriptor.points >= 32 and rng.random() < QUEUED:
                queued = queue_behind(rng, self, job, FIRST_TAG + len(jobs) + 1)
                used += estimated_cycles(queued, build)
            used += estimated_cycles(job, build)
            jobs += await run_random_job(self, rng, job, queued)

        # RINGS OVER THE ITEM
        tags = [job.descriptor.tag for job in jobs]
        report = self.host.rings[regs.RING_REPORT].records
        trace = self.host.rings[regs.RING_TRACE].records
        ended = [job.descriptor.tag for job in jobs if job.done_record]
        check_report_order(board, report, jobs, "report ring")
        check_ring_order(board, trace, tags, "trace ring", without_end=tags)
        done_at = check_no_late_writes(board, watch, regs.RING_REPORT, ended, "report ring")
        board.check(sorted(done_at) == sorted(ended), f"done record writes seen for tags {[hex(t) for t in sorted(done_at)]}, jobs with a done record {[hex(t) for t in ended]}")
        check_trace_before_done(board, watch, done_at, "trace ring")
        self.logger.info(f"{len(jobs)} jobs, estimated {used} cycles: {summary(jobs)}")


@test(timeout_time=10, timeout_unit="ms")
class RandomFit(RandomFitJobs):
    pass


@pytest.mark.parametrize("seed", SEEDS + REGRESS_SEEDS)
@pytest.mark.parametrize("small", [0, 1])
def test_fit_random(small, seed):
    run_top("test_fit_random", small, seed=seed, testcase="RandomFit")
