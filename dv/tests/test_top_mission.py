# =============================================================================
# test_top_mission.py : ow_top mission ports, modes, errors and wait bound
# =============================================================================

import logging

import cocotb
from cocotb.triggers import ClockCycles

from axi_checkers import (DECERR, INCR, MODE_OFFLINE, MODE_ONLINE, SLVERR, MissionBench, offline_run,
                          open_window_run, sample)
from top_env import TopEnv

log = logging.getLogger("cocotb.mission")
log.setLevel(logging.INFO)

MODE = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
PORT_WEIGHT = 0x0A0
STRAY_COUNT = 0x0E0
READ_ERR_COUNT = 0x0CC
CTRL = 0x004

START = 1 << 0
ABORT = 1 << 1
SOFT_RESET = 1 << 2
IRQ_FATAL = 1 << 2

STATE_IDLE = 0
STATE_DRAIN = 1
STATE_RUNNING = 2
STATE_DONE = 4
STATE_ABORTED = 5
STATE_PROG_ERROR = 6
STATE_FATAL = 7
ERROR_STRAY = 7


def pause(cycles):
    return (4 << 60) | cycles


FAST_ROW = 1


def element(range_sel=0, ops="r", fast=0):
    word = (1 << 60) | (len(ops) << 8) | (fast << 3) | range_sel
    for index, op in enumerate(ops):
        if op == "w":
            word |= 1 << (11 + 2 * index)
    return word


def loop(last, count):
    return (2 << 60) | (count << 16) | last


END = 0


# -----------------------------------------------------------------------------
# Bring-up
# -----------------------------------------------------------------------------
async def bring_up(dut, seed):
    # The list's seed moves every random stream of a test together
    seed = seed * 1009 + cocotb.RANDOM_SEED
    env = TopEnv(dut, seed=seed, idle_mission=False)
    bench = MissionBench(dut, seed=seed)
    await env.reset()
    return env, bench


async def wait_state(env, states, limit=4000):
    for _ in range(limit):
        value = await env.read(STATUS)
        if value & 0xF in states:
            return value
    raise AssertionError(f"STATUS.STATE never reached {states}, last 0x{value:08x}")


async def finish(env, bench, what):
    await bench.join()
    bench.check_complete()
    bench.check_controller_memory(env.memory)
    log.info(f"{what}: bursts {dict(bench.counts)}, forwarded {bench.forward.forwarded}, "
             f"longest waits {bench.wait.report()}")
    bench.assert_clean(what)


def check_variety(bench):
    """The run reordered across IDs, interleaved R beats and stacked bursts on one ID."""
    for name, checker in bench.ports.items():
        log.info(f"{name}: interleaved R beats {checker.interleaved}, reordered answers "
                               f"{checker.reordered}, deepest ID {checker.same_id_depth}")
        assert checker.interleaved and checker.reordered and checker.same_id_depth >= 2, f"{name} saw too little variety"


def randomize_controller(env, level=0.3):
    env.ctrl.randomize(level)
    env.ctrl.interleave = True


# -----------------------------------------------------------------------------
# Online, BIST idle
# -----------------------------------------------------------------------------
@cocotb.test()
async def online_random_traffic(dut):
    env, bench = await bring_up(dut, seed=21)
    randomize_controller(env)
    bench.backpressure(0.2)
    bench.launch(bursts=30, workers=4)
    await finish(env, bench, "online random traffic")
    assert bench.forward.forwarded == sum(bench.counts.values()), "some mission bursts were not forwarded"
    check_variety(bench)


@cocotb.test()
async def same_id_interleaved(dut):
    env, bench = await bring_up(dut, seed=22)
    randomize_controller(env, 0.1)
    env.ctrl.read_latency = (2, 80)
    bench.launch(bursts=25, workers=6, ids=(3, 7))
    await finish(env, bench, "same ID across workers")
    check_variety(bench)


