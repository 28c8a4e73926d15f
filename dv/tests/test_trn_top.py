# ============================================================================
# test_trn_top.py : ow_trn_top DFI path, ownership, abort, reset and registers
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from trn_checks import (CI_RD_VREF as TRAIN_RD_VREF, CI_SWEEP as TRAIN_SWEEP,
                        CI_WR_VREF as TRAIN_WR_VREF, accuracy, masks, mission_traffic,
                        run_training, setup_training)
from trn_ctl import CTL_PORTS, GRANT_LATE, GRANT_REFUSE
from trn_env import (CTRL_ABORT, CTRL_START, IRQ_ABORTED, IRQ_DONE, IRQ_FAILED, IRQ_NO_GRANT,
                     IRQ_PROTOCOL, REG, RESET, STATE_ABORTED, STATE_DONE, STATE_FAILED,
                     STATE_IDLE, STATE_NO_GRANT, STEP_NAMES, TrnEnv, sweep_value, vref_value)
from trn_phy import (ADDR_W, BEATS, BITS, CODE_PER_BIT, MR_MISSION, PHASES, PHY_PORTS, SkewSet,
                     Timing, model_self_check)

# DFI signals passed towards the PHY and back, with their widths
TO_PHY = (("address", 68), ("bank", 8), ("bg", 8), ("act_n", 4), ("cs_n", 16), ("cke", 16),
          ("odt", 16), ("reset_n", 4), ("wrdata_en", 4), ("wrdata", 576), ("wrdata_mask", 72),
          ("rddata_en", 4), ("init_start", 1), ("ctrlupd_req", 1), ("ctrlupd_type", 2))
TO_CTL = (("rddata", 576), ("rddata_valid", 4), ("init_complete", 1), ("ctrlupd_ack", 1),
          ("phyupd_req", 1), ("phyupd_type", 2))
PHYUPD_ACK = ("phyupd_ack", 1)

# Reduced sweeps for CI: two bursts per point, 2-tap eyes, 4-tap scans and
# four Vref points 4 codes apart over the model's optima. The coarse step stays at 32 taps, because a coarse step of
# half a CK can miss the first write-leveling transition. Every step still runs.
CI_SWEEP = sweep_value(n=2, vote_limit=0, coarse=5, scan=2, eye=1)


def check(condition, problems, text):
    if not condition:
        problems.append(text)


def report(env, problems, log):
    problems = problems + env.check_models()
    for line in problems[:40]:
        log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


async def short_run_setup(env, steps=0x01, sweep=CI_SWEEP):
    await env.write("STEPS", steps)
    await env.write("SWEEP", sweep)
    await env.write("RD_VREF", vref_value(24, 4, 4))
    await env.write("WR_VREF", vref_value(18, 4, 4))
    await env.write("IRQ_ENABLE", 0xFF)


# ============================================================================
# Models
# ============================================================================
@cocotb.test()
async def models_self_check(dut):
    """The PHY and DRAM model trains to its own expected codes with a plain
    training loop in Python, with no DDR4 rule broken."""
    env = TrnEnv(dut, models=False)
    await env.reset()
    problems = []
    for seed in (11, 12):
        found, cycles = model_self_check(seed)
        dut._log.info("model self-check seed %d: %d cycles, %d problems", seed, cycles,
                      len(found))
        problems += [f"seed {seed}: {text}" for text in found]

    # the checker catches broken rules, one fresh model each
    from trn_phy import PhyCore
    mrs, ref, pre, rd, wr = 0b000 << 14, 0b001 << 14, 0b010 << 14, 0b101 << 14, 0b100 << 14
    column = 1 << 12
    cases = (
        ("tRCD", [(10, 0, 0x10, 0, 0), (11, 1, rd | column, 0, 0)]),
        ("open", [(10, 0, 0x10, 0, 0), (400, 1, ref, 0, 0)]),
        ("write-leveling mode", [(10, 1, mrs | 0x0381, 1, 0), (40, 1, ref, 0, 0)]),
        ("MPR mode", [(10, 1, mrs | 0x1004, 3, 0), (40, 0, 0x20, 0, 0)]),
        ("tMRD", [(10, 1, mrs | 0x0301, 1, 0), (11, 1, mrs | 0x0018, 2, 0)]),
        ("tRFC", [(10, 1, ref, 0, 0), (40, 0, 0x20, 0, 0)]),
        ("tRAS", [(10, 0, 0x10, 0, 0), (12, 1, pre, 0, 0)]),
        ("tWR", [(10, 0, 0x10, 0, 0), (15, 1, wr | column, 0, 0), (20, 1, pre, 0, 0)]),
        ("turnaround", [(10, 0, 0x10, 0, 0), (15, 1, rd | column, 0, 0),
                        (16, 1, wr | column, 0, 0)]),
        ("VrefDQ", [(10, 1, mrs | 0x0820, 2, 1)]),
        ("pulled in", [(10 + 110 * k, 1, ref, 0, 0) for k in range(10)]),
    )
    for name, commands in cases:
        core = PhyCore(SkewSet(1), seed=1)
        for cycle, act_n, address, bank, bg in commands:
            core.command(cycle, 0, 1, act_n, address, bank, bg)
        check(any(name in text for text in core.errors), problems,
              f"model did not report a {name} violation: {core.errors}")
    core = PhyCore(SkewSet(1), seed=1)
    core.strobe(50, 0x1FF)
    check(any("leveling" in text for text in core.errors), problems,
          "strobe outside write-leveling mode not reported")
    report(env, problems, dut._log)


