import numpy as np

from env.scenario import default_config, run_search, set_sweep_amplitude, write_config
from model.descriptor import Descriptor
from model.feedline import Resonator

AMPLITUDE = 16000
REFERENCE_BASE = 0x40000
START_HZ = 12e6
STEP_HZ = 75e3


def hz_to_word(build, hz):
    return int(round(hz / build.sample_rate * 2**32)) & 0xFFFFFFFF


def single_tone(build, tag, points=128, slot=0, start_hz=START_HZ, step_hz=STEP_HZ, dwell=16, **fields):
    fields.setdefault("trace", True)
    return Descriptor(
        tag=tag,
        slot_mask=1 << slot,
        points=points,
        start=hz_to_word(build, start_hz),
        step=hz_to_word(build, step_hz),
        settle=24,
        dwell=dwell,
        done_irq=True,
        **fields,
    )


def comb(build, tag, slots, points=64, dwell=16, **fields):
    """A comb on the integrate-and-dump null grid: P * step is a multiple of 2^32 / dwell."""
    grid = (1 << 32) // dwell
    step = grid // points
    return Descriptor(
        tag=tag,
        comb=True,
        slot_mask=(1 << slots) - 1,
        points=points,
        start=hz_to_word(build, 4e6),
        step=step,
        settle=24,
        dwell=dwell,
        trace=True,
        done_irq=True,
        **fields,
    )


def resonator_at(step_position, loaded_q=10_000, depth_ratio=0.6, mismatch=0.1, start_hz=START_HZ, step_hz=STEP_HZ):
    return Resonator(frequency=start_hz + step_position * step_hz, loaded_q=loaded_q, coupling_q=loaded_q / depth_ratio, mismatch=mismatch)


def quiet_feedline(test, noise=1.0):
    test.feedline.gain = 0.5 * np.exp(0.3j)
    test.feedline.cable_delay = 20e-9
    test.feedline.noise_rms = noise


async def prepare(test, descriptor, amplitude=AMPLITUDE, divide=False):
    await set_sweep_amplitude(test, descriptor, amplitude)
    config = default_config(test, descriptor, amplitude, divide=divide)
    await write_config(test, config)
    return config


async def through_reference(test, descriptor, amplitude=AMPLITUDE):
    """Measure the feedline without resonators and load the model's points as the reference."""
    through = Descriptor(**{**descriptor.__dict__, "divide": False, "trace_normalized": False, "tag": 0x7F})
    config = await prepare(test, through, amplitude)
    saved = test.feedline.resonators
    test.feedline.resonators = []
    result = await run_search(test, through, config, "through")
    test.feedline.resonators = saved
    references = {}
    for step, row in result.rows.items():
        for position, point in enumerate(row):
            test.memory.write_word(REFERENCE_BASE + 8 * (step * len(row) + position), point.word() & ~0xFF)
            references[(step, position)] = point.value
    return references