# -----------------------------------------------------------------------------
# Switch to offline with bursts in flight
# -----------------------------------------------------------------------------
@cocotb.test()
async def offline_switch_and_drain(dut):
    env, bench = await bring_up(dut, seed=23)
    randomize_controller(env, 0.1)
    env.ctrl.read_latency = (20, 60)
    await env.load_program([element(0, "r"), pause(1500), END])
    bench.launch(bursts=40, workers=3, ids=(1, 2), gap=20)
    await ClockCycles(dut.clk, 300)

    # Forwarded bursts stay open at the controller across the switch
    env.ctrl.hold_on["r"] = True
    env.ctrl.hold_on["b"] = True
    await ClockCycles(dut.clk, 100)
    await env.write(MODE, 0)
    switch_cycle = bench.sampler.cycle
    await ClockCycles(dut.clk, 4)
    refused = bench.flood("tm_axi", 8, ids=(1, 2)) + bench.flood("cpu_axi", 8, ids=(1, 2))
    await ClockCycles(dut.clk, 200)

    await env.write(CTRL, START)
    await ClockCycles(dut.clk, 4)
    status = await env.read(STATUS)
    assert status & 0xF == STATE_DRAIN and status & 0x10, f"START with bursts open: STATUS 0x{status:08x}, expected 1 and BUSY"
    await ClockCycles(dut.clk, 100)
    status = await env.read(STATUS)
    assert status & 0xF == STATE_DRAIN, f"drain ended with bursts open: STATUS 0x{status:08x}"
    assert bench.forward.first_bist_cycle is None, "BIST request before the mission drain"

    env.ctrl.hold_on["r"] = False
    env.ctrl.hold_on["b"] = False
    await wait_state(env, {STATE_RUNNING})
    await wait_state(env, {STATE_DONE}, limit=20000)
    first = bench.forward.first_bist_cycle
    assert first is not None, "no BIST read reached the controller"
    assert first > bench.forward.last_mission_response_before(first), "BIST request before the last mission response"
    await bench.wait_events(refused)
    await bench.join()

    # Every burst taken after the switch is answered locally with SLVERR
    late = [r for c in bench.ports.values() for r in c.completed if r.cycle > switch_cycle + 2]
    early = [r for c in bench.ports.values() for r in c.completed if r.cycle <= switch_cycle and r.forwarded]
    for request in late:
        if request.forwarded is not None or any(resp != SLVERR for resp in request.resp):
            bench.sampler.error(
                f"{request.port} {request.kind} ID {request.id} taken in offline mode at cycle {request.cycle}: "
                f"responses {request.resp}, forwarded {request.forwarded is not None}"
            )
    mixed = 0
    for checker in bench.ports.values():
        forwarded = [r for r in checker.completed if r.forwarded is not None]
        for request in late:
            if request.port == checker.name and any(
                f.kind == request.kind and f.id == request.id and f.cycle < request.cycle < f.done_cycle
                for f in forwarded
            ):
                mixed += 1
    log.info(f"offline switch: {len(late)} refused bursts, {len(early)} forwarded before the switch, "
                     f"{mixed} refused behind an open forwarded burst of their ID")
    assert late and early and mixed, "the switch did not mix forwarded and refused bursts on one ID"

    # Online again
    await env.write(MODE, 1)
    bench.launch(bursts=10, workers=2)
    await finish(env, bench, "offline switch")


# -----------------------------------------------------------------------------
# Controller error responses beside BIST reads
# -----------------------------------------------------------------------------
def bist_read_address(row, column):
    return (row << 17) | (column << 6)


