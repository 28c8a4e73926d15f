# =============================================================================
# test_top_reset.py : ow_top block reset and BIST soft reset under traffic
# =============================================================================

import logging

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from axi_checkers import MODE_ONLINE, MissionBench, MissionMemory, ResetChecker, offline_run
from top_env import TopEnv

log = logging.getLogger("cocotb.mission")
log.setLevel(logging.INFO)

CTRL = 0x004
MODE = 0x008
STATUS = 0x00C
STRAY_COUNT = 0x0E0
READ_COUNT = 0x0F4
WINDOW = 0x100
WINDOW_COMMIT = 0x140
WINDOW_STATUS = 0x144

START = 1 << 0
ABORT = 1 << 1
SOFT_RESET = 1 << 2

STATE_IDLE = 0
STATE_RUNNING = 2
STATE_ABORTED = 5
SRST_BUSY = 1 << 5

# Registers with their reset values, read after a block reset
RESET_VALUES = [
    (0x000, 0x4F574D42), (0x008, 1), (0x00C, 0), (0x010, 0), (0x014, 0), (0x034, 0x1FFFF),
    (0x038, 0x3337F), (0x040, 0), (0x044, 0), (0x048, 0), (0x0A0, 0x101), (0x0A4, 0),
    (0x0C0, 0), (0x0CC, 0), (0x0E0, 0), (0x0E4, 0), (0x0F4, 0), (0x100, 0), (0x108, 0), (0x144, 0),
]


def loop(last, count):
    return (2 << 60) | (count << 16) | last


# Row fastest, so that steps on different rows put reads and writes at the controller together
def element_read_write(range_sel=0):
    return (1 << 60) | (2 << 8) | (1 << 13) | (1 << 3) | range_sel


END = 0


async def bring_up(dut, seed):
    # The list's seed moves every random stream of a test together
    seed = seed * 1009 + cocotb.RANDOM_SEED
    env = TopEnv(dut, seed=seed, idle_mission=False)
    bench = MissionBench(dut, seed=seed)
    await env.reset()
    env.ctrl.randomize(0.2)
    env.ctrl.interleave = True
    return env, bench


async def wait_state(env, states, limit=4000):
    for _ in range(limit):
        value = await env.read(STATUS)
        if value & 0xF in states:
            return value
    raise AssertionError(f"STATUS.STATE never reached {states}, last 0x{value:08x}")


async def start_bist(env):
    await offline_run(env, [loop(1, 400), element_read_write(0), END])
    await env.write(CTRL, START)
    await wait_state(env, {STATE_RUNNING})


async def until_in_flight(dut, env, bench, limit=2000):
    """Wait for a cycle with refused mission bursts open and BIST reads and writes at the controller."""
    for _ in range(limit):
        mission = sum(checker.outstanding() for checker in bench.ports.values())
        if mission and env.ctrl.outstanding_reads() and env.ctrl.outstanding_writes():
            return mission
        await RisingEdge(dut.clk)
    raise AssertionError(f"nothing in flight together: mission {mission}, controller reads "
                         f"{env.ctrl.outstanding_reads()} and writes {env.ctrl.outstanding_writes()}")


def taken_since(bench, cycle):
    return {name: sum(1 for request in checker.completed if request.cycle > cycle)
            for name, checker in bench.ports.items()}


# -----------------------------------------------------------------------------
# Block reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def block_reset_mid_traffic(dut):
    env, bench = await bring_up(dut, seed=31)
    reset = bench.sampler.attach(ResetChecker(bench.sampler, dut, ("tm_axi", "cpu_axi")))
    await start_bist(env)
    bench.launch(bursts=200, workers=3, gap=4)
    await ClockCycles(dut.clk, 200)
    await until_in_flight(dut, env, bench)

    # Controller, both masters and the block go into reset together
    bench.cancel()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 12)
    env.ctrl.streaming(True)
    dut.rst_n.value = 1
    await Timer(1, "ns")

    # Requests on every port for the first cycle after the reset
    bench.memory = MissionMemory()
    events = []
    for prefix, master in bench.masters.items():
        base = bench.PORT_BASE[prefix] + (0x60 << 24)
        events.append(master.init_write(base, bytes(range(64)), awid=1, size=6))
        events.append(master.init_read(base + 0x1000, 64, arid=2, size=6))
    block_id = await env.read(0x000)
    await bench.wait_events(events)
    reset.check_first_cycle()
    assert block_id == 0x4F574D42, f"ID read right after the reset returned 0x{block_id:08x}"
    log.info(f"block reset: {reset.reset_cycles} reset cycles, first cycle {reset.first}")

    # Registers and counters are back at their reset values
    for offset, expected in RESET_VALUES:
        value = await env.read(offset)
        if value != expected:
            bench.sampler.error(f"register 0x{offset:03x} is 0x{value:08x} after the reset, expected 0x{expected:08x}")

    # Traffic runs as before
    env.ctrl.streaming(False)
    env.ctrl.randomize(0.2)
    bench.launch(bursts=20, workers=3)
    await bench.join()
    bench.check_complete()
    bench.check_controller_memory(env.memory)
    bench.assert_clean("block reset")
    assert not reset.failures, f"outputs high during reset: {reset.failures[:4]}"


