import sys
from pathlib import Path

from cocotb.triggers import Timer
from pyuvm import test

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests" / "top"))

from test_apb import IdentificationAndResetValues  # noqa: E402


@test(timeout_time=2, timeout_unit="ms")
class GateIdentificationAndResetValues(IdentificationAndResetValues):
    """The top-level register test, with the clock started after time 0."""

    async def run_phase(self):
        # The tie cells of the netlist drive their constants only after time 0.
        # A clock edge at time 0 lets the SRAM models' assertions see the test
        # and write enables at X.
        self.raise_objection()
        await Timer(1, "ns")
        await super().run_phase()
        self.drop_objection()