@cocotb.test()
async def controller_errors_beside_bist(dut):
    env, bench = await bring_up(dut, seed=24)
    randomize_controller(env, 0.1)
    env.ctrl.read_error_prob = 0.1
    env.ctrl.write_error_prob = 0.1
    for prefix, base in bench.PORT_BASE.items():
        for offset in range(0, 2 << 12, 64):
            env.ctrl.error_addr[("r", base + offset)] = DECERR
            env.ctrl.error_addr[("w", base + offset)] = DECERR
    for row in range(8):
        env.ctrl.error_addr[("r", bist_read_address(row, 3 * row + 1))] = DECERR
    program = [loop(1, 4), element(0, "r"), END]

    # Online, controller errors on forwarded bursts
    bench.launch(bursts=60, workers=3, gap=30)
    await ClockCycles(dut.clk, 1500)

    # Offline with the traffic still running
    await env.write(MODE, MODE_OFFLINE)
    offline = bench.sampler.cycle
    await offline_run(env, program)
    await env.write(CTRL, START)
    status = await wait_state(env, {STATE_DONE, STATE_ABORTED, STATE_PROG_ERROR, STATE_FATAL}, limit=40000)
    assert status & 0xF == STATE_DONE, f"BIST run ended with STATUS 0x{status:08x}"
    await env.write(MODE, MODE_ONLINE)
    online = bench.sampler.cycle
    bench.launch(bursts=10, workers=2)
    await bench.join()

    # Answers by mode
    forwarded = bench.check_answers(0, offline, forwarded=True)
    refused = bench.check_answers(offline, online, forwarded=False)
    forwarded_after = bench.check_answers(online, bench.sampler.cycle + 1, forwarded=True)
    first_read = bench.forward.first_bist_cycle
    last_read = bench.forward.last_bist_response
    assert first_read is not None, "no BIST read reached the controller"
    beside = sum(1 for checker in bench.ports.values() for request in checker.completed
                 if request.forwarded is None and first_read < request.done_cycle < last_read)

    # Mission drain before the first BIST request
    open_at_start = [request for checker in bench.ports.values() for request in checker.completed
                     if request.forwarded is not None and request.forwarded.cycle < first_read
                     and request.forwarded.done_cycle >= first_read]
    for request in open_at_start[:4]:
        bench.sampler.error(f"{request.port} {request.kind} ID {request.id} forwarded at cycle "
                            f"{request.forwarded.cycle} was still open at the first BIST request, cycle {first_read}")
    drained = max((request.forwarded.done_cycle for checker in bench.ports.values() for request in checker.completed
                   if request.forwarded is not None and request.forwarded.cycle < first_read), default=0)
    mission_errors = {SLVERR: 0, DECERR: 0}
    for checker in bench.ports.values():
        for request in checker.completed:
            if request.forwarded is not None:
                for resp in set(request.resp) & set(mission_errors):
                    mission_errors[resp] += 1
    read_err = await env.read(READ_ERR_COUNT)
    log.info(f"controller errors: forwarded bursts {forwarded} before and {forwarded_after} after the run, "
             f"refused {refused}, {beside} refusals answered among BIST reads, MODE offline at cycle {offline}, "
             f"last forwarded answer at {drained}, first BIST request at {first_read}, controller errors on "
             f"mission bursts {mission_errors}, BIST reads {bench.forward.bist_reads}, BIST read errors "
             f"{bench.forward.bist_read_errors}, READ_ERR_COUNT {read_err}")
    assert forwarded and refused and forwarded_after, "the traffic did not span both modes"
    assert beside, "no local SLVERR answer was returned while BIST reads were in flight"
    assert mission_errors[SLVERR] and mission_errors[DECERR], "the controller returned no mission errors"
    assert bench.forward.bist_read_errors, "the controller returned no BIST read errors"
    assert read_err == bench.forward.bist_read_errors, "READ_ERR_COUNT differs from BIST error responses"
    await finish(env, bench, "controller errors")


# -----------------------------------------------------------------------------
# Stray responses
# -----------------------------------------------------------------------------
STRAYS = [("r", 0, 0x55), ("b", 0, 0x33), ("r", 1, 0x0C), ("b", 1, 0x0D), ("r", 2, 0x45), ("b", 2, 0x0E),
          ("r", 3, 0x01), ("b", 3, 0x7F)]


@cocotb.test()
async def stray_responses(dut):
    env, bench = await bring_up(dut, seed=25)
    randomize_controller(env, 0.1)
    bench.launch(bursts=30, workers=2, ids=range(8))

    # BIST idle: dropped and counted
    for kind, source, local in STRAYS:
        await ClockCycles(dut.clk, 60)
        env.ctrl.inject_stray(kind, source, local)
    await bench.join()
    count = await env.read(STRAY_COUNT)
    status = await env.read(STATUS)
    irq_status = await env.read(IRQ_STATUS)
    log.info(f"strays with the BIST idle: STRAY_COUNT {count}, STATUS 0x{status:08x}, "
             f"IRQ_STATUS 0x{irq_status:02x}, seen at the controller port {len(bench.forward.stray_seen)}")
    assert len(bench.forward.stray_seen) == len(STRAYS), "not every stray was taken by the block"
    assert count == len(STRAYS), f"STRAY_COUNT {count}, expected {len(STRAYS)}"
    assert status & 0xF == STATE_FATAL and (status >> 8) & 0xF == ERROR_STRAY, (
        f"strays with the BIST idle: STATUS 0x{status:08x}, expected fatal with ERROR 7"
    )
    assert irq_status & IRQ_FATAL, f"strays with the BIST idle: IRQ_STATUS 0x{irq_status:02x} without FATAL"
    await env.write(CTRL, SOFT_RESET)
    await wait_state(env, {STATE_IDLE})
    await env.write(IRQ_STATUS, 0xFF)

    # BIST running offline: fatal, one source at a time
    await env.write(IRQ_ENABLE, IRQ_FATAL)
    await offline_run(env, [pause(200000), END])
    bench.launch(bursts=40, workers=2, ids=range(8), gap=10)
    for number, source in enumerate(range(4)):
        await env.write(CTRL, START)
        await wait_state(env, {STATE_RUNNING})
        before = await env.read(STRAY_COUNT)
        kind = "r" if number % 2 == 0 else "b"
        env.ctrl.inject_stray(kind, source, 0x0F if source else 0x7E)
        await ClockCycles(dut.clk, 40)
        status = await env.read(STATUS)
        irq_status = await env.read(IRQ_STATUS)
        after = await env.read(STRAY_COUNT)
        assert status & 0xF == STATE_FATAL and (status >> 8) & 0xF == ERROR_STRAY, (
            f"stray {kind} on source {source} during a run: STATUS 0x{status:08x}, expected fatal with ERROR 7"
        )
        assert irq_status & IRQ_FATAL and sample(dut.irq) == 1, f"IRQ FATAL not raised: IRQ_STATUS 0x{irq_status:02x}"
        assert after == before + 1, f"STRAY_COUNT {before} -> {after} for one stray"
        await env.write(CTRL, SOFT_RESET)
        await wait_state(env, {STATE_IDLE})
        await env.write(IRQ_STATUS, IRQ_FATAL)
    await env.write(MODE, MODE_ONLINE)
    await finish(env, bench, "stray responses")


