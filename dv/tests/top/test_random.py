import random

import numpy as np
import pytest
from pyuvm import test

from env.env import LurioTest
from env.scenario import run_search
from env.sweep_check import check_job_end
from model import registers as regs
from model.feedline import random_resonators
from model.records import STATUS_DESCRIPTOR
from tests.top.search_common import START_HZ, STEP_HZ, comb, prepare, single_tone
from tests.top.top_runner import run_top

SEEDS = (11, 23)


class RandomJobs(LurioTest):
    """Random single-tone and comb searches, some refused, under AXI backpressure."""

    jobs = 3
    seed_offset = 0

    async def body(self):
        board = self.scoreboard
        rng = random.Random(self.seed + self.seed_offset)
        generator = np.random.default_rng(self.seed + self.seed_offset)
        build = self.build
        self.memory.set_backpressure(rng.uniform(0.2, 0.6))
        await self.host.setup_rings(trace_size=rng.choice((0x800, 0x1000, 0x4000)))
        for index in range(self.jobs):
            self.feedline.gain = rng.uniform(0.2, 0.8) * np.exp(1j * rng.uniform(-3, 3))
            self.feedline.cable_delay = rng.uniform(0, 40e-9)
            self.feedline.noise_rms = rng.uniform(0.5, 3)
            tag = 0x20 + index
            kind = rng.random()
            if kind < 0.2:
                descriptor = single_tone(build, tag, points=rng.choice((64, 100)), dwell=build.lanes * 3)
                descriptor.comb = True  # off the null grid, so refused
                await prepare(self, descriptor)
                await self.host.push(descriptor)
                await self.host.wait_sweep_idle(20_000)
                records = await self.host.collect(regs.RING_REPORT)
                check_job_end(board, records, tag, STATUS_DESCRIPTOR, 0, f"refused comb {index}", descriptor)
                continue
            if kind < 0.5 and build.num_slots >= 2:
                slots = rng.choice((2, 3, 4))
                descriptor = comb(build, tag, slots, points=64, dwell=16)
                span_low = descriptor.start / 2**32 * build.sample_rate
                span_high = span_low + slots * descriptor.points * descriptor.step / 2**32 * build.sample_rate
            else:
                points = rng.choice((128, 192, 256))
                descriptor = single_tone(build, tag, points=points, dwell=rng.choice((16, 32)), repeats_log2=rng.choice((0, 1)), slot=rng.randrange(build.num_slots))
                span_low = START_HZ
                span_high = START_HZ + points * STEP_HZ
            self.feedline.resonators = random_resonators(generator, rng.randrange(1, 4), span_low, span_high, 30 * STEP_HZ)
            config = await prepare(self, descriptor, amplitude=rng.randrange(4000, 16000) // len(descriptor.slots(build)))
            await run_search(self, descriptor, config, f"random job {index}")
            # configuration writes while idle must not leak into a finished job's records
            await self.apb.write(regs.DELAY, rng.getrandbits(24))


@test(timeout_time=100, timeout_unit="ms")
class RandomSeedA(RandomJobs):
    pass


@test(timeout_time=100, timeout_unit="ms")
class RandomSeedB(RandomJobs):
    seed_offset = 1000


@pytest.mark.parametrize("case", ["RandomSeedA", "RandomSeedB"])
@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("small", [0, 1])
def test_random(small, seed, case):
    run_top("test_random", small, seed=seed, testcase=case)