# ============================================================================
# Registers
# ============================================================================
@cocotb.test()
async def register_reset_access(dut):
    """Reset values, read-only and unknown addresses, reserved bits, W1C,
    START refusals and the CODE_DATA wait states."""
    env = TrnEnv(dut)
    await env.reset()
    problems = []

    # reset values
    for name, (value, _, _) in RESET.items():
        data, error, waits = await env.access(name)
        check(not error, problems, f"{name} read gave PSLVERR")
        check(data == value, problems, f"{name} reset {data:#x}, expected {value:#x}")

    # unknown addresses
    for offset in (0x058, 0x05C, 0x07C, 0x0A8, 0x0AC, 0x0E8, 0x100, 0xFFC):
        data, error, _ = await env.access(offset)
        check(error and data == 0, problems, f"read of {offset:#x}: data {data:#x} error {error}")
        _, error, _ = await env.access(offset, 0xFFFFFFFF)
        check(error, problems, f"write of unknown {offset:#x} without PSLVERR")

    # read-only registers refuse writes and keep their value
    for name, (value, _, access) in RESET.items():
        if access != "RO":
            continue
        _, error, _ = await env.access(name, 0xFFFFFFFF)
        check(error, problems, f"write of read-only {name} without PSLVERR")
        data, _, _ = await env.access(name)
        check(data == value, problems, f"{name} changed by a refused write: {data:#x}")

    # read-write fields and reserved bits
    for name, (value, mask, access) in RESET.items():
        if access not in ("RW", "L") or name in ("RANKS",):
            continue
        for pattern in (0xFFFFFFFF, 0x5A5A5A5A, 0):
            _, error, _ = await env.access(name, pattern)
            check(not error, problems, f"write {pattern:#x} to {name}: PSLVERR")
            data, _, _ = await env.access(name)
            check(data == pattern & mask, problems,
                  f"{name} wrote {pattern:#x}, read {data:#x}, expected {pattern & mask:#x}")
        await env.access(name, value)

    # RANKS: LOAD is W1 and needs the rank present in the same write
    _, error, _ = await env.access("RANKS", 0x0F3)
    check(not error, problems, "RANKS write of TRAIN 3 PRESENT 15: PSLVERR")
    data, _, _ = await env.access("RANKS")
    check(data == 0x0F3, problems, f"RANKS read {data:#x}, expected 0x0f3")
    _, error, _ = await env.access("RANKS", 0x211)
    check(error, problems, "RANKS.LOAD of a rank not present in the write without PSLVERR")
    await env.access("RANKS", 0x011)

    # PROTO_ERR: any write clears, no error
    _, error, _ = await env.access("PROTO_ERR", 0x1234)
    data, _, _ = await env.access("PROTO_ERR")
    check(not error and data == 0, problems, f"PROTO_ERR write: error {error}, read {data:#x}")

    # START refusals: each leaves STATE IDLE
    refusals = (("RANKS", 0x010, "TRAIN 0"), ("RANKS", 0x021, "TRAIN rank not present"),
                ("STEPS", 0, "STEPS 0"), ("SWEEP", sweep_value(n=0), "N 0"),
                ("SWEEP", sweep_value(n=17), "N 17"), ("REFRESH", 0x80, "PULL_IN 0"),
                ("REFRESH", 0x89, "PULL_IN 9"), ("REFRESH", 0x98, "GRANT_DEBT 9"),
                ("TIMING4", 0x00B40000, "tREFI 0"), ("RD_VREF", vref_value(16, 0, 2), "RD COUNT 0"),
                ("RD_VREF", vref_value(16, 33, 1), "RD COUNT 33"),
                ("RD_VREF", vref_value(40, 13, 2), "RD last point 64"),
                ("WR_VREF", vref_value(8, 23, 2), "WR last point 52"))
    for name, value, what in refusals:
        await env.access(name, value)
        _, error, _ = await env.access("CTRL", CTRL_START)
        check(error, problems, f"START with {what} accepted")
        status = await env.status()
        check(status.state == STATE_IDLE and not status.busy, problems,
              f"START with {what}: {status}")
        await env.access(name, RESET[name][0])

    # CODE_DATA: wait states on read, refusals on write
    _, error, waits = await env.access("CODE_DATA")
    check(not error and waits == 2, problems, f"CODE_DATA read: {waits} wait cycles, error {error}")
    _, _, waits = await env.access("EDGE_DATA")
    check(waits == 2, problems, f"EDGE_DATA read: {waits} wait cycles")
    _, _, waits = await env.access("FAIL_DATA0")
    check(waits == 2, problems, f"FAIL_DATA0 read: {waits} wait cycles")
    _, _, waits = await env.access("ID")
    check(waits == 0, problems, f"ID read: {waits} wait cycles")
    for select, value, what in ((0 | 0 << 8, 512, "WL value 512"),
                                (9 | 1 << 8, 10, "GATE index 9"),
                                (72 | 5 << 8, 1, "RD_DESKEW index 72"),
                                (0 | 7 << 8, 1, "kind 7"),
                                (3 | 2 << 8, 128, "RD_DQS value 128")):
        await env.access("CODE_SEL", select)
        _, error, _ = await env.access("CODE_DATA", value)
        check(error, problems, f"CODE_DATA write of {what} accepted")
    await env.access("CODE_SEL", 0 | 7 << 8)
    data, error, _ = await env.access("CODE_DATA")
    check(data == 0 and not error, problems, f"CODE_DATA read of kind 7: {data:#x} error {error}")

    # an accepted override reaches the PHY and the master copy
    await env.access("CODE_SEL", 4 | 2 << 8 | 0 << 12)
    _, error, _ = await env.access("CODE_DATA", 77)
    await env.cycles(20)
    data, _, _ = await env.access("CODE_DATA")
    check(not error and data == 77, problems, f"override of RD_DQS byte 4: read {data}")
    check(env.core.settled_codes(0)[2][4] == 77, problems,
          f"PHY got RD_DQS byte 4 = {env.core.settled_codes(0)[2][4]}, expected 77")

    # interrupt: W1C and the enable
    await env.access("IRQ_ENABLE", 0xFF)
    await env.access("RANKS", 0x011)
    await env.access("GRANT", 4)
    env.ctl.grant_mode = GRANT_REFUSE
    await env.start()
    status = await env.wait_end(2000, poll=8)
    check(status.state == STATE_NO_GRANT, problems, f"refused run ended {status}")
    irq_status = await env.read("IRQ_STATUS")
    check(irq_status == IRQ_NO_GRANT, problems, f"IRQ_STATUS {irq_status:#x}")
    await env.cycles(2)
    check(int(dut.irq.value) == 1, problems, "irq low with NO_GRANT enabled")
    await env.access("IRQ_ENABLE", 0)
    await env.cycles(2)
    check(int(dut.irq.value) == 0, problems, "irq high with no cause enabled")
    await env.access("IRQ_STATUS", IRQ_NO_GRANT)
    irq_status = await env.read("IRQ_STATUS")
    check(irq_status == 0, problems, f"IRQ_STATUS after W1C {irq_status:#x}")
    report(env, problems, dut._log)


