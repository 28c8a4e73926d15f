# =============================================================================
# test_top_gates.py  Tests of the synthesized ow_top netlist
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dram_faults import Cell, Coupling, StuckAt, Transition
from ow_ref import (BG_KEYED, FAST_COL, MODE_OFFLINE, STATE_DONE, Config, Phys, Range, end,
                    march_c_minus)
from test_top_bist import fault_seen, report, run_program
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

# -----------------------------------------------------------------------------
# Reset from unknown state
# -----------------------------------------------------------------------------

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


# -----------------------------------------------------------------------------
# March C- with faults
# -----------------------------------------------------------------------------

# Two rows of two bursts are the smallest range in which both the up and the
# down walks cross a column and a row boundary. The coupling victim sits
# after its aggressor in the up order, so only a down element catches it.
GATE_FAULTS = [
    ("stuck-at 1", StuckAt(Cell(0, 0, 0, 0, 5, 17), 1)),
    ("transition up", Transition(Cell(0, 0, 0, 0, 14, 44), rising=True)),
    ("coupling rise", Coupling(Cell(0, 0, 0, 1, 2, 9), Cell(0, 0, 0, 1, 13, 9), "rise", 0)),
]


def gate_config():
    config = Config()
    config.mode = MODE_OFFLINE
    config.seed = 0x243F6A8885A308D3
    config.bg_word = 0xA5_0F0F_3C3C_F00D_C0DE
    config.geometry = Phys(rank=0, bg=0, ba=0, row=1, col=1)
    config.ranges[0] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 0, 0, 1, 1))
    return config


@cocotb.test()
async def march_faults_small(dut):
    """March C- over four bursts with three faults, log and counters against the model."""
    env = TopEnv(dut, seed=31)
    await env.reset()
    env.ctrl.ready_prob = {"aw": 0.8, "w": 0.8, "ar": 0.8}
    env.ctrl.valid_prob = {"r": 0.8, "b": 0.8}
    env.ctrl.read_latency = (4, 16)
    env.ctrl.write_latency = (2, 12)
    env.ctrl.interleave = True

    program = march_c_minus(0, BG_KEYED, FAST_COL) + [end()]
    faults = [fault for _, fault in GATE_FAULTS]
    bench, problems = await run_program(env, gate_config(), program, faults=faults,
                                        expect_state=STATE_DONE, timeout=20_000)
    log = bench.reference.fmap.log
    for name, fault in GATE_FAULTS:
        if not fault_seen(fault, log):
            problems.append(f"{name}: the model's log does not show the fault")
    if not bench.seen["FAIL_COUNT"]:
        problems.append("no fail counted")
    dut._log.info(f"{len(log)} records, {bench.seen['FAIL_COUNT']} fails, "
                  f"{env.ctrl.cycle} cycles since the clock started")
    report(dut, "march_faults_small", problems)
