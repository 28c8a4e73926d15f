# =============================================================================
# test_share_stage.py : ow_share BIST request stage, strays and soft reset
# =============================================================================

import cocotb

from test_share_win import (ERR_STRAY, OKAY, SRC_BIST, Controller, Env, Window, address,
                            beat_data, burst, value)

CHECK_MASK = (1 << 64) - 1
STRAY_DATA = int("5a" * 64, 16)


# -----------------------------------------------------------------------------
# Controller with stray beats and a request log
# -----------------------------------------------------------------------------
class StageController(Controller):
    """Logs every AW and W burst it takes and sends stray R beats on request."""

    def __init__(self, env):
        super().__init__(env)
        self.strays = []
        self.stray_beat = None
        self.stray_gap = False
        self.stray_taken = []
        self.aw_log = []
        self.w_log = []
        self.w_open = []

    def sample(self, cycle):
        dut = self.dut
        if self.stray_beat is not None and value(dut.ddr_axi_rready):
            self.stray_taken.append((cycle, self.stray_beat))
            self.stray_beat = None
            self.stray_gap = True
        if self.ready["aw"] and value(dut.ddr_axi_awvalid):
            self.aw_log.append((cycle, value(dut.ddr_axi_awid), value(dut.ddr_axi_awaddr)))
        if self.ready["w"] and value(dut.ddr_axi_wvalid):
            self.w_open.append((value(dut.ddr_axi_wdata), value(dut.ddr_axi_wuser)))
            if value(dut.ddr_axi_wlast):
                self.w_log.append(self.w_open)
                self.w_open = []
        super().sample(cycle)

    # A stray beat waits for the read beat in progress. One idle cycle
    # follows each stray beat, so every beat gives its own event pulse.
    def drive(self, cycle):
        dut = self.dut
        rate = self.ready_rate["r"]
        if self.stray_beat is not None or self.strays:
            self.ready_rate["r"] = 0.0
        super().drive(cycle)
        self.ready_rate["r"] = rate
        if self.r_current is not None:
            return
        if self.stray_beat is None and self.strays and not self.stray_gap:
            self.stray_beat = self.strays.pop(0)
        self.stray_gap = False
        if self.stray_beat is not None:
            ident, data, last = self.stray_beat
            dut.ddr_axi_rvalid.value = 1
            dut.ddr_axi_rid.value = ident
            dut.ddr_axi_rdata.value = data
            dut.ddr_axi_ruser.value = data & CHECK_MASK
            dut.ddr_axi_rresp.value = OKAY
            dut.ddr_axi_rlast.value = last


class StageEnv(Env):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.ctrl = StageController(self)
        self.stray_cycles = []
        self.bist_r_beats = []

    def observe(self):
        super().observe()
        dut = self.dut
        if value(dut.ev_stray):
            self.stray_cycles.append(self.cycle)
        if value(dut.bist_r_valid):
            self.bist_r_beats.append((self.cycle, value(dut.bist_r_id), value(dut.bist_r_data)))

    def bist_writes(self):
        """BIST AWs the controller took, in order, with their W bursts."""
        log = self.ctrl.aw_log
        if len(log) != len(self.ctrl.w_log):
            self.fail(f"controller took {len(log)} AWs and {len(self.ctrl.w_log)} W bursts")
        pairs = zip(log, self.ctrl.w_log)
        return [(ident, addr, beats) for (_, ident, addr), beats in pairs
                if ident >> 7 == SRC_BIST]