# -----------------------------------------------------------------------------
# One-cycle block reset
# -----------------------------------------------------------------------------
# Cycles of traffic before each reset starts to look for a waiting fragment head
SHORT_RESET_OFFSETS = (1, 5, 20, 60, 150, 400)


def head_waiting(port):
    return (int(port.head_valid.value) & ~int(port.head_grant.value)) != 0


async def wait_for(dut, condition, limit=2000):
    """Rising edges until the condition holds in the cycle after one. Returns in a writable phase of that
    cycle, so that rst_n driven then is sampled at the next edge."""
    found = False
    for _ in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if condition():
            found = True
            break
    await Timer(1, "ps")
    return found


async def one_cycle_reset(dut, bench):
    """rst_n low for the next edge alone, with the controller and both masters reset with the block."""
    bench.cancel()
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.memory = MissionMemory()
    await ClockCycles(dut.clk, 4)


@cocotb.test()
async def block_reset_one_cycle(dut):
    env, bench = await bring_up(dut, seed=33)
    ports = (dut.u_share.u_port_tm, dut.u_share.u_port_cpu)

    # Offline runs under mission traffic, each reset taken with a fragment head waiting
    waiting = 0
    for offset in SHORT_RESET_OFFSETS:
        await start_bist(env)
        bench.launch(bursts=100, workers=3, gap=4)
        await ClockCycles(dut.clk, offset)
        waiting += await wait_for(dut, lambda: any(head_waiting(port) for port in ports))
        await one_cycle_reset(dut, bench)
        status = await env.read(STATUS)
        assert status & 0xF == STATE_IDLE, f"offset {offset}: STATUS 0x{status:08x} after the reset"
    assert waiting == len(SHORT_RESET_OFFSETS), f"only {waiting} resets met a waiting head"

    # Online, reset at the pulse of a commit that adds a window
    bench.launch(bursts=40, workers=2, gap=4)
    await env.write(WINDOW, 1)
    await env.write(WINDOW + 4, 100)
    await env.write(WINDOW + 8, 115)
    commit = cocotb.start_soon(env.write(WINDOW_COMMIT, 1))
    pulse = await wait_for(dut, lambda: int(dut.u_regs.window_commit.value) == 1)
    await one_cycle_reset(dut, bench)
    await commit
    assert pulse, "no commit pulse"
    window_status = await env.read(WINDOW_STATUS)
    assert window_status == 0, f"WINDOW_STATUS 0x{window_status:03x} after the reset"

    # Registers at their reset values, traffic as before
    for offset, expected in RESET_VALUES:
        value = await env.read(offset)
        if value != expected:
            bench.sampler.error(f"register 0x{offset:03x} is 0x{value:08x} after the reset, expected 0x{expected:08x}")
    bench.launch(bursts=20, workers=3)
    await bench.join()
    bench.check_complete()
    bench.check_controller_memory(env.memory)
    log.info(f"one-cycle resets: {waiting} with a fragment head waiting, one at a commit pulse")
    bench.assert_clean("one-cycle block reset")


