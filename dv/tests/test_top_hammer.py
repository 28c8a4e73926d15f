# ============================================================================
# test_top_hammer.py : hammer reads one at a time at the controller
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from ow_ref import BG_SOLID, FAST_COL, STATE_DONE, AddressMap, Config, Phys, Range, element, end, hammer
from ow_ref import MODE_OFFLINE
from top_env import TopEnv

BIST_SOURCE = 0
ID_LOCAL_BITS = 7
ROW_A = 2
ROW_B = 4
PAIRS = 40


def hammer_config():
    cfg = Config()
    cfg.mode = MODE_OFFLINE
    cfg.geometry = Phys(rank=0, bg=1, ba=1, row=7, col=7)
    cfg.ranges[0] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 1, 1, 7, 7))
    return cfg


class HammerMonitor:
    """BIST reads at the controller port: outstanding count at each hammer AR."""

    def __init__(self, dut, address_map):
        self.dut = dut
        self.map = address_map
        self.outstanding = 0
        self.hammer_reads = 0
        self.overlaps = []
        self.rows = []

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.ddr_axi_rvalid.value) and int(dut.ddr_axi_rready.value):
                if int(dut.ddr_axi_rid.value) >> ID_LOCAL_BITS == BIST_SOURCE:
                    self.outstanding -= 1
            if int(dut.ddr_axi_arvalid.value) and int(dut.ddr_axi_arready.value):
                if int(dut.ddr_axi_arid.value) >> ID_LOCAL_BITS == BIST_SOURCE:
                    phys = self.map.decode(int(dut.ddr_axi_araddr.value))
                    hammer_row = phys.col == 0 and phys.bg == 1 and phys.ba == 0 and phys.row in (ROW_A, ROW_B)
                    if hammer_row and self.hammer_reads < 2 * PAIRS:
                        self.hammer_reads += 1
                        self.rows.append(phys.row)
                        if self.outstanding:
                            self.overlaps.append(self.outstanding)
                    self.outstanding += 1


@cocotb.test()
async def hammer_one_at_a_time(dut):
    """Each hammer read waits for the previous one, under a reordering controller."""
    env = TopEnv(dut, seed=91)
    await env.reset()
    env.ctrl.read_latency = (2, 90)
    cfg = hammer_config()
    monitor = HammerMonitor(dut, AddressMap())
    cocotb.start_soon(monitor.run())

    program = [element(0, False, FAST_COL, BG_SOLID, "w0"),
               hammer(ROW_A, ROW_B, ba=0, bg=1, pairs=PAIRS),
               element(0, False, FAST_COL, BG_SOLID, "r0"),
               end()]
    await env.configure(cfg)
    await env.load_program(program)
    await env.start()
    status = await env.wait_final(200_000)

    assert status.state == STATE_DONE and not status.error, f"run ended with {status}"
    expected_rows = [ROW_A, ROW_B] * PAIRS
    assert monitor.hammer_reads == 2 * PAIRS, f"{monitor.hammer_reads} hammer reads, expected {2 * PAIRS}"
    assert monitor.rows == expected_rows, "hammer rows not alternating from row A"
    assert not monitor.overlaps, (f"{len(monitor.overlaps)} hammer reads issued with other reads "
                                  f"outstanding, at most {max(monitor.overlaps)}")
    log_count = await env.read("LOG_COUNT")
    assert log_count == 0, f"{log_count} records on a good memory"