async def wait_soft_reset(env, limit=2000):
    await env.step()
    for _ in range(limit):
        if not value(env.dut.soft_reset_busy):
            return
        await env.step()
    env.fail("soft_reset_busy still set")


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def stray_before_grant(dut):
    """An R burst for a BIST read still in the stage is stray, and the staged read is never sent."""
    env = StageEnv(dut, seed=48)
    await env.start(windows=[None, Window(1, 0, 1000), None, None])
    env.ctrl.latency = (20, 40)
    env.ctrl.ready_rate["ar"] = 0.0

    # Two reads fill the controller stage and two wait in the BIST stage
    reads = [address(1, 60 + k) for k in range(4)]
    granted = reads[:2]
    staged = reads[2:]
    env.bist.planned += [("read", a) for a in reads]
    await env.run(30)
    if len(env.bist.reads) != 4 or any(env.bist_sent(a) for a in reads):
        env.fail(f"{len(env.bist.reads)} BIST reads taken with AR ready low, expected 4")
    staged_ids = [env.bist_addrs[a] for a in staged]
    granted_ids = [env.bist_addrs[a] for a in granted]

    # Three stray beats for the first staged read
    beats = 3
    stray_id = (SRC_BIST << 7) | staged_ids[0]
    env.ctrl.strays += [(stray_id, STRAY_DATA ^ k, int(k == beats - 1)) for k in range(beats)]
    await env.run(30)
    if len(env.ctrl.stray_taken) != beats:
        env.fail(f"controller sent {len(env.ctrl.stray_taken)} of {beats} stray beats")
    if value(dut.stray_count) != beats:
        env.fail(f"stray_count {value(dut.stray_count)}, expected {beats}")
    pulses = [c for c in env.stray_cycles if c - 1 not in env.stray_cycles]
    if len(env.stray_cycles) != beats or len(pulses) != beats:
        env.fail(f"ev_stray high in cycles {env.stray_cycles}, expected {beats} pulses")
    codes = {code for _, code in env.fatal}
    if codes != {ERR_STRAY}:
        env.fail(f"fatal after the stray beats {env.fatal}, expected code {ERR_STRAY}")
    if env.bist_r_beats:
        env.fail(f"BIST R beats during the stray burst: {env.bist_r_beats}")

    # The controller takes reads again, only those granted before the fatal
    env.ctrl.ready_rate["ar"] = 1.0
    reopened = env.cycle
    await env.run(200)
    taken = {e["addr"]: e["accepted"] for e in env.ctrl.accepted}
    dut._log.info("stray_before_grant: ev_stray in cycles %s, AR ready again from cycle %d, "
                  "staged reads taken by the controller in cycles %s", env.stray_cycles,
                  reopened, [taken.get(a) for a in staged])
    for addr in granted:
        if not env.bist_sent(addr):
            env.fail(f"BIST read 0x{addr:x} granted before the fatal not sent")
    for addr in staged:
        if env.bist_sent(addr):
            env.fail(f"staged BIST read 0x{addr:x} sent after the fatal")
    delivered = [ident for _, ident, _ in env.bist_r_beats]
    if any((data ^ STRAY_DATA) < beats for _, _, data in env.bist_r_beats):
        env.fail("a stray beat reached the BIST")
    if sorted(delivered) != sorted(granted_ids):
        env.fail(f"BIST R beats for IDs {delivered}, expected {granted_ids}")
    if value(dut.stray_count) != beats:
        env.fail(f"stray_count {value(dut.stray_count)} after the granted reads returned")

    # Soft reset, then a new read is served
    env.soft_reset = 1
    await env.run(2)
    cleared = env.cycle
    env.bist.forget()
    await wait_soft_reset(env)
    env.fatal = []
    env.bist.planned.append(("read", address(1, 70)))
    await env.run(80)
    if not env.bist_sent(address(1, 70)) or env.bist.reads:
        env.fail("BIST read after the soft reset not served")
    late = [e["addr"] for e in env.ctrl.accepted if e["addr"] in staged and e["accepted"] > cleared]
    if late:
        env.fail(f"staged BIST reads {[hex(a) for a in late]} sent after the soft reset")
    await env.drain()
    if env.fatal or value(dut.stray_count) != beats:
        env.fail(f"after the soft reset: fatal {env.fatal}, stray_count {value(dut.stray_count)}")
    env.finish("stray_before_grant")


@cocotb.test()
async def stage_soft_reset_writes(dut):
    """Soft reset with BIST writes in the stage: only the writes issued after it are sent."""
    env = StageEnv(dut, seed=49)
    await env.start(windows=[None, Window(1, 0, 1000), None, None])
    env.ctrl.latency = (20, 40)
    env.ctrl.ready_rate["aw"] = 0.0

    # Mission writes fill the controller AW stage and keep a head waiting
    mission = [burst(5, address(0, 200 + k), 0) for k in range(3)]
    env.masters[0].writes_planned += mission
    await env.run(20)

    # Two BIST writes wait in the stage with their W beats
    dropped = [address(1, 70, 3), address(1, 71, 5)]
    env.bist.planned += [("write", a) for a in dropped]
    await env.run(30)
    if len(env.bist.writes) != 2 or env.bist.aw_current is not None:
        env.fail(f"{len(env.bist.writes)} BIST writes taken into the stage, expected 2")
    if env.ctrl.aw_log:
        env.fail(f"controller took {len(env.ctrl.aw_log)} AWs with AW ready low")

    env.soft_reset = 1
    await env.run(2)
    env.bist.forget()

    # New writes reuse the IDs with other addresses and data
    fresh = [address(1, 80 + k, 7 * k) for k in range(4)]
    env.bist.planned += [("write", a) for a in fresh]
    await env.run(10)
    env.ctrl.ready_rate["aw"] = 1.0
    await env.run(200)
    await env.drain()

    # AW order, W data and check bytes of every BIST write
    writes = env.bist_writes()
    if [addr for _, addr, _ in writes] != fresh:
        env.fail(f"controller BIST AWs {[hex(a) for _, a, _ in writes]}, "
                 f"expected {[hex(a) for a in fresh]}")
    for ident, addr, beats in writes:
        expected = [(beat_data(addr), addr & CHECK_MASK)]
        if beats != expected:
            env.fail(f"BIST write ID {ident & 0x7F} to 0x{addr:x}: W beat differs from its "
                     f"own data")
    old_data = {beat_data(a) for a in dropped}
    leaked = [data for burst_beats in env.ctrl.w_log for data, _ in burst_beats
              if data in old_data]
    if leaked:
        env.fail(f"{len(leaked)} W beats of the dropped writes reached the controller")
    for addr in dropped:
        if env.bist_sent(addr):
            env.fail(f"dropped BIST write 0x{addr:x} granted")
    for request in mission:
        if request.get("resps") != [OKAY]:
            env.fail(f"mission write 0x{request['addr']:x} answered {request.get('resps')}")
    if env.fatal or value(dut.stray_count):
        env.fail(f"fatal {env.fatal}, stray_count {value(dut.stray_count)}")
    env.finish("stage_soft_reset_writes")