# ============================================================================
# Pass-through
# ============================================================================
class PassThroughBench:
    """Random values on every DFI input of both sides in every cycle, and a
    cycle-by-cycle compare of every output with its input one cycle earlier."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ctl = {name: getattr(dut, CTL_PORTS[name]) for name, _ in TO_PHY + TO_CTL +
                    (PHYUPD_ACK,)}
        self.phy = {name: getattr(dut, PHY_PORTS[name]) for name, _ in TO_PHY + TO_CTL +
                    (PHYUPD_ACK,)}
        self.errors = []
        self.compared = 0
        self.previous = None
        self.read_start = []
        self.pending_returns = {}

    async def run(self, cycles, check_from=2, latency=8):
        dut = self.dut
        rng = self.rng
        carry = 0
        history = []
        returns = {}
        for cycle in range(cycles):
            await FallingEdge(dut.clk)
            values = {name: rng.getrandbits(width) for name, width in TO_PHY}
            values["phyupd_ack"] = rng.getrandbits(1)

            # read enables in whole bursts of four phases from any start phase,
            # at most one start a cycle, each answered by one return
            enable = carry
            carry = 0
            if rng.random() < 0.8 and cycle < cycles - 40:
                start = rng.randrange(4)
                if not enable or start >= 1 and not enable & ((0xF << start) & 0xF):
                    if not enable or start > (enable.bit_length() - 1):
                        enable |= (0xF << start) & 0xF
                        carry = 0xF >> (4 - start) if start else 0
                        returns[cycle + latency] = True
            values["rddata_en"] = enable
            for name, _ in TO_PHY:
                self.ctl[name].value = values[name]
            self.ctl["phyupd_ack"].value = values["phyupd_ack"]

            back = {name: rng.getrandbits(width) for name, width in TO_CTL}
            back["rddata_valid"] = 0xF if returns.pop(cycle, False) else 0
            for name, _ in TO_CTL:
                self.phy[name].value = back[name]
            history.append((values, back))

            await ReadOnly()
            if cycle < check_from:
                continue
            sent, returned = history[cycle - 1]
            for name, _ in TO_PHY + (PHYUPD_ACK,):
                seen = int(self.phy[name].value)
                if seen != sent[name]:
                    self.errors.append(f"cycle {cycle}: phy_dfi_{name} {seen:#x}, "
                                       f"sent {sent[name]:#x} a cycle earlier")
            for name, _ in TO_CTL:
                seen = int(self.ctl[name].value)
                if seen != returned[name]:
                    self.errors.append(f"cycle {cycle}: ctl_dfi_{name} {seen:#x}, "
                                       f"sent {returned[name]:#x} a cycle earlier")
            self.compared += 1
        return self.errors


@cocotb.test()
async def passthrough_random(dut):
    """Every DFI signal at full rate with random values: each output equals its
    input one cycle earlier, in both directions, in every cycle."""
    env = TrnEnv(dut, models=False)
    await env.reset()
    bench = PassThroughBench(dut, env.seed)
    errors = await bench.run(3000)
    problems = errors[:20]
    check(bench.compared > 2900, problems, f"only {bench.compared} cycles compared")
    proto = await env.read("PROTO_ERR")
    status = await env.status()
    check(status.state == STATE_IDLE and not status.owned, problems, f"status {status}")
    dut._log.info("pass-through: %d cycles compared, %d mismatches, PROTO_ERR %d",
                  bench.compared, len(errors), proto)
    report(env, problems, dut._log)



# ============================================================================
# Hand-over
# ============================================================================
async def mission(env, cycles, problems, what):
    """Random mission traffic for some cycles, then drain it and check it."""
    env.ctl.traffic = True
    await env.cycles(cycles)
    env.ctl.traffic = False
    for _ in range(400):
        if not env.ctl.expected and not env.ctl.schedule:
            break
        await env.cycles(4)
    check(not env.ctl.expected, problems, f"{what}: {len(env.ctl.expected)} reads never returned")
    check(env.ctl.read_errors == 0, problems, f"{what}: {env.ctl.read_errors} read errors")


async def update_monitor(dut, problems, counts):
    """init, ctrlupd and phyupd pass one cycle each way in every state,
    including while the block owns the DFI."""
    pairs = (("ctl_dfi_init_start", "phy_dfi_init_start"),
             ("ctl_dfi_ctrlupd_req", "phy_dfi_ctrlupd_req"),
             ("ctl_dfi_ctrlupd_type", "phy_dfi_ctrlupd_type"),
             ("ctl_dfi_phyupd_ack", "phy_dfi_phyupd_ack"),
             ("phy_dfi_init_complete", "ctl_dfi_init_complete"),
             ("phy_dfi_ctrlupd_ack", "ctl_dfi_ctrlupd_ack"),
             ("phy_dfi_phyupd_req", "ctl_dfi_phyupd_req"),
             ("phy_dfi_phyupd_type", "ctl_dfi_phyupd_type"))
    handles = [(getattr(dut, a), getattr(dut, b), a, b) for a, b in pairs]
    previous = None
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        now = [(int(a.value), int(b.value)) for a, b, _, _ in handles]
        if previous is not None:
            for (source, _), (_, sink), (_, _, name_a, name_b) in zip(previous, now, handles):
                if source != sink and len(problems) < 20:
                    problems.append(f"{name_b} {sink} a cycle after {name_a} {source}")
        counts[0] += 1
        counts[1] += int(dut.ctl_dfi_phymstr_ack.value)
        previous = now


async def training_handover(dut, timing=None, drain_ops=4, steps=0x02, write_last=False):
    """A short run taken over from live mission traffic."""
    env = TrnEnv(dut, timing=timing, watchdog=400_000)
    env.in_flight = (0, 0)
    await env.reset()
    await env.program_timing()
    await short_run_setup(env, steps=steps)
    problems = []
    counts = [0, 0]
    env.ctl.ctrlupd_period = 53
    for cycle in range(100, 20_000, 71):
        env.phy.request_update(cycle, cycle & 3)
    cocotb.start_soon(update_monitor(dut, problems, counts))
    env.ctl.drain_ops = drain_ops
    env.ctl.drain_write_last = write_last
    env.ctl.traffic = True
    await env.cycles(300)
    issued_before = env.ctl.reads_issued
    await env.start()
    status = await env.wait_end(300_000)
    check(status.state == STATE_DONE, problems, f"run ended {status}")
    from trn_ctl import Transaction
    for key in env.ctl.drain_writes:
        env.ctl.queue.appendleft(Transaction(False, *key))
    await mission(env, 1500, problems, "after the hand-back")
    check(len(env.ctl.grants) == 1 and len(env.ctl.handbacks) == 1, problems,
          f"grants {env.ctl.grants}, hand-backs {env.ctl.handbacks}")
    proto = await env.read("PROTO_ERR")
    check(proto == 0, problems, f"PROTO_ERR {proto}")
    dut._log.info("reads issued %d before START, %d in all, %d returned; grant in cycle %s; "
                  "%d DRAM commands; run %s", issued_before, env.ctl.reads_issued,
                  env.ctl.reads_returned, env.ctl.grants, env.core.count["commands"], status)
    check(env.ctl.reads_returned == env.ctl.reads_issued, problems,
          f"{env.ctl.reads_returned} returns for {env.ctl.reads_issued} controller reads")
    dut._log.info("update interfaces: %d ctrlupd and %d phyupd handshakes, %d cycles "
                  "compared, %d with the ack high", env.ctl.ctrlupd_count, env.ctl.phyupd_count,
                  counts[0], counts[1])
    check(env.ctl.ctrlupd_count > 5 and env.ctl.phyupd_count > 5, problems,
          "too few update handshakes")
    if env.ctl.grants:
        grant = env.ctl.grants[0]
        reads = sum(1 for issued, returned in env.ctl.read_log if issued <= grant < returned)
        writes = sum(1 for cycle in env.ctl.write_enable_cycles if cycle > grant and
                     cycle < env.ctl.handbacks[0])
        env.in_flight = (reads, writes)
        dut._log.info("at the grant: %d controller reads in flight, %d controller write "
                      "enable cycles after the ack", reads, writes)
    return env, problems


@cocotb.test()
async def handover_traffic(dut):
    """Controller reads and writes run up to the grant: their data returns to
    the controller, the trainer's reads never reach it, and traffic resumes
    error-free after the hand-back."""
    env, problems = await training_handover(dut)
    check(env.in_flight[0] >= 1, problems, "no controller read in flight at the grant")
    report(env, problems, dut._log)


@cocotb.test()
async def handover_writes_in_flight(dut):
    """With a write latency of 60 CK the controller's last write data is still
    owed at the grant, so the write-data path switches after it."""
    timing = Timing(t_phy_wrlat=60)
    env, problems = await training_handover(dut, timing=timing, drain_ops=3, write_last=True)
    check(env.in_flight[1] >= 1, problems, "no controller write enable after the grant")
    report(env, problems, dut._log)


@cocotb.test()
async def handover_read_in_flight(dut):
    """With TRDDATA_EN of 44 CK the controller's last read enables come after
    the grant, and the block's first MPR read must not meet them."""
    timing = Timing(t_rddata_en=44, cl=46)
    env, problems = await training_handover(dut, timing=timing, drain_ops=8)
    check(env.in_flight[0] >= 1, problems, "no controller read in flight at the grant")
    report(env, problems, dut._log)


@cocotb.test()
async def grant_refused(dut):
    """A controller that never acks: NO_GRANT with its interrupt, nothing sent
    to the DRAM by the block, mission traffic untouched."""
    env = TrnEnv(dut, watchdog=100_000)
    await env.reset()
    await short_run_setup(env)
    await env.write("GRANT", 200)
    problems = []
    env.ctl.grant_mode = GRANT_REFUSE
    env.ctl.traffic = True
    before = await env.status()
    await env.start()

    # while BUSY: L registers and START refused, tracking registers written
    status = await env.status()
    check(status.busy and status.training == 1, problems, f"after START: {status}")
    for name in ("SWEEP", "STEPS", "TIMING0", "MR3", "RANKS"):
        _, error, _ = await env.access(name, 0x1)
        check(error, problems, f"write of {name} while BUSY accepted")
    _, error, _ = await env.access("CTRL", CTRL_START)
    check(error, problems, "START while BUSY accepted")
    _, error, _ = await env.access("TRACK_CTRL", 0x050505)
    data, _, _ = await env.access("TRACK_CTRL")
    check(not error and data == 0x050505, problems,
          f"TRACK_CTRL while BUSY: error {error}, read {data:#x}")
    await env.access("TRACK_CTRL", RESET["TRACK_CTRL"][0])
    await env.access("CODE_SEL", 0 | 2 << 8 | 0 << 12)
    _, error, _ = await env.access("CODE_DATA", 40)
    check(error, problems, "override of a rank being trained accepted")
    sweep = await env.read("SWEEP")
    check(sweep == CI_SWEEP, problems, f"SWEEP changed by a refused write: {sweep:#x}")
    status = await env.wait_end(5000, poll=16)
    check(status.state == STATE_NO_GRANT, problems, f"run ended {status}")
    check(status.trackable == before.trackable, problems, "TRACKABLE changed by NO_GRANT")
    irq_status = await env.read("IRQ_STATUS")
    check(irq_status & IRQ_RUN_END_MASK == IRQ_NO_GRANT, problems, f"IRQ_STATUS {irq_status:#x}")
    check(int(dut.irq.value) == 1, problems, "irq low")
    request_cycles = len(env.ctl.requests)
    check(request_cycles == 1, problems, f"{request_cycles} requests seen")
    check(not env.ctl.grants, problems, "grant recorded")
    await mission(env, 800, problems, "after NO_GRANT")
    report(env, problems, dut._log)


