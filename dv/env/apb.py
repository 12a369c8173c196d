from cocotbext.apb import Apb4Bus, ApbHost
from cocotb.triggers import ReadOnly, RisingEdge


class ApbAgent:
    """Register access over cocotbext-apb with the response checked on every access."""

    def __init__(self, dut, timeout_cycles=50):
        self.dut = dut
        self.bus = Apb4Bus.from_entity(dut)
        self.host = ApbHost(self.bus, dut.clk, timeout_max=timeout_cycles)
        self.host.return_int = True
        self.accesses = []  # (write, address, data, error)
        self.listeners = []

    def restart(self):
        """Drop queued accesses after a reset."""
        self.host.clear()
        self.host._restart()

    async def read(self, address, error=False):
        value = await self.host.read(address, error_expected=error)
        value = int(value)
        self._note(False, address, value, error, 0)
        return value

    async def write(self, address, data, strobe=-1, error=False):
        await self.host.write(address, data & 0xFFFFFFFF, strb=strobe, error_expected=error)
        self._note(True, address, data, error, self.host.strb_mask if strobe == -1 else strobe)

    async def access(self, write, address, data=0, strobe=0xF):
        """One access that may or may not be refused, driven by hand. Returns (read data, pslverr)."""
        await self.quiet()
        prdata, error, waits = await raw_access(self.dut, write, address, data, strobe)
        if waits:
            raise AssertionError(f"access to {address:#x} took {waits} wait states, expected none")
        self._note(write, address, data if write else prdata, bool(error), strobe if write else 0)
        return (0 if write else prdata), bool(error)

    async def quiet(self):
        """Let the host finish its last access, which it closes on the edge after it returns."""
        if not self.host.empty_tx:
            await self.host.wait()
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)

    def _note(self, write, address, data, error, strobe):
        self.accesses.append((write, address, data, error))
        for listener in self.listeners:
            listener(write, address, data, error, strobe)


async def raw_access(dut, write, address, data=0, strobe=0xF, wait_limit=8):
    """One APB access from the current cycle. Returns (prdata, pslverr, wait states)."""
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = int(write)
    dut.paddr.value = address
    dut.pwdata.value = data & 0xFFFFFFFF
    dut.pstrb.value = strobe
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    waits = 0
    while True:
        await ReadOnly()
        if int(dut.pready.value):
            break
        waits += 1
        if waits > wait_limit:
            break
        await RisingEdge(dut.clk)
    prdata = int(dut.prdata.value)
    error = int(dut.pslverr.value)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    return prdata, error, waits
