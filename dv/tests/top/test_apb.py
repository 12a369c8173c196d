import random

import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from pyuvm import test

from env import coverage
from env.apb import raw_access
from env.env import LurioTest
from model import registers as regs
from model.descriptor import Descriptor
from tests.top.top_runner import run_top


@test(timeout_time=2, timeout_unit="ms")
class IdentificationAndResetValues(LurioTest):
    async def body(self):
        board = self.scoreboard
        build = self.build
        board.check(await self.apb.read(regs.ID) == regs.ID_VALUE, "ID")
        value = await self.apb.read(regs.BUILD)
        board.check(value == regs.build_value(build), f"BUILD reads {value:#x}, expected {regs.build_value(build):#x}")
        for reg in regs.register_map(build):
            expected = reg.reset if reg.access in ("RO", "RW") else 0
            value = await self.apb.read(reg.offset)
            board.check(value == expected, f"{reg.name} resets to {value:#x}, expected {expected:#x}")


@test(timeout_time=5, timeout_unit="ms")
class AccessTypes(LurioTest):
    async def body(self):
        board = self.scoreboard
        build = self.build
        patterns = (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A)
        for reg in regs.register_map(build):
            if reg.access == "RW":
                expected = reg.reset
                for pattern in patterns:
                    refused = (pattern & reg.mask) < reg.minimum
                    await self.apb.write(reg.offset, pattern, error=refused)
                    value = await self.apb.read(reg.offset)
                    expected = expected if refused else stored_value(reg, pattern)
                    board.check(value == expected, f"{reg.name} after writing {pattern:#x} reads {value:#x}, expected {expected:#x}")
                if reg.reset >= reg.minimum:
                    await self.apb.write(reg.offset, reg.reset)
            elif reg.access == "RO":
                before = await self.apb.read(reg.offset)
                _, error = await self.apb.access(True, reg.offset, ~before & 0xFFFFFFFF)
                board.check(error, f"write to read-only {reg.name} gave no pslverr")
                after = await self.apb.read(reg.offset)
                board.check(after == before, f"write to read-only {reg.name} changed it from {before:#x} to {after:#x}")
            elif reg.access in ("WO", "W1C") and reg.name != "PUSH":
                value, error = await self.apb.access(False, reg.offset)
                board.check(not error and value == 0, f"read of {reg.name} gave {value:#x}, pslverr {error}")

        # PARTIAL STROBES
        await self.apb.write(regs.DELAY, 0x00123456)
        await self.apb.write(regs.DELAY, 0xFFAABBCC, strobe=0b0010)
        value = await self.apb.read(regs.DELAY)
        board.check(value == 0x0012BB56, f"DELAY after a byte-1 write reads {value:#x}, expected 0x12bb56")
        await self.apb.write(regs.DELAY, 0)
        rng = random.Random(self.seed)
        for offset, name in ((regs.LO_FREQ, "LO_FREQ"), (regs.FIT_RESIDUAL_LIMIT, "FIT_RESIDUAL_LIMIT")):
            for strobe in range(16):
                before = rng.getrandbits(32)
                pattern = rng.getrandbits(32)
                await self.apb.write(offset, before)
                await self.apb.write(offset, pattern, strobe=strobe)
                bytes_kept = sum(0xFF << (8 * lane) for lane in range(4) if not strobe >> lane & 1)
                expected = (before & bytes_kept) | (pattern & ~bytes_kept & 0xFFFFFFFF)
                value = await self.apb.read(offset)
                board.check(value == expected, f"{name} after {pattern:#x} with strobe {strobe:#06b} over {before:#x} reads {value:#x}, expected {expected:#x}")
        await self.apb.write(regs.LO_FREQ, 0)
        await self.apb.write(regs.FIT_RESIDUAL_LIMIT, regs.FIT_RESIDUAL_RESET)

        # SG_TAPS HOLDS 2 TO 7
        for written, expected in ((0, 2), (1, 2), (5, 5), (8, 7), (15, 7)):
            await self.apb.write(regs.SG_TAPS, written)
            value = await self.apb.read(regs.SG_TAPS)
            board.check(value == expected, f"SG_TAPS after writing {written} reads {value}, expected {expected}")
        await self.apb.write(regs.SG_TAPS, 2)

        # W1C WITH NOTHING PENDING
        await self.apb.write(regs.IRQ_STATUS, 0x1F)
        board.check(await self.apb.read(regs.IRQ_STATUS) == 0, "IRQ_STATUS set by a W1C write")
        board.check(int(self.dut.irq.value) == 0, "irq high with nothing pending")


def stored_value(reg, pattern):
    value = pattern & reg.mask
    if reg.name == "SG_TAPS":
        value = min(max(value, 2), 7)
    return value