# -----------------------------------------------------------------------------
# Wait bound
# -----------------------------------------------------------------------------
@cocotb.test()
async def late_write_data_other_port(dut):
    env, bench = await bring_up(dut, seed=26)
    env.ctrl.read_latency = (4, 30)
    env.ctrl.write_latency = (2, 20)

    # Traffic manager addresses go out with their data held back
    tm = bench.masters["tm_axi"]
    tm.write_if.w_channel.queue_occupancy_limit = 4096
    tm.write_if.w_channel.pause = True
    held = [tm.init_write(bench.PORT_BASE["tm_axi"] + (0x40 << 24) + (n << 12), bytes(range(256)), awid=n % 4, size=6)
            for n in range(6)]

    cpu = bench.ports["cpu_axi"]
    start = len([r for r in cpu.completed if r.kind == "aw"])
    bench.launch(bursts=30, workers=3, kinds=(INCR,), ports=("cpu_axi",))
    await ClockCycles(dut.clk, 800)
    during = len([r for r in cpu.completed if r.kind == "aw"]) - start
    tm.write_if.w_channel.pause = False
    await bench.wait_events(held)
    log.info(f"late write data: CPU writes done while held {during}, longest waits {bench.wait.report()}")
    assert during >= 10, f"only {during} CPU writes completed while the traffic manager held its W beats"
    await finish(env, bench, "late write data")


@cocotb.test()
async def wait_bound_saturation(dut):
    env, bench = await bring_up(dut, seed=27)
    env.ctrl.read_latency = (4, 24)
    env.ctrl.write_latency = (2, 12)
    longest = {}
    for tm_weight, cpu_weight in ((1, 1), (4, 4), (1, 4), (4, 1), (2, 3), (3, 2)):
        await env.write(PORT_WEIGHT, tm_weight | (cpu_weight << 8))
        events = bench.flood("tm_axi", 100) + bench.flood("cpu_axi", 100)
        await bench.wait_events(events)
        longest[(tm_weight, cpu_weight)] = bench.wait.report()
        bench.wait.clear_longest()

    # Controller stalls on AR and AW, which the count leaves out
    env.ctrl.ready_prob = {"aw": 0.6, "w": 1.0, "ar": 0.6}
    await env.write(PORT_WEIGHT, 0x404)
    events = bench.flood("tm_axi", 100) + bench.flood("cpu_axi", 100)
    await bench.wait_events(events)
    longest[("stalls", 4, 4)] = bench.wait.report()
    bench.wait.clear_longest()
    env.ctrl.ready_prob = {"aw": 1.0, "w": 1.0, "ar": 1.0}

    for weights, report in longest.items():
        log.info(f"{weights}: longest counted waits {report}")
    await finish(env, bench, "wait bound")