IRQ_RUN_END_MASK = IRQ_DONE | IRQ_FAILED | IRQ_ABORTED | IRQ_NO_GRANT


@cocotb.test()
async def abort_before_grant(dut):
    """ABORT while the request waits for its ack withdraws it: ABORTED, and an
    ack that follows grants nothing. START with ABORT in one write starts
    nothing and is no error."""
    env = TrnEnv(dut, watchdog=100_000)
    await env.reset()
    await short_run_setup(env)
    problems = []
    _, error, _ = await env.access("CTRL", CTRL_START | CTRL_ABORT)
    status = await env.status()
    check(not error and status.state == STATE_IDLE and not status.busy, problems,
          f"START with ABORT: error {error}, {status}")
    if status.busy:
        # a run was started: end it so that the rest of the test still runs
        await env.abort()
        await env.wait_end(300_000)
        env.core.count["commands"] = 0
        env.ctl.grants = []

    env.ctl.grant_mode = GRANT_LATE
    env.ctl.ack_delay = 40
    await env.start()
    for _ in range(200):
        await env.cycles(1)
        if env.ctl.master == "refusing":
            break
    await env.cycles(30)
    await env.abort()
    status = await env.wait_end(2000, poll=4)
    check(status.state == STATE_ABORTED, problems, f"run ended {status}")
    irq_status = await env.read("IRQ_STATUS")
    check(irq_status & IRQ_RUN_END_MASK == IRQ_ABORTED, problems, f"IRQ_STATUS {irq_status:#x}")
    await env.cycles(80)
    status = await env.status()
    check(not status.owned and not env.ctl.grants, problems,
          f"late ack after ABORT took the DFI: {status}, grants {env.ctl.grants}")
    check(env.core.count["commands"] == 0, problems,
          f"{env.core.count['commands']} DRAM commands with no grant")
    report(env, problems, dut._log)


# ABORT around the ack: first-high cycles of the ack relative to the access
# cycle of the ABORT write. The untaken cases run first so that the request
# of the next case checks the wait for the held ack to fall.
ABORT_ACK_OFFSETS = (2, 3, -1, 0, 1)
ABORT_ACK_DEBT    = 2
ABORT_ACK_HOLD    = 40
ACK_NEVER         = 1 << 40
APB_WAITS         = 20
DRAM_COMMANDS     = {0b000: "MRS", 0b001: "REF", 0b010: "PRE", 0b100: "WR", 0b101: "RD",
                     0b111: "NOP", 0b110: "ZQ", 0b011: "RFU"}


class HandshakeLog:
    """phymstr_req, phymstr_ack, ABORT accesses and the commands the block
    itself sent to the PHY, by the cycle in which they are sampled."""

    def __init__(self, env):
        self.env = env
        self.cycle = 0
        self.req = {}
        self.ack = {}
        self.aborts = []
        self.commands = []
        self.dram_owed = {}
        cocotb.start_soon(self._run())

    @staticmethod
    def command_fields(dut, side):
        return tuple(int(getattr(dut, f"{side}_dfi_{name}").value)
                     for name in ("cs_n", "act_n", "address", "bank", "bg"))

    async def _run(self):
        dut = self.env.dut
        core = self.env.core
        controller_before = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            self.req[cycle] = int(dut.ctl_dfi_phymstr_req.value)
            self.ack[cycle] = int(dut.ctl_dfi_phymstr_ack.value)
            self.dram_owed[cycle] = core.debt(core.ranks[0], core.cycle * PHASES)
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and \
                    int(dut.apb_pready.value) and int(dut.apb_pwrite.value) and \
                    int(dut.apb_paddr.value) == REG["CTRL"] and \
                    int(dut.apb_pwdata.value) & CTRL_ABORT:
                self.aborts.append(cycle)

            # a PHY command that is not the controller's of the cycle before
            phy = self.command_fields(dut, "phy")
            if phy[0] != 0xFFFF and phy != controller_before:
                cs_n, act_n, address, _, _ = phy
                for phase in range(PHASES):
                    select = ~(cs_n >> (phase * 4)) & 0xF
                    if not select:
                        continue
                    field = address >> (phase * ADDR_W) & 0x1FFFF
                    kind = "ACT" if not act_n >> phase & 1 else DRAM_COMMANDS[field >> 14 & 7]
                    if kind == "PRE" and field >> 10 & 1:
                        kind = "PREA"
                    self.commands.append((cycle, select, kind))
            controller_before = self.command_fields(dut, "ctl")

    def first_high(self, signal, start):
        cycle = start
        while cycle <= self.cycle and not signal.get(cycle):
            cycle += 1
        return cycle if cycle <= self.cycle else None

    def first_low(self, signal, start):
        cycle = start
        while cycle <= self.cycle and signal.get(cycle):
            cycle += 1
        return cycle if cycle <= self.cycle else None


async def abort_write_planned(env, log, offset):
    """ABORT written on the pins so that its access cycle is four cycles on,
    with the controller model's ack set to be first sampled high `offset`
    cycles from that access cycle. Returns the planned access cycle."""
    dut = env.dut
    await FallingEdge(dut.clk)
    access = log.cycle + 4
    env.ctl.ack_at = env.ctl.cycle + 3 + offset
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_paddr.value = REG["CTRL"]
    dut.apb_pwrite.value = 1
    dut.apb_pwdata.value = CTRL_ABORT
    dut.apb_penable.value = 0
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    written = len(log.aborts)
    for _ in range(APB_WAITS):
        await FallingEdge(dut.clk)
        if len(log.aborts) > written:
            break
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    return access


async def wait_until(env, condition, limit, what, problems):
    for _ in range(limit):
        if condition():
            return True
        await RisingEdge(env.dut.clk)
    problems.append(f"{what} not seen in {limit} cycles")
    return False


