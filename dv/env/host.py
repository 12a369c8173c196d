from cocotb.triggers import ClockCycles, RisingEdge

from model import registers as regs
from model.records import read_ring

from . import coverage

class Ring:
    def __init__(self, index, base, size):
        self.index = index
        self.base = base
        self.size = size
        self.tail = 0
        self.sequence = 0
        self.records = []


class Host:
    """Host software: ring set-up, descriptor pushes and record collection."""

    def __init__(self, apb, memory, build):
        self.apb = apb
        self.memory = memory
        self.build = build
        self.rings = {}
        self.listeners = []  # called with (ring, records) for every collection

    async def setup_ring(self, index, base, size):
        reg = regs.ring_base(index)
        await self.apb.write(reg, base)
        await self.apb.write(reg + 4, size)
        await self.apb.write(reg + 12, 0)
        self.memory.fill(base, size, 0xEE)
        self.rings[index] = Ring(index, base, size)
        return self.rings[index]

    async def setup_rings(self, base=0x10000, trace_size=0x8000, report_size=0x2000, readout_size=0x1000):
        await self.setup_ring(regs.RING_TRACE, base, trace_size)
        await self.setup_ring(regs.RING_REPORT, base + trace_size, report_size)
        await self.setup_ring(regs.RING_READOUT, base + trace_size + report_size, readout_size)

    async def push(self, descriptor, error=False):
        for index, word in enumerate(descriptor.words()):
            await self.apb.write(regs.DESC + 4 * index, word)
        await self.apb.write(regs.PUSH, 1, error=error)

    async def status(self):
        return await self.apb.read(regs.STATUS)

    async def wait_sweep_idle(self, timeout_cycles, poll=64):
        """Wait until nothing is queued and the sweep side is idle. Raises on time-out."""
        waited = 0
        while True:
            status = await self.status()
            if (status & 0x1F) == 0 and not status & regs.STATUS_SWEEP_ACTIVE:
                return waited
            if waited >= timeout_cycles:
                raise TimeoutError(f"sweep side still busy after {waited} cycles (STATUS {status:#x})")
            await ClockCycles(self.apb.dut.clk, poll)
            waited += poll

    async def collect(self, index, advance_tail=True):
        """New records of a ring since the last call, in order, with sequence numbers checked."""
        ring = self.rings[index]
        head = await self.apb.read(regs.ring_base(index) + 8)
        records = read_ring(self.memory.word, ring.base, ring.size, ring.tail, head, ring.sequence)
        if records.pads:
            coverage.sample_event("ring_wrap_pad")
        ring.sequence += len(records)
        ring.records += records
        for listener in self.listeners:
            listener(index, records)
        if advance_tail:
            ring.tail = head
            await self.apb.write(regs.ring_base(index) + 12, head)
        return records

    async def wait_cycles(self, count):
        await ClockCycles(self.apb.dut.clk, count)

    async def wait_irq(self, timeout_cycles):
        for waited in range(timeout_cycles):
            await RisingEdge(self.apb.dut.clk)
            if int(self.apb.dut.irq.value):
                return waited
        raise TimeoutError(f"no interrupt within {timeout_cycles} cycles")