@test(timeout_time=5, timeout_unit="ms")
class ErrorResponses(LurioTest):
    async def body(self):
        board = self.scoreboard
        build = self.build

        # UNMAPPED ADDRESSES
        for offset in regs.unmapped_offsets(build):
            value, error = await self.apb.access(False, offset)
            board.check(error and value == 0, f"read of unmapped {offset:#x} gave {value:#x}, pslverr {error}")
            _, error = await self.apb.access(True, offset, 0xFFFFFFFF)
            board.check(error, f"write to unmapped {offset:#x} gave no pslverr")

        # SLOTS OUTSIDE THE BUILD
        for slot in range(build.num_slots, 16):
            for table in (regs.TONE_STAGE, regs.TONE_ACTIVE):
                offset = table + 0x10 * slot
                _, error = await self.apb.access(False, offset)
                board.check(error, f"read of slot {slot} at {offset:#x} gave no pslverr")
                _, error = await self.apb.access(True, offset, 1)
                board.check(error, f"write to slot {slot} at {offset:#x} gave no pslverr")

        # FULL QUEUE
        await self.host.setup_rings()
        long_job = Descriptor(tag=1, points=1024, dwell=4096, repeats_log2=4, settle=1000, trace=False)
        await self.host.push(long_job)
        await ClockCycles(self.dut.clk, 4)
        waiting = Descriptor(tag=2, points=16, dwell=16, trace=False)
        for _ in range(regs.QUEUE_DEPTH):
            await self.host.push(waiting)
        status = await self.host.status()
        board.check(status & regs.STATUS_SWEEP_ACTIVE, f"long search is not active (STATUS {status:#x})")
        board.check((status & 0x1F) == regs.QUEUE_DEPTH, f"queue holds {status & 0x1F}, expected 16")
        board.check(status & regs.STATUS_QUEUE_FULL, f"queue-full bit clear (STATUS {status:#x})")
        _, error = await self.apb.access(True, regs.PUSH, 1)
        board.check(error, "push to a full queue gave no pslverr")
        if error:
            coverage.sample_event("queue_full")
        status = await self.host.status()
        board.check((status & 0x1F) == regs.QUEUE_DEPTH, f"refused push changed the queue to {status & 0x1F}")

        # RING BASE AND SIZE WHILE THE SIDE RUNS
        for ring in (regs.RING_TRACE, regs.RING_REPORT):
            for offset in (0, 4):
                address = regs.ring_base(ring) + offset
                before = await self.apb.read(address)
                _, error = await self.apb.access(True, address, before + 0x100)
                board.check(error, f"write to ring {ring} register {address:#x} during a sweep gave no pslverr")
                after = await self.apb.read(address)
                board.check(after == before, f"refused ring write changed {address:#x}")

        # ABORT AND FLUSH IN ONE WRITE
        await self.apb.write(regs.CMD, regs.CMD_SWEEP_ABORT | regs.CMD_FLUSH)
        coverage.sample_event("host_abort")
        await self.host.wait_sweep_idle(200_000)
        records = await self.host.collect(regs.RING_REPORT)
        ends = [record for record in records if record.kind == 0x06]
        board.check(len(ends) == 1, f"{len(ends)} done records after abort and flush, expected 1 (flushed jobs leave none)")
        if ends:
            board.check(ends[0].header.tag == 1 and ends[0].done()["status"] == 1, f"done record {ends[0].done()} tag {ends[0].header.tag}")
        run = await self.apb.read(regs.SWEEP_RUN)
        board.check(((run >> 16) & 0xFF) == 1 and ((run >> 24) & 0xF) == 1, f"SWEEP_RUN {run:#x} after abort")


@test(timeout_time=3, timeout_unit="ms")
class ResetBehaviour(LurioTest):
    async def body(self):
        board = self.scoreboard
        dut = self.dut

        # PREADY LOW THROUGHOUT RESET
        dut.rst_n.value = 0
        dut.psel.value = 1
        dut.paddr.value = regs.ID
        dut.pwrite.value = 0
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        for _ in range(6):
            await ReadOnly()
            board.check(int(dut.pready.value) == 0, "pready high during reset")
            await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0

        # ACCESS IN THE FIRST CYCLE AFTER RESET
        dut.rst_n.value = 1
        prdata, error, waits = await raw_access(dut, False, regs.ID)
        board.check(prdata == regs.ID_VALUE and not error and waits == 0, f"first read after reset gave {prdata:#x}, pslverr {error}, {waits} waits")
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        _, error, waits = await raw_access(dut, True, regs.IRQ_ENABLE, 0x15)
        board.check(not error and waits == 0, f"first write after reset: pslverr {error}, {waits} waits")
        value = await self.apb.read(regs.IRQ_ENABLE)
        board.check(value == 0x15, f"IRQ_ENABLE written in the first cycle after reset reads {value:#x}")

        # RESET IN THE MIDDLE OF TRAFFIC
        rng = random.Random(self.seed)
        config = [reg for reg in regs.register_map(self.build) if reg.access == "RW" and (reg.offset < 0x140 or reg.offset in (regs.LO_FREQ, regs.FIT_RESIDUAL_LIMIT))]
        for round_index in range(4):
            for _ in range(rng.randrange(5, 20)):
                reg = rng.choice(config)
                await self.apb.write(reg.offset, rng.getrandbits(32))
            # reset lands inside an access
            await self.apb.quiet()
            dut.psel.value = 1
            dut.pwrite.value = 1
            dut.paddr.value = regs.DELAY
            dut.pwdata.value = 0x777
            dut.pstrb.value = 0xF
            await RisingEdge(dut.clk)
            dut.penable.value = 1
            dut.rst_n.value = 0
            coverage.sample_event("reset_mid_apb")
            await ClockCycles(dut.clk, 2 + round_index)
            dut.psel.value = 0
            dut.penable.value = 0
            dut.rst_n.value = 1
            self.apb.restart()
            for reg in config:
                value = await self.apb.read(reg.offset)
                board.check(value == reg.reset, f"{reg.name} reads {value:#x} after reset in traffic, expected {reg.reset:#x}")


@pytest.mark.parametrize("small", [0, 1])
def test_apb(small):
    run_top("test_apb", small)