@cocotb.test()
async def abort_ack_sweep(dut):
    """ABORT written while the ack arrives: an ack first sampled high before
    the cycle of the abort (two cycles after the write's access cycle) grants,
    and the run pays its refresh debt, precharges and hands back. An ack first
    high in that cycle or later grants nothing, sends no command, and the next
    request waits for it to fall. Every case ends ABORTED."""
    env = TrnEnv(dut, initial_debt=ABORT_ACK_DEBT, postpone=ABORT_ACK_DEBT, watchdog=200_000)
    await env.reset()
    await env.program_timing()
    await short_run_setup(env, steps=0x01)
    await env.write("REFRESH", 8 | ABORT_ACK_DEBT << 4)
    env.ctl.grant_postponed = ABORT_ACK_DEBT
    env.ctl.untaken_hold = ABORT_ACK_HOLD
    env.ctl.ack_delay = ACK_NEVER
    interval = -(-env.timing.t_refi // PHASES)
    log = HandshakeLog(env)
    problems = []

    await env.start()
    for index, offset in enumerate(ABORT_ACK_OFFSETS):
        case = f"ack at a{offset:+d}"
        granted = offset < 2
        begin = log.cycle
        untaken_before = len(env.ctl.untaken)
        if not await wait_until(env, lambda: env.ctl.master == "drain" and
                                env.ctl.ack_at is not None, 5000, f"{case}: controller drained",
                                problems):
            break
        requested = log.first_high(log.req, begin - 1)
        owed_before = env.ctl.debt[0]

        access = await abort_write_planned(env, log, offset)
        if not await wait_until(env, lambda: int(dut.irq.value), 5000, f"{case}: run end",
                                problems):
            break
        end = log.cycle
        status = await env.status()
        irq_status = await env.read("IRQ_STATUS")

        # cycles of the case
        seen = log.aborts[-1] if log.aborts else None
        ack = log.first_high(log.ack, requested)
        if seen != access or ack is None or ack - access != offset:
            problems.append(f"{case}: access cycle {seen} (planned {access}), ack first high "
                            f"in {ack}, not at the planned offset")
            continue
        commands = [entry for entry in log.commands if begin <= entry[0] <= end]
        check(status.state == STATE_ABORTED and not status.busy, problems,
              f"{case}: run ended {status}")
        check(irq_status & IRQ_RUN_END_MASK == IRQ_ABORTED, problems,
              f"{case}: IRQ_STATUS {irq_status:#x}")
        check(status.trackable & 1 == 0, problems, f"{case}: rank 0 trackable after ABORTED")

        if granted:
            # grant: the debt paid, PREA, then the hand-back
            handback = log.first_low(log.req, ack)
            check(log.req[ack] and log.req.get(ack + 1), problems,
                  f"{case}: phymstr_req low in the grant cycle {ack} or the cycle after")
            kinds = [kind for _, _, kind in commands]
            refreshes = kinds.count("REF")
            expected = ABORT_ACK_DEBT + (handback - ack) // interval
            dut._log.info("%s: grant in cycle %d, hand-back in %d, commands %s", case, ack,
                          handback, kinds)
            check(handback - ack < interval, problems,
                  f"{case}: {handback - ack} cycles from the grant to the hand-back")
            check(refreshes == expected, problems,
                  f"{case}: {refreshes} REF from the grant to the hand-back, expected {expected}")
            check(set(kinds) <= {"REF", "PREA", "PRE"}, problems, f"{case}: commands {kinds}")
            last_ref = max((i for i, kind in enumerate(kinds) if kind == "REF"), default=-1)
            check("PREA" in kinds[last_ref + 1:], problems,
                  f"{case}: no PREA after the debt was paid: {kinds}")
            check(all(ack < cycle < handback for cycle, _, _ in commands), problems,
                  f"{case}: command outside the grant")
            owed_grant = log.dram_owed[ack]
            owed_back = log.dram_owed[handback]
            check(owed_back <= owed_before - ABORT_ACK_DEBT + 1, problems,
                  f"{case}: DRAM owes {owed_back} at the hand-back, the controller acked with "
                  f"{owed_before} postponed and GRANT_DEBT {ABORT_ACK_DEBT}")
            check(owed_grant - owed_back >= ABORT_ACK_DEBT - 1, problems,
                  f"{case}: DRAM owed {owed_grant} at the grant and {owed_back} at the hand-back")
            check(len(env.ctl.untaken) == untaken_before, problems,
                  f"{case}: the controller read the grant as not taken")
        else:
            # no grant: the request falls in the cycle after the abort
            abort_cycle = access + 2
            dut._log.info("%s: request up to cycle %d, ack first high in %d, commands %s", case,
                          log.first_low(log.req, ack) - 1, ack, commands)
            check(log.req.get(abort_cycle) == 1 and log.req.get(abort_cycle + 1) == 0, problems,
                  f"{case}: phymstr_req {log.req.get(abort_cycle)} in the cycle of the abort, "
                  f"{log.req.get(abort_cycle + 1)} in the next")
            check(not commands, problems, f"{case}: block commands {commands[:8]}")
            check(len(env.ctl.untaken) == untaken_before + 1, problems,
                  f"{case}: the controller could not tell that the grant was not taken")
            check(env.ctl.debt[0] >= owed_before, problems,
                  f"{case}: controller owes {env.ctl.debt[0]}, {owed_before} at the ack")

        if index + 1 == len(ABORT_ACK_OFFSETS):
            break
        await env.start()
        if not granted:
            # the next request waits for the held ack to fall
            await wait_until(env, lambda: log.first_high(log.req, end + 1) is not None,
                             5000, f"{case}: next request", problems)
            held_end = log.first_low(log.ack, ack)
            raised = log.first_high(log.req, end + 1)
            dut._log.info("%s: ack held high to cycle %s, next request in %s", case,
                          held_end and held_end - 1, raised)
            check(held_end is not None and raised is not None and raised > held_end,
                  problems, f"{case}: next request in cycle {raised}, ack held high until "
                  f"{held_end}")
    await env.cycles(100)
    env.core.check_refresh(env.cycle)
    report(env, problems, dut._log)


@cocotb.test()
async def grant_limit_boundary(dut):
    """An ack in the last counted cycle of GRANT.LIMIT grants; one in the
    cycle after is a late ack and grants nothing."""
    env = TrnEnv(dut, watchdog=300_000)
    await env.reset()
    await short_run_setup(env, steps=0x02)
    limit = 40
    await env.write("GRANT", limit)
    problems = []
    env.ctl.grant_mode = GRANT_REFUSE

    for offset, granted in ((limit - 1, True), (limit, False)):
        # DUT cycle numbers from values seen after each edge
        cycle = 0
        first = None
        await env.start()
        ack_cycle = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            request = int(dut.ctl_dfi_phymstr_req.value)
            if request and first is None:
                first = cycle
            owned = int(dut.ctl_dfi_phymstr_ack.value)
            await FallingEdge(dut.clk)
            if first is not None and ack_cycle is None and cycle == first + offset:
                dut.ctl_dfi_phymstr_ack.value = 1
                ack_cycle = cycle
            elif ack_cycle is not None and owned and not request and cycle > ack_cycle + 1:
                dut.ctl_dfi_phymstr_ack.value = 0
                break
            if first is not None and cycle > first + 200_000:
                break
        status = await env.wait_end(200_000)
        want = STATE_DONE if granted else STATE_NO_GRANT
        check(status.state == want, problems,
              f"ack {offset} cycles after the request rose (limit {limit}): run ended "
              f"{status}, expected {'DONE' if granted else 'NO_GRANT'}")
        dut.ctl_dfi_phymstr_ack.value = 0
        env.ctl.driven.pop("phymstr_ack", None)
        await env.cycles(10)
    report(env, problems, dut._log)


@cocotb.test()
async def grant_late_ack(dut):
    """An ack that comes after the request was withdrawn grants nothing, and
    the next request waits for the ack to fall, then runs normally."""
    env = TrnEnv(dut, watchdog=200_000)
    await env.reset()
    await short_run_setup(env, steps=0x02)
    await env.write("GRANT", 100)
    problems = []
    env.ctl.grant_mode = GRANT_LATE
    env.ctl.ack_delay = 60
    await env.start()
    for _ in range(400):
        await env.cycles(1)
        if env.ctl.master == "late":
            break
    late_seen = env.cycle
    await env.cycles(4)
    status = await env.status()
    dut._log.info("late ack raised in cycle %d, status %s, grants %s", late_seen, status,
                  env.ctl.grants)
    check(not status.owned, problems, f"late ack took the DFI: {status}")
    status = await env.wait_end(5000, poll=8)
    check(status.state == STATE_NO_GRANT, problems, f"first run ended {status}")
    await env.cycles(4)
    check(not (await env.status()).owned, problems, "OWNED set by a late ack")

    # second run while the late ack is still high
    env.ctl.grant_mode = "ack"
    env.ctl.ack_delay = 0
    await env.start()
    await env.cycles(2)
    check(env.ctl.master in ("late", "idle"), problems, f"controller state {env.ctl.master}")
    status = await env.wait_end(200_000)
    check(status.state == STATE_DONE, problems, f"second run ended {status}")
    check(len(env.ctl.grants) == 1, problems, f"grants {env.ctl.grants}")
    if len(env.ctl.requests) >= 2 and env.ctl.late_until:
        check(env.ctl.requests[1] > env.ctl.late_until, problems,
              f"second request in cycle {env.ctl.requests[1]} while the late ack was high "
              f"until {env.ctl.late_until}")
    report(env, problems, dut._log)


@cocotb.test()
async def protocol_command_dropped(dut):
    """A controller command, and later a write data enable, while the block
    owns the DFI are dropped, each counted in PROTO_ERR, and raise IRQ
    PROTOCOL. A forwarded write enable would be a burst with no WR at the
    DRAM model."""
    env = TrnEnv(dut, watchdog=300_000)
    await env.reset()
    await short_run_setup(env, steps=0x02)
    problems = []
    marker = 0x1ABCD
    seen = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            cs = int(dut.phy_dfi_cs_n.value)
            if cs != 0xFFFF:
                address = int(dut.phy_dfi_address.value)
                for phase in range(4):
                    if (address >> (17 * phase)) & 0x1FFFF == marker and \
                            (cs >> (4 * phase)) & 0xF != 0xF:
                        seen.append(env.cycle)
    cocotb.start_soon(watch())

    await env.start()
    for _ in range(4000):
        await env.cycles(1)
        if env.ctl.master == "owned":
            break
    env.ctl.rogue = (env.cycle + 50, "ACT", 0, 1, marker)
    await env.cycles(120)
    check(env.ctl.rogue_done, problems, "rogue command not driven")
    proto = await env.read("PROTO_ERR")
    check(proto == 1, problems, f"PROTO_ERR {proto} after the command, expected 1")

    # a write data enable after the write switch is dropped the same way
    env.ctl.rogue = (env.cycle + 20, "WRDATA", 0, 0, 0)
    await env.cycles(60)
    check(len(env.ctl.rogue_done) == 2, problems, "rogue write enable not driven")
    check(env.ctl.master == "owned", problems, "run handed back before the write enable")
    proto = await env.read("PROTO_ERR")
    irq_status = await env.read("IRQ_STATUS")
    check(proto == 2, problems, f"PROTO_ERR {proto} after the write enable, expected 2")
    check(irq_status & IRQ_PROTOCOL, problems, f"IRQ_STATUS {irq_status:#x} without PROTOCOL")
    await env.cycles(2)
    check(int(dut.irq.value) == 1, problems, "irq low after a protocol error")
    check(not seen, problems, f"dropped command reached the PHY in cycles {seen}")
    status = await env.wait_end(300_000)
    check(status.state == STATE_DONE, problems, f"run ended {status}")
    await env.write("PROTO_ERR", 0)
    proto = await env.read("PROTO_ERR")
    check(proto == 0, problems, f"PROTO_ERR {proto} after its clearing write")
    report(env, problems, dut._log)


# ============================================================================
# Abort in each step
# ============================================================================
async def abort_in_step(dut, step):
    env = TrnEnv(dut, initial_codes="trained", watchdog=600_000)
    await env.reset()
    await env.program_timing()
    await short_run_setup(env, steps=0x7F)
    problems = []

    # software loads the good codes first, so the master copy and the PHY hold them
    good = env.skews.trained_codes(0)
    await env.load_codes(0, good)
    await env.cycles(40)
    env.ctl.traffic = True
    await env.cycles(200)
    await env.start()
    await env.cycles(2)
    env.ctl.traffic = False
    await env.wait_step(0, step, 400_000)
    await env.cycles(env.core.rng.randrange(20, 200))
    await env.abort()
    status = await env.wait_end(50_000, poll=16)
    check(status.state == STATE_ABORTED, problems, f"run ended {status}")
    check(status.trackable & 1 == 0, problems, "rank 0 trackable after ABORTED")
    irq_status = await env.read("IRQ_STATUS")
    check(irq_status & IRQ_RUN_END_MASK == IRQ_ABORTED, problems, f"IRQ_STATUS {irq_status:#x}")
    await env.cycles(8)
    for text in env.core.restored():
        problems.append(f"DRAM after ABORT in {STEP_NAMES[step]}: {text}")
    check(env.ctl.master == "idle" and not status.owned, problems,
          f"DFI not handed back: controller {env.ctl.master}, {status}")

    # codes of an interrupted sweep stay as last transferred, so software
    # loads the good ones again before mission traffic
    await env.load_codes(0, good)
    await env.cycles(40)
    await mission(env, 2000, problems, f"after ABORT in {STEP_NAMES[step]}")
    dut._log.info("ABORT in %s: %s, %d controller reads after", STEP_NAMES[step], status,
                  env.ctl.reads_returned)
    report(env, problems, dut._log)


@cocotb.test()
async def abort_wl(dut):
    await abort_in_step(dut, 0)


@cocotb.test()
async def abort_gate(dut):
    await abort_in_step(dut, 1)


@cocotb.test()
async def abort_rd_eye(dut):
    await abort_in_step(dut, 2)


@cocotb.test()
async def abort_rd_vref(dut):
    await abort_in_step(dut, 3)


@cocotb.test()
async def abort_wl_cycle(dut):
    await abort_in_step(dut, 4)


@cocotb.test()
async def abort_wr_eye(dut):
    await abort_in_step(dut, 5)


@cocotb.test()
async def abort_wr_vref(dut):
    await abort_in_step(dut, 6)


# ============================================================================
# Block reset
# ============================================================================
@cocotb.test()
async def block_reset_traffic(dut):
    """Reset in mid-traffic: outputs in deselect while in reset and in the
    cycle it rises, registers at reset values, the controller's inputs pass
    again from the first cycle after, and an APB access there completes."""
    env = TrnEnv(dut, watchdog=100_000)
    await env.reset()
    problems = []
    await env.write("IRQ_ENABLE", 0xFF)
    await env.write("SWEEP", CI_SWEEP)
    good = env.skews.trained_codes(0)
    for kind, index in ((1, 4), (2, 0), (5, 71)):
        await env.write_code(0, kind, index, good[kind][index])
    env.ctl.traffic = True
    await env.cycles(500)

    # reset for 10 cycles, outputs checked in each cycle and the rising one
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    deselect = {"phy_dfi_cs_n": 0xFFFF, "phy_dfi_act_n": 0xF, "phy_dfi_cke": 0xFFFF,
                "phy_dfi_odt": 0, "phy_dfi_reset_n": 0xF, "phy_dfi_wrdata_en": 0,
                "phy_dfi_rddata_en": 0, "phy_dfi_init_start": 0, "phy_dfi_ctrlupd_req": 0,
                "phy_dfi_phyupd_ack": 0, "ctl_dfi_init_complete": 0,
                "ctl_dfi_rddata_valid": 0, "ctl_dfi_ctrlupd_ack": 0, "ctl_dfi_phyupd_req": 0,
                "ctl_dfi_phymstr_req": 0, "phy_code_valid": 0, "phy_wl_strobe": 0,
                "apb_pready": 0, "irq": 0}
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_paddr.value = REG["ID"]
    for cycle in range(11):
        await RisingEdge(dut.clk)
        if cycle == 10:
            dut.rst_n.value = 1
        await ReadOnly()
        if cycle >= 1:
            for name, want in deselect.items():
                value = int(getattr(dut, name).value)
                if value != want:
                    problems.append(f"reset cycle {cycle}: {name} {value:#x}, expected {want:#x}")
        await FallingEdge(dut.clk)
        if cycle == 0:
            dut.apb_penable.value = 1
        if cycle == 9:
            env.core.reset_state()
            env.ctl.reset_state()
            env.ctl.traffic = False
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
    # rst_n rose at the last edge; drive a command in the first cycle after it
    dut.ctl_dfi_cs_n.value = 0xFFFE
    dut.ctl_dfi_act_n.value = 0xE
    dut.ctl_dfi_address.value = 3
    dut.ctl_dfi_bank.value = 0
    dut.ctl_dfi_bg.value = 0
    dut.apb_psel.value = 1
    dut.apb_paddr.value = REG["ID"]
    dut.apb_pwrite.value = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    cs = int(dut.phy_dfi_cs_n.value)
    act = int(dut.phy_dfi_act_n.value)
    check(cs == 0xFFFE and act == 0xE, problems,
          f"first cycle after reset: PHY cs_n {cs:#x} act_n {act:#x}, expected the ACT")
    dut.ctl_dfi_cs_n.value = 0xFFFF
    dut.ctl_dfi_act_n.value = 0xF
    waits = 0
    while not int(dut.apb_pready.value) and waits < 100:
        await FallingEdge(dut.clk)
        waits += 1
    check(int(dut.apb_prdata.value) == 0x4F575401, problems,
          f"ID read after reset {int(dut.apb_prdata.value):#x} after {waits} waits")
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    env.ctl.driven = {}
    env.ctl.drive_idle()
    # the model's bank state forgets the ACT that was driven by hand
    await env.cycles(3)
    env.core.reset_state()
    env.ctl.reset_state()
    await env.cycles(60)

    for name in ("SWEEP", "IRQ_ENABLE", "STATUS", "PROTO_ERR"):
        value = await env.read(name)
        check(value == RESET[name][0], problems, f"{name} after reset {value:#x}")
    for kind, index in ((1, 4), (2, 0), (5, 71)):
        value = await env.read_code(0, kind, index)
        check(value == 0, problems, f"master copy kind {kind} index {index} after reset: {value}")
    await mission(env, 1500, problems, "after the block reset")
    report(env, problems, dut._log)


# ============================================================================
# Refresh while the block owns the DFI
# ============================================================================
async def refresh_run(dut, grant_debt, postponed, pull_in, ranks=(0,)):
    """A run through the write-leveling and MPR steps with a short tREFI, so
    that refreshes fall due inside the modes, under the DRAM model's refresh
    count and mode checks."""
    timing = Timing(t_refi=2400)
    skews = SkewSet(int(cocotb.RANDOM_SEED), ranks=len(ranks))
    env = TrnEnv(dut, timing=timing, skews=skews, ranks=ranks, initial_debt=postponed,
                 postpone=postponed, watchdog=600_000)
    await env.reset()
    await env.program_timing()
    mask = sum(1 << r for r in ranks)
    await short_run_setup(env, steps=0x1F)
    await env.write("RANKS", mask | mask << 4)
    await env.write("REFRESH", pull_in | grant_debt << 4)
    env.ctl.grant_postponed = postponed
    problems = []
    env.ctl.traffic = True
    await env.cycles(3000)
    await env.start()
    await env.cycles(2)
    env.ctl.traffic = False
    env.core.strict_apply = True
    status = await env.wait_end(150_000)
    env.core.strict_apply = False
    for rank in ranks:
        for byte, offset in enumerate(env.core.wl_offsets(rank)):
            if abs(offset) > 1:
                trace = [(c, code[byte], sample >> byte & 1)
                         for c, r, m, code, sample in env.core.wl_log if r == rank and m >> byte & 1]
                dut._log.info("rank %d byte %d fly-by %d, WL pulses (cycle, code, sample): %s",
                              rank, byte, env.skews.fly_by[rank][byte], trace)
                splits = [entry for entry in env.core.command_log]
        dut._log.info("rank %d: WL offsets %s, write sample offsets worst %d, read worst %d",
                      rank, env.core.wl_offsets(rank),
                      max(abs(v) for v in env.core.write_offsets(rank).values()),
                      max(abs(v) for v in env.core.read_offsets(rank).values()))
    check(status.state == STATE_DONE, problems, f"run ended {status}")
    if status.state == STATE_FAILED:
        for rank in ranks:
            for step in range(7):
                bits, fail_bytes = await env.read_fail(rank, step)
                if bits or fail_bytes:
                    problems.append(f"rank {rank} {STEP_NAMES[step]} fail bits {bits:#x} "
                                    f"bytes {fail_bytes:#x}")
                if step in (3, 6) and bits:
                    codes = env.core.settled_codes(rank)
                    write = step == 6
                    recorded = await env.read_edges(rank, write=write)
                    for bit in range(72):
                        if bits >> bit & 1:
                            byte = bit // 8
                            if write:
                                half = env.skews.half_width(
                                    env.skews.write_half[rank][bit], env.core.ranks[rank].vref_dq,
                                    env.skews.write_vref_optimum[rank])
                                center = env.skews.write_center[rank][bit]
                            else:
                                half = env.skews.half_width(
                                    env.skews.read_half[rank][bit], codes[4][byte],
                                    env.skews.read_vref_optimum[rank][byte])
                                center = env.skews.read_center[rank][bit]
                            dut._log.info("rank %d bit %d failed %s: model eye %d +- %d, edges %s",
                                          rank, bit, STEP_NAMES[step], center, half,
                                          recorded[bit])
                if step == 0 and fail_bytes:
                    for byte in range(9):
                        if fail_bytes >> byte & 1:
                            trace = [(c, code[byte], sample >> byte & 1)
                                     for c, r, m, code, sample in env.core.wl_log
                                     if r == rank and m >> byte & 1]
                            dut._log.info("rank %d byte %d fly-by %d, WL pulses (cycle, code, "
                                          "sample): %s", rank, byte,
                                          env.skews.fly_by[rank][byte], trace)
    refreshes = env.core.count["refreshes"]
    for rank in ranks:
        state = env.core.ranks[rank]
        dut._log.info("rank %d: refreshes owed by the model's grid between %d and %d",
                      rank, state.best_debt, state.worst_debt)
    cycles = await env.read("CYCLES")
    dut._log.info("G %d, P %d, PULL_IN %d: %d cycles, %d REF in all", grant_debt, postponed,
                  pull_in, cycles, refreshes)
    check(cycles > 4 * timing.t_refi // 4, problems,
          f"run of {cycles} cycles is under four refresh intervals")
    await mission(env, 1500, problems, "after the hand-back")
    env.core.check_refresh(env.cycle)
    report(env, problems, dut._log)


@cocotb.test()
async def refresh_grant_debt(dut):
    """Controller acks with eight refreshes postponed, GRANT_DEBT 8."""
    await refresh_run(dut, grant_debt=8, postponed=8, pull_in=8)


@cocotb.test()
async def refresh_grant_no_postponed(dut):
    """Controller acks with none postponed, GRANT_DEBT 8: the grant payment is
    a pull-in of eight, so no more may be pulled in before the modes."""
    await refresh_run(dut, grant_debt=8, postponed=0, pull_in=8)


@cocotb.test()
async def refresh_pull_in(dut):
    """GRANT_DEBT 0 and PULL_IN 8: eight pulled in before each mode, split at
    a debt of -1."""
    await refresh_run(dut, grant_debt=0, postponed=0, pull_in=8)


@cocotb.test()
async def refresh_two_ranks(dut):
    """Two ranks, refresh due during write leveling of rank 1."""
    await refresh_run(dut, grant_debt=4, postponed=2, pull_in=4, ranks=(0, 1))


@cocotb.test()
async def block_reset_owned(dut):
    """Reset while a run owns the DFI: the run is lost (STATE IDLE), the request
    falls, and the controller's command passes in the first cycle after."""
    env = TrnEnv(dut, watchdog=200_000)
    await env.reset()
    await short_run_setup(env, steps=0x7F)
    problems = []
    await env.start()
    await env.wait_step(0, 2, 100_000)
    check(env.ctl.master == "owned", problems, f"controller state {env.ctl.master} in RD_EYE")

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await ReadOnly()
    check(int(dut.ctl_dfi_phymstr_req.value) == 0, problems, "phymstr_req high in reset")
    check(int(dut.phy_dfi_cs_n.value) == 0xFFFF, problems, "PHY cs_n not deselect in reset")
    await FallingEdge(dut.clk)
    # the controller, PHY and DRAM are re-initialized with the block
    env.core.reset_state(dram=True)
    env.ctl.reset_state()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.ctl_dfi_cs_n.value = 0xFFFE
    dut.ctl_dfi_act_n.value = 0xE
    dut.ctl_dfi_address.value = 2
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    cs = int(dut.phy_dfi_cs_n.value)
    check(cs == 0xFFFE, problems, f"first cycle after reset: PHY cs_n {cs:#x}")
    env.ctl.driven = {}
    env.ctl.drive_idle()
    await env.cycles(3)
    env.core.reset_state()
    env.ctl.reset_state()
    await env.cycles(70)
    status = await env.status()
    check(status.state == STATE_IDLE and not status.busy and not status.owned, problems,
          f"after reset in a run: {status}")
    check(int(dut.ctl_dfi_phymstr_req.value) == 0, problems, "phymstr_req high after reset")

    # the run left sweep codes in the PHY, so software loads good ones
    await env.load_codes(0, env.skews.trained_codes(0))
    await env.cycles(40)
    await mission(env, 1500, problems, "after the reset in a run")
    report(env, problems, dut._log)


# Cycles after the grant from which a one-cycle reset waits for a result
SHORT_RESET_OFFSETS = (1, 3, 10, 30, 90, 250, 600, 1100, 1700, 2300, 3000)
ONE_BURST_SWEEP     = sweep_value(n=1, vote_limit=0, coarse=5, scan=2, eye=1)


@cocotb.test()
async def block_reset_one_cycle(dut):
    """One-cycle resets in runs of one rank with N = 1 and a random set of
    steps, each taken in the first cycle from 1 to 3,000 cycles after the
    grant in which the eye unit takes a result, with the controller, PHY and
    DRAM re-initialized with the block. Each run is lost, and a run of every
    step afterwards trains the rank."""
    env = TrnEnv(dut, watchdog=1_500_000)
    await env.reset()
    await env.program_timing()
    problems = []
    rng = random.Random(env.seed)
    taken = dut.u_eye.result_taken
    landed = 0

    for offset in SHORT_RESET_OFFSETS:
        steps = rng.randrange(1, 0x80)
        await short_run_setup(env, steps=steps, sweep=ONE_BURST_SWEEP)
        grants = len(env.ctl.grants)
        await env.start()
        for _ in range(20_000):
            if len(env.ctl.grants) > grants:
                break
            await RisingEdge(dut.clk)
        check(len(env.ctl.grants) > grants, problems, f"offset {offset}: no grant")
        await env.cycles(offset)

        # the reset is sampled at the edge that ends a cycle with a result
        counting = False
        for _ in range(20_000):
            await FallingEdge(dut.clk)
            counting = int(taken.value) != 0
            if counting or env.ctl.master != "owned":
                break
        landed += counting
        dut.rst_n.value = 0
        env.core.reset_state(dram=True)
        env.ctl.reset_state()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await env.cycles(70)

        status = await env.status()
        dut._log.info("offset %d, steps %#04x: reset %s results, then %s", offset, steps,
                      "with" if counting else "without", status)
        check(status.state == STATE_IDLE and not status.busy and not status.owned, problems,
              f"offset {offset}: after the one-cycle reset {status}")
        check(int(dut.ctl_dfi_phymstr_req.value) == 0, problems,
              f"offset {offset}: phymstr_req high after the reset")
    check(landed >= len(SHORT_RESET_OFFSETS) - 2, problems,
          f"only {landed} of {len(SHORT_RESET_OFFSETS)} resets met a result")

    # every step from the codes the lost runs left in the PHY
    await env.program_timing()
    await setup_training(env, sweep=TRAIN_SWEEP, rd_vref=TRAIN_RD_VREF, wr_vref=TRAIN_WR_VREF)
    status, cycles, own = await run_training(env, problems)
    found = await masks(env, 0)
    check(not found, problems, f"fail masks set after the resets: {found}")
    accuracy(env, 0, problems)
    for text in env.core.restored({0: env.core.ranks[0].mr[6] & 0x7F}):
        problems.append(f"DRAM after the run: {text}")
    await mission_traffic(env, problems, what="after the one-cycle resets", fresh=True)
    report(env, problems, dut._log)


# ============================================================================
# Interrupt status kept by other accesses
# ============================================================================
async def read_driving_pwdata(env, name, pwdata):
    """An APB read with PWDATA held at a value, which a read must ignore."""
    dut = env.dut
    if not env.apb.idle:
        await env.apb.wait()
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_paddr.value = REG[name]
    dut.apb_pwrite.value = 0
    dut.apb_pwdata.value = pwdata
    dut.apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    while not int(dut.apb_pready.value):
        await FallingEdge(dut.clk)
    data = int(dut.apb_prdata.value)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    await env.cycles(4)
    dut.apb_pwdata.value = 0
    return data


@cocotb.test()
async def irq_status_other_access(dut):
    """A set IRQ_STATUS bit is cleared only by writing one to it in IRQ_STATUS:
    writes of ones to other registers, reads of IRQ_STATUS with PWDATA high
    and a W1C of the other bits leave it set."""
    env = TrnEnv(dut)
    await env.reset()
    problems = []
    await env.access("IRQ_ENABLE", IRQ_NO_GRANT)
    await env.access("RANKS", 0x011)
    await env.access("GRANT", 4)
    env.ctl.grant_mode = GRANT_REFUSE
    await env.start()
    status = await env.wait_end(2000, poll=8)
    check(status.state == STATE_NO_GRANT, problems, f"refused run ended {status}")
    data, _, _ = await env.access("IRQ_STATUS")
    check(data == IRQ_NO_GRANT, problems, f"IRQ_STATUS {data:#x} after the refused run")

    # writes of all ones elsewhere, accepted and refused
    for name in ("IRQ_ENABLE", "PROTO_ERR", "CODE_SEL", "ID", "STATUS"):
        await env.access(name, 0xFFFFFFFF)
        await env.cycles(2)
        data, _, _ = await env.access("IRQ_STATUS")
        check(data == IRQ_NO_GRANT, problems, f"IRQ_STATUS {data:#x} after a write to {name}")
    await env.access("IRQ_ENABLE", IRQ_NO_GRANT)
    await env.access("CODE_SEL", RESET["CODE_SEL"][0])

    # reads of IRQ_STATUS with PWDATA high
    for _ in range(2):
        data = await read_driving_pwdata(env, "IRQ_STATUS", 0xFFFFFFFF)
        check(data == IRQ_NO_GRANT, problems, f"IRQ_STATUS read {data:#x} with PWDATA high")
    data, _, _ = await env.access("IRQ_STATUS")
    check(data == IRQ_NO_GRANT, problems, f"IRQ_STATUS {data:#x} after reads with PWDATA high")

    # W1C of the other bits only
    await env.access("IRQ_STATUS", 0xFF & ~IRQ_NO_GRANT)
    data, _, _ = await env.access("IRQ_STATUS")
    check(data == IRQ_NO_GRANT, problems, f"IRQ_STATUS {data:#x} after W1C of the other bits")
    await env.cycles(2)
    check(int(dut.irq.value) == 1, problems, "irq low with NO_GRANT set and enabled")

    await env.access("IRQ_STATUS", IRQ_NO_GRANT)
    data, _, _ = await env.access("IRQ_STATUS")
    check(data == 0, problems, f"IRQ_STATUS {data:#x} after W1C of NO_GRANT")
    await env.cycles(2)
    check(int(dut.irq.value) == 0, problems, "irq high after W1C of NO_GRANT")
    report(env, problems, dut._log)
