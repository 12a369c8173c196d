from cocotb.triggers import ReadOnly, RisingEdge, Timer
from pyuvm import test

from env.env import LurioTest

CONTROL_OUTPUTS = (
    "pready",
    "pslverr",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_wlast",
    "m_axi_bready",
    "m_axi_arvalid",
    "m_axi_rready",
    "dac_valid",
    "trigger_out",
    "fb_valid",
    "fb_mask",
    "irq",
)
CHECK_CYCLES = 200


@test(timeout_time=1, timeout_unit="ms")
class ControlsKnownAfterReset(LurioTest):
    """Every control output is 0 or 1 on each cycle after the reset, with every register started at X."""

    async def run_phase(self):
        # Outputs are sampled before the first clock edge, to show that the
        # registers did start at X
        self.raise_objection()
        await Timer(1, "ns")
        self.unknown_at_start = [name for name in CONTROL_OUTPUTS if not getattr(self.dut, name).value.is_resolvable]
        await super().run_phase()
        self.drop_objection()

    async def body(self):
        board = self.scoreboard
        dut = self.dut
        board.check(self.unknown_at_start, "every control output was known before the first clock edge")
        board.note(f"unknown before the first clock edge: {' '.join(self.unknown_at_start)}")
        unknown = {}
        for cycle in range(CHECK_CYCLES):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in CONTROL_OUTPUTS:
                if not getattr(dut, name).value.is_resolvable:
                    unknown.setdefault(name, cycle)
        for name, cycle in unknown.items():
            board.fail(f"{name} is unknown {cycle} cycles after the reset")
        board.note(f"{len(CONTROL_OUTPUTS)} control outputs known on all {CHECK_CYCLES} cycles after the reset")
