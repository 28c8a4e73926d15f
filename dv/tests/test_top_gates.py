# =============================================================================
# test_top_gates.py  Control outputs of the synthesized ow_top after reset
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from top_env import TopEnv

CONTROL_OUTPUTS = [
    "apb_pready",
    "apb_pslverr",
    "irq",
    *[
        f"{port}_{name}"
        for port in ("tm_axi", "cpu_axi")
        for name in ("awready", "wready", "bvalid", "arready", "rvalid", "rlast")
    ],
    *[
        f"ddr_axi_{name}"
        for name in ("awvalid", "wvalid", "wlast", "bready", "arvalid", "rready")
    ],
]
RESET_CYCLES = 8
CHECK_CYCLES = 32

# Every register starts unknown. The inputs are driven idle by the top
# environment, and reset is held for as many cycles as the top tests hold it.
# Each control output must read 0 or 1 from the release of reset on.
@cocotb.test()
async def outputs_known_after_reset(dut):
    """Control outputs are known once reset is released from an unknown start."""
    TopEnv(dut, seed=1)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, RESET_CYCLES)
    dut.rst_n.value = 1

    unknown = {}
    for cycle in range(CHECK_CYCLES):
        await ReadOnly()
        for name in CONTROL_OUTPUTS:
            value = str(getattr(dut, name).value)
            if any(bit not in "01" for bit in value):
                unknown.setdefault(name, (cycle, value))
        await RisingEdge(dut.clk)
    for name, (cycle, value) in unknown.items():
        dut._log.error(f"{name} reads {value} {cycle} cycles after reset")
    assert not unknown, f"{len(unknown)} control outputs unknown after reset"
