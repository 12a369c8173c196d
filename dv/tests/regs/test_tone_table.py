import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from common.runner import ROOT, run, simulator

FIELDS = 4
CYCLES = 4000


def pack(entry):
    freq, amp, angle, threshold = entry
    return (freq << 64) | (amp << 48) | (angle << 32) | (threshold & 0xFFFFFFFF)


def field_of(word, slot):
    return (word >> (96 * slot)) & ((1 << 96) - 1)


class TableModel:
    """Staging, pending and active copies as the register map gives them."""

    def __init__(self, slots):
        self.slots = slots
        self.stage = [[0, 0, 0, 0] for _ in range(slots)]
        self.pending = [(0, 0, 0, 0)] * slots
        self.flag = [0] * slots
        self.active = [(0, 0, 0, 0)] * slots

    def clock(self, inputs):
        host, mask, sweep, sweep_slot, sweep_entry, busy, write = inputs
        for slot in range(self.slots):
            if self.flag[slot] and not (busy >> slot) & 1:
                self.active[slot] = self.pending[slot]
                self.flag[slot] = 0
            if host and (mask >> slot) & 1:
                self.pending[slot] = tuple(self.stage[slot])
                self.flag[slot] = 1
            elif sweep and sweep_slot == slot:
                self.pending[slot] = sweep_entry
                self.flag[slot] = 1
        if write is not None:
            slot, index, value = write
            widths = (32, 16, 16, 32)
            self.stage[slot][index] = value & ((1 << widths[index]) - 1)


async def drive(dut, inputs):
    host, mask, sweep, sweep_slot, sweep_entry, busy, write = inputs
    dut.host_commit.value = host
    dut.host_commit_mask.value = mask
    dut.sweep_commit.value = sweep
    dut.sweep_commit_slot.value = sweep_slot
    dut.sweep_commit_entry.value = pack(sweep_entry)
    dut.busy.value = busy
    dut.stage_write.value = int(write is not None)
    if write is not None:
        dut.stage_slot.value = write[0]
        dut.stage_field.value = write[1]
        dut.stage_wdata.value = write[2]


def check(dut, model, what):
    active = int(dut.active.value)
    pending = int(dut.pending.value)
    for slot in range(model.slots):
        assert field_of(active, slot) == pack(model.active[slot]), f"{what}: slot {slot} active entry"
        assert (pending >> slot) & 1 == model.flag[slot], f"{what}: slot {slot} pending flag"


def random_entry():
    return (random.getrandbits(32), random.getrandbits(16), random.getrandbits(16), random.getrandbits(32))


async def step(dut, model, inputs, what):
    await FallingEdge(dut.clk)
    await drive(dut, inputs)
    model.clock(inputs)
    await RisingEdge(dut.clk)
    await ReadOnly()
    check(dut, model, what)


@cocotb.test()
async def host_wins_same_cycle_commit(dut):
    slots = int(dut.NUM_SLOTS.value)
    model = TableModel(slots)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await drive(dut, (0, 0, 0, 0, (0, 0, 0, 0), 0, None))
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # Stage a known entry on every slot
    for slot in range(slots):
        for index, value in enumerate(random_entry()):
            await step(dut, model, (0, 0, 0, 0, (0, 0, 0, 0), 0, (slot, index, value)), "staging")

    # Same cycle on one slot, idle and then busy: the host's entry is kept
    for slot in range(slots):
        for busy in (0, 1 << slot):
            sweep_entry = random_entry()
            await step(dut, model, (1, 1 << slot, 1, slot, sweep_entry, busy, None), f"same-cycle commit on slot {slot}")
            assert model.pending[slot] == tuple(model.stage[slot])
            for _ in range(3):
                await step(dut, model, (0, 0, 0, 0, (0, 0, 0, 0), busy, None), f"slot {slot} held busy")
            for _ in range(2):
                await step(dut, model, (0, 0, 0, 0, (0, 0, 0, 0), 0, None), f"slot {slot} released")
            assert model.active[slot] == tuple(model.stage[slot]), "the model lost the host's entry"

    # Same cycle on different slots: both land
    for slot in range(slots):
        other = (slot + 1) % slots
        sweep_entry = random_entry()
        await step(dut, model, (1, 1 << slot, 1, other, sweep_entry, 0, None), f"host on {slot}, sweep on {other}")
        await step(dut, model, (0, 0, 0, 0, (0, 0, 0, 0), 0, None), "both land")
        assert model.active[other] == sweep_entry

    # Random traffic with many meetings of host and sweep-side commits
    for cycle in range(CYCLES):
        host = int(random.random() < 0.3)
        mask = random.getrandbits(slots) if random.random() < 0.5 else 1 << random.randrange(slots)
        sweep = int(random.random() < 0.5)
        sweep_slot = random.randrange(slots)
        if host and random.random() < 0.5:
            mask |= 1 << sweep_slot
        busy = random.getrandbits(slots) & random.getrandbits(slots)
        write = (random.randrange(slots), random.randrange(FIELDS), random.getrandbits(32)) if random.random() < 0.3 else None
        await step(dut, model, (host, mask, sweep, sweep_slot, random_entry(), busy, write), f"random cycle {cycle}")


SOURCES = ["rtl/pkg/lr_pkg.sv", "rtl/if/lr_tone_table_if.sv", "rtl/if/lr_pulse_state_if.sv",
           "rtl/regs/lr_tone_table.sv", "rtl/checkers/lr_tone_table_checker.sv", "dv/tests/regs/tb_lr_tone_table.sv"]


@pytest.mark.parametrize("num_slots", [16, 8])
def test_tone_table(num_slots):
    run(
        toplevel="tb_lr_tone_table",
        sources=SOURCES,
        test_module="test_tone_table",
        testcase="host_wins_same_cycle_commit",
        parameters={"NUM_SLOTS": num_slots},
        build_dir=ROOT / "build" / "regs" / f"tone_table_{num_slots}_{simulator()}",
    )