# -----------------------------------------------------------------------------
# BIST soft reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def soft_reset_under_traffic(dut):
    env, bench = await bring_up(dut, seed=32)

    # Online, BIST idle, bursts forwarded across the soft reset
    bench.launch(bursts=40, workers=3, gap=8)
    await ClockCycles(dut.clk, 400)
    await env.write(CTRL, SOFT_RESET)
    idle_reset = bench.sampler.cycle
    # SRST_BUSY shows the soft reset in flight in the read that follows the
    # write, then clears at once because no BIST ID is outstanding
    status = await env.read(STATUS)
    if status & SRST_BUSY:
        status = await env.read(STATUS)
    assert status & 0xF == STATE_IDLE and not status & SRST_BUSY, (
        f"soft reset with the BIST idle: STATUS 0x{status:08x}, expected idle without SRST_BUSY"
    )
    await ClockCycles(dut.clk, 400)
    taken = taken_since(bench, idle_reset)
    assert all(taken.values()), f"mission traffic stopped at the soft reset: bursts taken after it {taken}"
    await bench.join()
    forwarded = bench.check_answers(0, bench.sampler.cycle + 1, forwarded=True)
    assert bench.forward.bist_reads + bench.forward.bist_writes == 0, "BIST request with the BIST idle"

    # Offline run with reads and writes in flight and mission bursts refused
    await start_bist(env)
    offline = bench.sampler.cycle
    bench.launch(bursts=100, workers=3, gap=12)
    await until_in_flight(dut, env, bench)
    reads_open = env.ctrl.outstanding_reads()
    writes_open = env.ctrl.outstanding_writes()

    # The read's data is taken in the cycle after the write, before the reset reaches STATUS
    await env.write(CTRL, SOFT_RESET)
    run_reset = bench.sampler.cycle
    await ClockCycles(dut.clk, 1)
    status = await env.read(STATUS)
    assert status & 0xF == STATE_IDLE, f"STATUS 0x{status:08x} right after the soft reset, expected idle"
    await ClockCycles(dut.clk, 8)
    bist_after = bench.forward.bist_reads + bench.forward.bist_writes
    for _ in range(2000):
        status = await env.read(STATUS)
        if not status & SRST_BUSY:
            break
    assert not status & SRST_BUSY, f"SRST_BUSY still set: STATUS 0x{status:08x}"
    await ClockCycles(dut.clk, 200)
    assert bench.forward.bist_reads + bench.forward.bist_writes == bist_after, "BIST requests after the soft reset"
    stray = await env.read(STRAY_COUNT)
    assert stray == 0, f"late BIST responses counted as stray: STRAY_COUNT {stray}"
    read_count = await env.read(READ_COUNT)
    assert read_count == 0, f"late BIST reads counted: READ_COUNT {read_count}"
    taken = taken_since(bench, run_reset)
    assert all(taken.values()), f"mission traffic stopped at the soft reset: bursts taken after it {taken}"

    # Second soft reset with the BIST responses held at the controller
    await env.write(CTRL, START)
    await wait_state(env, {STATE_RUNNING})
    await until_in_flight(dut, env, bench)
    env.ctrl.hold_on["r"] = True
    env.ctrl.hold_on["b"] = True
    await env.write(CTRL, SOFT_RESET)
    await ClockCycles(dut.clk, 1)
    status = await env.read(STATUS)
    assert status & 0xF == STATE_IDLE and status & SRST_BUSY, (
        f"soft reset with BIST responses held: STATUS 0x{status:08x}, expected idle and SRST_BUSY"
    )
    await env.write(CTRL, START, error_expected=True)
    await ClockCycles(dut.clk, 100)
    env.ctrl.hold_on["r"] = False
    env.ctrl.hold_on["b"] = False
    for _ in range(2000):
        status = await env.read(STATUS)
        if not status & SRST_BUSY:
            break
    assert not status & SRST_BUSY, f"SRST_BUSY still set after the release: STATUS 0x{status:08x}"

    # START as the first access once SRST_BUSY clears
    await env.write(CTRL, START)
    await wait_state(env, {STATE_RUNNING})
    await ClockCycles(dut.clk, 300)
    await env.write(CTRL, ABORT)
    await wait_state(env, {STATE_ABORTED}, limit=20000)
    await env.write(MODE, MODE_ONLINE)
    online = bench.sampler.cycle
    await bench.join()
    refused = bench.check_answers(offline, online, forwarded=False)
    forwarded_after = bench.check_answers(online, bench.sampler.cycle + 1, forwarded=True)

    bench.check_complete()
    bench.check_controller_memory(env.memory)
    log.info(f"soft reset: {forwarded} bursts forwarded across the idle reset, {refused} refused across the run "
             f"reset with {reads_open} reads and {writes_open} writes open, {forwarded_after} forwarded after "
             f"the run, bursts {dict(bench.counts)}, longest waits {bench.wait.report()}")
    assert refused and forwarded_after, "the traffic did not span the offline run"
    bench.assert_clean("soft reset")