@cocotb.test()
async def offline_refusal_wait_bound(dut):
    env, bench = await bring_up(dut, seed=29)
    env.ctrl.read_latency = (4, 24)
    env.ctrl.write_latency = (2, 12)
    longest = {}

    # Row fastest, so that the BIST keeps several reads and writes at the controller
    await offline_run(env, [loop(1, 200), element(0, "rw", fast=FAST_ROW), END])
    offline = bench.sampler.cycle
    for tm_weight, cpu_weight in ((1, 1), (4, 4), (4, 1)):
        await env.write(PORT_WEIGHT, tm_weight | (cpu_weight << 8))
        await env.write(CTRL, START)
        await wait_state(env, {STATE_RUNNING})
        before = bench.forward.bist_reads + bench.forward.bist_writes
        events = bench.flood("tm_axi", 100) + bench.flood("cpu_axi", 100)
        await bench.wait_events(events)
        bist = bench.forward.bist_reads + bench.forward.bist_writes - before
        longest[(tm_weight, cpu_weight)] = bench.wait.report()
        bench.wait.clear_longest()
        status = await env.read(STATUS)
        assert status & 0xF == STATE_RUNNING, f"BIST left the run early: STATUS 0x{status:08x}"
        assert bist > 0, f"no BIST request during the flood at weights ({tm_weight},{cpu_weight})"
        await env.write(CTRL, ABORT)
        await wait_state(env, {STATE_ABORTED}, limit=20000)
    await env.write(MODE, MODE_ONLINE)
    refused = bench.check_answers(offline, bench.sampler.cycle, forwarded=False)

    for weights, report in longest.items():
        log.info(f"offline {weights}: longest counted waits {report}")
    assert refused == 600, f"{refused} of 600 flooded bursts judged as refused"
    await finish(env, bench, "offline wait bound")


# -----------------------------------------------------------------------------
# Refusals inside a window, mixed with forwarded bursts on one ID
# -----------------------------------------------------------------------------
VIOL_COUNT = 0x0E4
VIOL_ADDR_LO = 0x0E8
VIOL_ADDR_HI = 0x0EC
IRQ_VIOLATION = 1 << 4
WINDOW_END = 8 << 17


@cocotb.test()
async def window_refusals_same_id(dut):
    env, bench = await bring_up(dut, seed=28)
    env.ctrl.read_latency = (40, 90)
    env.ctrl.write_latency = (30, 60)
    env.ctrl.interleave = True
    await open_window_run(env, [END])
    await env.write(IRQ_ENABLE, IRQ_VIOLATION)

    # Every third burst of each port falls in window 0, all on ID 5
    events = []
    for number in range(24):
        for prefix, master in bench.masters.items():
            inside = number % 3 == 1
            if inside:
                addr = (number << 12) + (0x40 if prefix == "tm_axi" else 0x80)
            else:
                addr = bench.PORT_BASE[prefix] + (0x50 << 24) + (number << 12)
            length = number % 4
            if number % 2:
                data = bytes((number + k) & 0xFF for k in range(64 * (length + 1)))
                events.append(master.init_write(addr & ~0x3F, data, awid=5, size=6))
            else:
                events.append(master.init_read(addr & ~0x3F, 64 * (length + 1), arid=5, size=6))
    await bench.wait_events(events)

    refused = 0
    inside_requests = []
    for checker in bench.ports.values():
        for request in checker.completed:
            inside = request.addr < WINDOW_END
            refused += len(request.fragments) if inside else 0
            if inside:
                inside_requests.append(request)
            if inside and (request.forwarded is not None or set(request.resp) != {DECERR}):
                bench.sampler.error(f"{request.port} {request.kind} addr 0x{request.addr:x} in the window: "
                                    f"responses {request.resp}, forwarded {request.forwarded is not None}")
            if not inside and request.forwarded is None:
                bench.sampler.error(f"{request.port} {request.kind} addr 0x{request.addr:x} outside the window refused")
    count = await env.read(VIOL_COUNT)
    first = await env.read(VIOL_ADDR_LO) | (await env.read(VIOL_ADDR_HI) << 32)
    irq_status = await env.read(IRQ_STATUS)
    log.info(f"window refusals: {refused} refused, VIOL_COUNT {count}, VIOL_ADDR 0x{first:x}, "
                     f"IRQ_STATUS 0x{irq_status:02x}, longest waits {bench.wait.report()}")
    assert count == refused, f"VIOL_COUNT {count}, expected {refused}"

    # The order of refusals across ports and channels is free, so the first refusal is any
    # request taken before the first refused request was answered
    first_answer = min(request.done_cycle for request in inside_requests)
    candidates = {request.addr for request in inside_requests if request.cycle <= first_answer}
    assert first in candidates, f"VIOL_ADDR 0x{first:x}, expected one of {sorted(hex(a) for a in candidates)}"
    assert irq_status & IRQ_VIOLATION and sample(dut.irq) == 1, f"IRQ VIOLATION not raised: 0x{irq_status:02x}"
    await finish(env, bench, "window refusals")
