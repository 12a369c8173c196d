import random

from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.constants import AxiResp

OKAY = 0
SLVERR = 2
DECERR = 3


class FaultRange:
    def __init__(self, first, last, response, writes=True, reads=True, once=False):
        self.first = first
        self.last = last
        self.response = response
        self.writes = writes
        self.reads = reads
        self.once = once
        self.hits = 0

    def covers(self, address, write):
        if not (self.first <= address < self.last):
            return False
        if self.once and self.hits:
            return False
        return self.writes if write else self.reads


class AxiMemory:
    """AXI RAM on the manager port with backpressure, error responses and a transaction log."""

    def __init__(self, dut, size=1 << 24, seed=1):
        self.dut = dut
        self.bus = AxiBus.from_prefix(dut, "m_axi")
        self.ram = AxiRam(self.bus, dut.clk, dut.rst_n, reset_active_level=False, size=size)
        self.rng = random.Random(seed)
        self.faults = []
        self.errors = []  # (write, address, response)
        self.bursts = []  # (write, id, address, beats)
        self.listeners = []  # called with (write, response) for every burst response
        self.write_listeners = []  # called with (id, address, beats, response, handed) once a write is answered
        self._hook_channels()

    # FAULT INJECTION
    def add_fault(self, first, last, response, **kwargs):
        fault = FaultRange(first, last, response, **kwargs)
        self.faults.append(fault)
        return fault

    def _fault_for(self, address, write):
        for fault in self.faults:
            if fault.covers(address, write):
                return fault
        return None

    def _hook_channels(self):
        write_if = self.ram.write_if
        read_if = self.ram.read_if
        pending_write = {}

        original_aw_recv = write_if.aw_channel.recv

        async def aw_recv():
            aw = await original_aw_recv()
            address = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            self.bursts.append((True, int(aw.awid), address, beats))
            check_burst(address, beats, int(aw.awsize), int(aw.awburst))
            check_attributes(aw, "aw")
            fault = self._fault_for(address, True)
            pending_write["fault"] = fault
            pending_write["address"] = address
            pending_write["id"] = int(aw.awid)
            pending_write["beats"] = beats
            if fault is not None:
                fault.hits += 1
            return aw

        write_if.aw_channel.recv = aw_recv

        original_write = write_if._write

        async def guarded_write(address, data):
            if pending_write.get("fault") is not None:
                raise OSError("injected write error")
            await original_write(address, data)

        write_if._write = guarded_write

        original_b_send = write_if.b_channel.send

        async def b_send(b):
            fault = pending_write.get("fault")
            if fault is not None:
                b.bresp = AxiResp(fault.response)
                self.errors.append((True, pending_write["address"], fault.response))
            for listener in self.listeners:
                listener(True, int(b.bresp))
            await original_b_send(b)
            for listener in self.write_listeners:
                listener(pending_write["id"], pending_write["address"], pending_write["beats"], int(b.bresp), write_if.b_channel.wait)

        write_if.b_channel.send = b_send

        original_ar_recv = read_if.ar_channel.recv
        pending_read = {}

        async def ar_recv():
            ar = await original_ar_recv()
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1
            self.bursts.append((False, int(ar.arid), address, beats))
            check_burst(address, beats, int(ar.arsize), int(ar.arburst))
            check_attributes(ar, "ar")
            fault = self._fault_for(address, False)
            pending_read["fault"] = fault
            pending_read["address"] = address
            if fault is not None:
                fault.hits += 1
                self.errors.append((False, address, fault.response))
            return ar

        read_if.ar_channel.recv = ar_recv

        original_r_send = read_if.r_channel.send

        async def r_send(r):
            fault = pending_read.get("fault")
            if fault is not None:
                r.rresp = AxiResp(fault.response)
            if r.rlast:
                for listener in self.listeners:
                    listener(False, int(r.rresp))
            await original_r_send(r)

        read_if.r_channel.send = r_send

    # BACKPRESSURE
    def set_backpressure(self, probability):
        """Deassert every ready and valid of the memory on a random share of cycles."""
        if probability <= 0:
            generator = None
        else:
            def generator():
                while True:
                    yield self.rng.random() < probability
        channels = (
            self.ram.write_if.aw_channel,
            self.ram.write_if.w_channel,
            self.ram.write_if.b_channel,
            self.ram.read_if.ar_channel,
            self.ram.read_if.r_channel,
        )
        for channel in channels:
            channel.set_pause_generator(generator() if generator else None)
            if generator is None:
                channel.pause = False  # the last paused value would otherwise stay

    # MEMORY ACCESS
    def word(self, address):
        return int.from_bytes(self.ram.read(address, 8), "little")

    def write_word(self, address, value):
        self.ram.write(address, (value & (1 << 64) - 1).to_bytes(8, "little"))

    def fill(self, address, length, value=0xA5):
        self.ram.write(address, bytes([value]) * length)


class BurstRuleError(AssertionError):
    pass


def check_burst(address, beats, size, burst):
    if size != 3:
        raise BurstRuleError(f"burst at {address:#x} has size {size}")
    if burst != 1:
        raise BurstRuleError(f"burst at {address:#x} is not INCR")
    if beats > 16:
        raise BurstRuleError(f"burst at {address:#x} has {beats} beats")
    if address % 8:
        raise BurstRuleError(f"burst at {address:#x} is not 8-byte aligned")
    if (address & 0xFFF) + 8 * beats > 0x1000:
        raise BurstRuleError(f"burst at {address:#x} of {beats} beats crosses 4 KB")


def check_attributes(beat, channel):
    for name, expected in (("lock", 0), ("cache", 0b0011), ("prot", 0)):
        value = getattr(beat, channel + name, None)
        if value is not None and int(value) != expected:
            raise BurstRuleError(f"{channel}{name} is {int(value)}, expected {expected}")
