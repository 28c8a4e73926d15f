# ============================================================================
# test_top_bist.py : offline BIST runs on ow_top against the reference model
# ============================================================================

import random
import time

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from dram_faults import (Alias, Cell, ColumnFault, Coupling, DeadLane, RowFault, StuckAt,
                         Transition, software_run)
from ow_ref import (BG_CHECKER, BG_COLSTRIPE, BG_KEYED, BG_ROWSTRIPE, BG_SOLID,
                    ERR_EMPTY, ERR_LOOP, ERR_MAP, ERR_OPCODE, ERR_RANGE, ERR_STRAY,
                    CTRL_START, FAST_BG, FAST_COL, FAST_ROW, MODE_OFFLINE, STATE_ABORTED,
                    STATE_ABORTING, STATE_DONE, STATE_FATAL, STATE_IDLE,
                    STATE_PROG_ERROR, AddressMap, Config, Phys, Range, element, end, loop,
                    march_c_minus)
from top_env import TopEnv

RUN_TIMEOUT = 200_000
BACKGROUNDS = (BG_SOLID, BG_CHECKER, BG_ROWSTRIPE, BG_COLSTRIPE, BG_KEYED)


# ============================================================================
# Helpers
# ============================================================================
def small_config(seed=0x243F6A8885A308D3, bg_word=0xA5_0F0F_3C3C_F00D_C0DE):
    cfg = Config()
    cfg.mode = MODE_OFFLINE
    cfg.seed = seed
    cfg.bg_word = bg_word
    cfg.geometry = Phys(rank=0, bg=1, ba=1, row=7, col=7)
    cfg.ranges[0] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 1, 1, 1, 3))
    cfg.ranges[1] = Range(Phys(0, 1, 0, 5, 6), Phys(0, 1, 0, 5, 6))
    cfg.ranges[2] = Range(Phys(0, 0, 1, 2, 2), Phys(0, 0, 1, 3, 3))
    cfg.ranges[3] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 1, 1, 7, 7))
    return cfg


async def run_program(env, cfg, program, faults=(), expect_state=STATE_DONE,
                      timeout=RUN_TIMEOUT):
    """One run with the reference model attached. Returns (bench, problems)."""
    await env.configure(cfg)
    await env.load_program(program)
    bench = env.attach(cfg, program, faults)
    await env.start()
    status = await env.wait_final(timeout)
    await env.wait_idle_controller()
    await ClockCycles(env.dut.clk, 20)
    bench.detach()
    problems = list(bench.scoreboard_errors())
    _, error, index = bench.reference.expected_status()
    if expect_state is not None and status.state != expect_state:
        problems.append(f"STATE {status.state}, expected {expect_state} ({status})")
    if expect_state == STATE_PROG_ERROR and (status.error, status.error_index) != (error, index):
        problems.append(f"ERROR {status.error} index {status.error_index}, "
                        f"expected {error} index {index}")
    if expect_state == STATE_DONE and status.error:
        problems.append(f"ERROR {status.error} after a clean run")
    if expect_state in (STATE_DONE, STATE_PROG_ERROR):
        # every op before a program error is issued and completes
        if bench.requests.bist_reads != bench.reference.total_reads():
            problems.append(f"{bench.requests.bist_reads} BIST reads issued, program "
                            f"has {bench.reference.total_reads()}")
        if bench.requests.bist_writes != bench.reference.total_writes():
            problems.append(f"{bench.requests.bist_writes} BIST writes issued, program "
                            f"has {bench.reference.total_writes()}")
    if bench.ids.outstanding(0):
        problems.append(f"{bench.ids.outstanding(0)} BIST IDs never answered")
    seen = await env.results()
    began = time.monotonic()
    problems += bench.compare_resolved(seen)
    if bench.reference.ambiguous:
        env.dut._log.info(f"read order of unfenced read-only passes found in "
                          f"{bench.reference.search_nodes} search steps, "
                          f"{time.monotonic() - began:.1f} s")
    bench.seen = seen
    bench.status = status
    env.dut._log.info(f"run: {status}, {bench.requests.bist_reads} reads and "
                      f"{bench.requests.bist_writes} writes issued, READ_COUNT "
                      f"{seen['READ_COUNT']}, FAIL_COUNT {seen['FAIL_COUNT']}, LOG_COUNT "
                      f"{seen['LOG_COUNT']}, order checks {bench.order.checks}")
    return bench, problems


async def wait_state_change(env, states, cycles):
    """Poll STATUS until STATE is one of states, for at most about cycles."""
    for _ in range(max(1, cycles // 3)):
        if (await env.status()).state in states:
            return True
    return False


def looped_march(range_sel, background=BG_KEYED):
    """A March with two nested loops that visits every fast axis both ways."""
    return [
        element(range_sel, False, FAST_COL, background, "w0"),
        loop(6, 2),
        element(range_sel, False, FAST_ROW, background, "r0,w1"),
        loop(5, 3),
        element(range_sel, True, FAST_COL, background, "r1,w0"),
        element(range_sel, False, FAST_BG, background, "r0,w1,r1,w0,r0,w1"),
        element(range_sel, True, FAST_ROW, background, "r1,w0"),
        element(range_sel, True, FAST_BG, background, "r0,w1,r1"),
        end(),
    ]


def covers(bench):
    """Cover points reached by a run, from the reference model's log and tables."""
    fmap = bench.reference.fmap
    reached = set()
    for record in fmap.log:
        if record.storm_lanes:
            reached.add("lane storm")
        if bin(record.storm_lanes).count("1") >= 2:
            reached.add("lanes crossing together")
        if record.row_storm:
            reached.add("row storm")
        if record.col_storm:
            reached.add("column storm")
        if record.iteration:
            reached.add("iteration in record")
        if record.kind == 1:
            reached.add("read error record")
    if None not in fmap.row_keys:
        reached.add("row table full")
    if fmap.log_dropped:
        reached.add("log dropped")
    if fmap.suppressed:
        reached.add("suppressed")
    return reached


def require(bench, name, points, problems):
    missing = set(points) - covers(bench)
    if missing:
        problems.append(f"{name}: cover points not reached: {sorted(missing)}")


def report(dut, name, problems):
    for line in problems[:20]:
        dut._log.error(f"{name}: {line}")
    assert not problems, f"{name}: {len(problems)} mismatches, first: {problems[0]}"


def backpressure(env, level=0.3, interleave=True):
    env.ctrl.randomize(level)
    env.ctrl.interleave = interleave


def fault_seen(fault, log):
    """True when the log shows the fault at its own cells, row, column or lane."""
    records = [record for record in log if record.kind == 0]
    if hasattr(fault, "victims") and fault.victims():
        victim = fault.victims()[0]
        return any(record.phys == victim.phys() and (record.dq_mask >> victim.lane) & 1
                   and (record.beat_mask >> (victim.column & 7)) & 1 for record in records)
    if fault.kind == "row":
        return any(record.phys.row_key() == Phys(fault.rank, fault.bg, fault.ba,
                                                 fault.row, 0).row_key()
                   for record in records)
    if fault.kind == "column":
        return any((record.phys.rank, record.phys.bg, record.phys.ba, record.phys.col)
                   == (fault.rank, fault.bg, fault.ba, fault.column >> 3)
                   and (record.beat_mask >> (fault.column & 7)) & 1 for record in records)
    if fault.kind == "lane":
        return any((record.dq_mask >> fault.lane) & 1 for record in records)
    return bool(records)


# ============================================================================
# Models
# ============================================================================
@cocotb.test()
async def models_self_check(dut):
    """Worked cases of the reference model and the fault models, no simulation."""
    import dram_faults
    import ow_ref

    ow_ref.self_check()
    dram_faults.self_check()


# ============================================================================
# Fault-free runs
# ============================================================================
@cocotb.test()
async def march_clean_backgrounds(dut):
    """March C- in every background and walk order on a good memory logs nothing."""
    env = TopEnv(dut, seed=11)
    await env.reset()
    backpressure(env, 0.3)
    cfg = small_config()
    program = []
    for index, background in enumerate(BACKGROUNDS):
        fast = (FAST_COL, FAST_ROW, FAST_BG)[index % 3]
        program += march_c_minus(0, background, fast)
    program.append(end())
    bench, problems = await run_program(env, cfg, program)
    if bench.seen["LOG_COUNT"] or bench.seen["FAIL_COUNT"]:
        problems.append(f"good memory logged {bench.seen['LOG_COUNT']} records")
    report(dut, "march_clean_backgrounds", problems)


@cocotb.test()
async def march_clean_loops(dut):
    """A March with two nested loops and the keyed background logs nothing."""
    env = TopEnv(dut, seed=12)
    await env.reset()
    backpressure(env, 0.25)
    cfg = small_config()
    program = looped_march(2)
    assert not software_run(cfg, program, []).fmap.log, "program reads what it did not write"
    bench, problems = await run_program(env, cfg, program)
    if bench.seen["LOG_COUNT"] or bench.seen["FAIL_COUNT"]:
        problems.append(f"good memory logged {bench.seen['LOG_COUNT']} records")
    report(dut, "march_clean_loops", problems)


# ============================================================================
# Fault classes under March C-
# ============================================================================
def fault_cases():
    return [
        ("stuck-at 1", StuckAt(Cell(0, 1, 0, 1, 13, 70), 1)),
        ("stuck-at 0", StuckAt(Cell(0, 0, 1, 0, 2, 5), 0)),
        ("transition up", Transition(Cell(0, 1, 1, 1, 31, 40), rising=True)),
        ("transition down", Transition(Cell(0, 0, 0, 0, 9, 66), rising=False)),
        ("coupling next column", Coupling(Cell(0, 0, 0, 1, 8, 3), Cell(0, 0, 0, 1, 16, 3),
                                          "rise", 0)),
        ("coupling near column", Coupling(Cell(0, 1, 0, 0, 20, 12), Cell(0, 1, 0, 0, 27, 12),
                                          "fall", "invert")),
        ("coupling same burst", Coupling(Cell(0, 0, 1, 1, 2, 7), Cell(0, 0, 1, 1, 2, 8),
                                         "any", 1)),
        ("whole row", RowFault(0, 1, 1, 1, 0)),
        ("whole column", ColumnFault(0, 0, 1, 13, 1)),
        ("dead DQ", DeadLane(35, 0)),
        ("aliasing", Alias(Phys(0, 0, 0, 0, 1), Phys(0, 0, 0, 1, 1))),
    ]


@cocotb.test()
async def march_fault_classes(dut):
    """March C- catches each fault class and the design's log equals the model's.

    Aliasing is the seventh class, run here as well although only the first
    six are required to be caught.
    """
    env = TopEnv(dut, seed=21)
    await env.reset()
    backpressure(env, 0.3)
    cfg = small_config()
    cfg.storm_lane, cfg.storm_row, cfg.storm_col = 3, 6, 9
    problems = []
    reached = set()
    for name, fault in fault_cases():
        program = march_c_minus(0, BG_SOLID, FAST_COL) + [end()]
        bench, found = await run_program(env, cfg, program, faults=[fault])
        reached |= covers(bench)
        problems += [f"{name}: {line}" for line in found]
        if not fault_seen(fault, bench.reference.fmap.log):
            problems.append(f"{name}: the model's log does not show the fault")
        if not bench.seen["FAIL_COUNT"]:
            problems.append(f"{name}: not caught, FAIL_COUNT 0")
        dut._log.info(f"{name}: {bench.seen['LOG_COUNT']} records, "
                      f"{bench.seen['FAIL_COUNT']} fails, {len(found)} mismatches")
    missing = {"lane storm", "row storm", "column storm", "suppressed"} - reached
    if missing:
        problems.append(f"cover points not reached: {sorted(missing)}")
    report(dut, "march_fault_classes", problems)


@cocotb.test()
async def march_fault_mix(dut):
    """Several faults at once, keyed data, low storm thresholds and a full log."""
    env = TopEnv(dut, seed=22)
    await env.reset()
    backpressure(env, 0.35)
    cfg = small_config(seed=0x0F1E2D3C4B5A6978)
    cfg.ranges[0] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 1, 1, 7, 7))
    cfg.storm_lane, cfg.storm_row, cfg.storm_col = 2, 4, 0
    faults = [RowFault(0, 0, 1, 3, "invert"), DeadLane(60, 1),
              StuckAt(Cell(0, 1, 1, 6, 44, 9), 0), ColumnFault(0, 1, 0, 21, 0, lanes=[1, 2])]
    program = march_c_minus(0, BG_KEYED, FAST_ROW) + [end()]
    bench, problems = await run_program(env, cfg, program, faults=faults)
    require(bench, "mix", ("lane storm", "row storm", "row table full", "suppressed"),
            problems)

    # two lanes of one column with equal background bits cross together
    single = small_config()
    single.storm_lane = 2
    program = march_c_minus(0, BG_SOLID, FAST_COL) + [end()]
    bench, found = await run_program(env, single, program,
                                     faults=[ColumnFault(0, 1, 0, 21, 0, lanes=[1, 2])])
    problems += [f"two lanes: {line}" for line in found]
    require(bench, "two lanes", ("lanes crossing together",), problems)

    # loop iterations in the records
    faults = [StuckAt(Cell(0, 0, 1, 2, 19, 40), 1),
              Transition(Cell(0, 0, 1, 3, 26, 2), rising=False)]
    bench, found = await run_program(env, cfg, looped_march(2), faults=faults)
    problems += [f"looped: {line}" for line in found]
    require(bench, "looped", ("iteration in record",), problems)
    report(dut, "march_fault_mix", problems)


@cocotb.test()
async def log_full_and_map(dut):
    """A dead lane with storms off fills the log, on a permuted address map."""
    env = TopEnv(dut, seed=23)
    await env.reset()
    backpressure(env, 0.2)
    cfg = small_config(seed=0x1357_9BDF_2468_ACE0)
    cfg.ranges[0] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 1, 1, 7, 7))
    select = list(range(6, 13))                 # column
    select += [20, 21, 22] + list(range(26, 40))  # row
    select += [13, 23]                          # bank
    select += [14, 24]                          # bank group
    select += [25, 19]                          # rank
    cfg.map = AddressMap(select)
    assert cfg.map.check()
    faults = [DeadLane(17, 1), StuckAt(Cell(0, 1, 0, 4, 3, 66), 0)]
    program = march_c_minus(0, BG_ROWSTRIPE, FAST_BG) + [end()]
    bench, problems = await run_program(env, cfg, program, faults=faults)
    if not bench.status.log_full:
        problems.append("STATUS.LOG_FULL clear with 256 records")
    irq = await env.read("IRQ_STATUS")
    if not irq & (1 << 3):
        problems.append(f"IRQ_STATUS {irq:#x} without LOG_FULL")
    require(bench, "log full", ("log dropped",), problems)
    report(dut, "log_full_and_map", problems)


@cocotb.test()
async def error_responses(dut):
    """Read and write error responses give type 1 records, counts and the capture."""
    env = TopEnv(dut, seed=24)
    await env.reset()
    backpressure(env, 0.3)
    cfg = small_config()
    cfg.storm_lane = 2
    read_bad = cfg.map.encode(Phys(0, 1, 0, 1, 2))
    write_bad = cfg.map.encode(Phys(0, 0, 1, 0, 3))
    env.ctrl.error_addr[("r", read_bad)] = 2
    env.ctrl.error_addr[("r", cfg.map.encode(Phys(0, 0, 0, 0, 1)))] = 3
    env.ctrl.error_addr[("w", write_bad)] = 3
    env.ctrl.read_error_prob = 0.02
    env.ctrl.write_error_prob = 0.02
    program = march_c_minus(0, BG_KEYED, FAST_ROW) + [end()]
    bench, problems = await run_program(env, cfg, program, faults=[DeadLane(3, 0)])
    env.ctrl.error_addr.clear()
    env.ctrl.read_error_prob = 0.0
    env.ctrl.write_error_prob = 0.0
    irq = await env.read("IRQ_STATUS")
    if not irq & (1 << 7):
        problems.append(f"IRQ_STATUS {irq:#x} without WRITE_ERROR")
    require(bench, "errors", ("read error record",), problems)
    if bench.reference.fmap.werr_first is None:
        problems.append("case had no write error")
    report(dut, "error_responses", problems)


@cocotb.test()
async def stray_response_fatal(dut):
    """A stray BIST response is dropped and counted, the run goes fatal, soft reset recovers."""
    env = TopEnv(dut, seed=25)
    await env.reset()
    env.ctrl.read_latency = (40, 80)
    cfg = small_config()
    program = march_c_minus(3, BG_SOLID, FAST_ROW) + [end()]
    await env.configure(cfg)
    await env.load_program(program)
    bench = env.attach(cfg, program)
    await env.start()
    while len(bench.ar_cycles) < 10:
        await RisingEdge(dut.clk)
    # local ID 127 is used by no BIST write, since write IDs stop at 63
    bench.ids.expect_stray("b", 127)
    env.ctrl.inject_stray("b", 0, 127)
    problems = []
    if not await wait_state_change(env, (STATE_FATAL,), 64):
        problems.append(f"STATE not fatal after a stray B: {await env.status()}")
    status = await env.status()
    if status.error != ERR_STRAY:
        problems.append(f"ERROR {status.error} after a stray B, expected {ERR_STRAY}")
    if await env.read("STRAY_COUNT") != 1:
        problems.append("STRAY_COUNT not 1 after one stray B")
    irq = await env.read("IRQ_STATUS")
    if not irq & (1 << 2):
        problems.append(f"IRQ_STATUS {irq:#x} without FATAL")
    await env.soft_reset()
    bench.detach()
    for _ in range(4000):
        status = await env.status()
        if not status.srst_busy and env.ctrl.idle():
            break
        await ClockCycles(dut.clk, 8)
    if status.srst_busy or status.state != STATE_IDLE:
        problems.append(f"after soft reset: {status}")
    env.ctrl.read_latency = (5, 40)
    bench, found = await run_program(env, cfg, march_c_minus(0) + [end()])
    problems += [f"after fatal: {line}" for line in found]
    report(dut, "stray_response_fatal", problems)


# ============================================================================
# Random programs
# ============================================================================
def random_fault(rng, cfg):
    geo = cfg.geometry

    def cell(row=None, column=None):
        return Cell(0, rng.randint(0, geo.bg), rng.randint(0, geo.ba),
                    rng.randint(0, geo.row) if row is None else row,
                    rng.randint(0, 8 * geo.col + 7) if column is None else column,
                    rng.randint(0, 71))

    kind = rng.choice(("stuck", "transition", "coupling", "row", "column", "lane"))
    if kind == "stuck":
        return StuckAt(cell(), rng.randint(0, 1))
    if kind == "transition":
        return Transition(cell(), rng.random() < 0.5)
    if kind == "coupling":
        aggressor = cell()
        victim = Cell(aggressor.rank, aggressor.bg, aggressor.ba, aggressor.row,
                      min(8 * geo.col + 7, max(0, aggressor.column + rng.randint(-9, 9))),
                      rng.randint(0, 71))
        return Coupling(aggressor, victim, rng.choice(("rise", "fall", "any")),
                        rng.choice((0, 1, "invert")))
    if kind == "row":
        return RowFault(0, rng.randint(0, geo.bg), rng.randint(0, geo.ba),
                        rng.randint(0, geo.row), rng.choice((0, 1, "invert")))
    if kind == "column":
        return ColumnFault(0, rng.randint(0, geo.bg), rng.randint(0, geo.ba),
                           rng.randint(0, 8 * geo.col + 7), rng.randint(0, 1),
                           lanes=rng.sample(range(72), rng.randint(1, 3)))
    return DeadLane(rng.randint(0, 71), rng.randint(0, 1))


def random_range(rng, geo):
    first = Phys(0, rng.randint(0, geo.bg), rng.randint(0, geo.ba), rng.randint(0, geo.row),
                 rng.randint(0, geo.col))
    last = Phys(0, rng.randint(first.bg, geo.bg), rng.randint(first.ba, geo.ba),
                min(geo.row, first.row + rng.randint(0, 2)),
                min(geo.col, first.col + rng.randint(0, 3)))
    return Range(first, last)


def random_program(rng):
    """Elements with random ops, orders and backgrounds (5 to 7 read as solid), in loops.

    Loops are placed without regard to the nesting rules, so some programs
    end in a program error, which the model predicts as well.
    """
    program = [element(3, False, FAST_COL, rng.randint(0, 4), "w0")]
    while len(program) < rng.randint(6, 14):
        if rng.random() < 0.2 and len(program) < 10:
            body = rng.randint(1, 3)
            program.append(loop(len(program) + body, rng.randint(1, 3)))
            continue
        ops = [(rng.random() < 0.5, rng.random() < 0.5) for _ in range(rng.randint(1, 6))]
        program.append(element(rng.randint(0, 3), rng.random() < 0.5, rng.randint(0, 2),
                               rng.randint(0, 7), ops))
    # a loop whose body runs past the program's last element ends at that element
    last = len(program) - 1
    program = [word if (word >> 60) != 2 or (word & 0x3F) <= last
               else (word & ~0x3F) | last for word in program]
    if (program[-1] >> 60) == 2:
        program.pop()
    return program + [end()]


@cocotb.test()
async def random_programs(dut):
    """Random programs, ranges, faults, error responses and storm thresholds vs the model."""
    env = TopEnv(dut, seed=81)
    await env.reset()
    rng = random.Random(8101 + int(cocotb.RANDOM_SEED))
    problems = []
    backgrounds = set()
    loops = 0
    for run in range(6):
        backpressure(env, rng.choice((0.0, 0.2, 0.4)), interleave=True)
        env.ctrl.read_error_prob = rng.choice((0.0, 0.0, 0.01))
        env.ctrl.write_error_prob = rng.choice((0.0, 0.0, 0.01))
        cfg = small_config(seed=rng.getrandbits(64), bg_word=rng.getrandbits(72))
        cfg.geometry = Phys(rank=0, bg=1, ba=1, row=3, col=3)
        cfg.ranges = [random_range(rng, cfg.geometry) for _ in range(3)]
        cfg.ranges.append(Range(Phys(0, 0, 0, 0, 0), Phys(0, 1, 1, 3, 3)))
        cfg.storm_lane, cfg.storm_row, cfg.storm_col = (rng.choice((0, 1, 2, 5))
                                                        for _ in range(3))
        program = random_program(rng)
        backgrounds |= {(word >> 5) & 7 for word in program if (word >> 60) == 1}
        loops += sum(1 for word in program if (word >> 60) == 2)
        faults = [random_fault(rng, cfg) for _ in range(rng.randint(0, 3))]
        dut._log.info(f"run {run}: program {[hex(word) for word in program]}")
        bench, found = await run_program(env, cfg, program, faults=faults,
                                         expect_state=None)
        state, _, _ = bench.reference.expected_status()
        if bench.status.state != state:
            found.append(f"STATE {bench.status.state}, model {state}")
        problems += [f"run {run}: {line}" for line in found]
    dut._log.info(f"backgrounds {sorted(backgrounds)}, {loops} loops")
    if not backgrounds & {5, 6, 7} or not loops:
        problems.append(f"backgrounds {sorted(backgrounds)} and {loops} loops: "
                        "reserved backgrounds or loops not reached")
    report(dut, "random_programs", problems)


@cocotb.test()
async def random_aborts(dut):
    """ABORT at a random point of random programs, with backpressure and held channels."""
    env = TopEnv(dut, seed=83)
    await env.reset()
    rng = random.Random(8301 + int(cocotb.RANDOM_SEED))
    problems = []
    aborted = 0
    for run in range(6):
        backpressure(env, rng.choice((0.1, 0.3)), interleave=True)
        cfg = small_config(seed=rng.getrandbits(64), bg_word=rng.getrandbits(72))
        cfg.geometry = Phys(rank=0, bg=1, ba=1, row=3, col=3)
        cfg.ranges = [random_range(rng, cfg.geometry) for _ in range(3)]
        cfg.ranges.append(Range(Phys(0, 0, 0, 0, 0), Phys(0, 1, 1, 3, 3)))
        program = random_program(rng)
        faults = [random_fault(rng, cfg) for _ in range(rng.randint(0, 2))]
        dut._log.info(f"run {run}: program {[hex(word) for word in program]}")
        await env.configure(cfg)
        await env.load_program(program)
        bench = env.attach(cfg, program, faults)
        await env.start()
        wait = rng.randint(20, 1500)
        held = rng.choice((None, "w", "aw", "b", "r"))
        await ClockCycles(dut.clk, wait)
        if held:
            env.ctrl.hold(held, rng.randint(20, 200))
        owed = env.ctrl.outstanding_reads() + env.ctrl.outstanding_writes()
        await env.abort()
        status = await env.wait_final(RUN_TIMEOUT)
        await env.wait_idle_controller()
        await ClockCycles(dut.clk, 20)
        bench.detach()
        found = list(bench.scoreboard_errors())
        expected_state, error, index = bench.reference.expected_status()
        total = bench.reference.total_reads() + bench.reference.total_writes()
        issued = bench.requests.bist_reads + bench.requests.bist_writes
        if status.state == STATE_ABORTED:
            aborted += 1
            # An ABORT while stopping after a program error, or while responses
            # are owed, ends in aborted with every op issued.
            if expected_state == STATE_PROG_ERROR and issued >= total:
                if (status.error, status.error_index) != (error, index):
                    found.append(f"ERROR {status.error} index {status.error_index} not kept "
                                 f"by the ABORT, expected {error} index {index}")
            elif issued >= total and not owed:
                found.append("aborted after every op was issued and answered")
        elif status.state != expected_state:
            found.append(f"STATE {status.state}, expected aborted or {expected_state}")
        if env.ctrl.unpaired():
            found.append("controller left with AW or W unpaired")
        if bench.ids.outstanding(0):
            found.append(f"{bench.ids.outstanding(0)} BIST IDs never answered")
        seen = await env.results()
        found += bench.compare_resolved(seen)
        dut._log.info(f"run {run}: ABORT after {wait} cycles, {held} held, {status}, "
                      f"{issued} of {total} ops issued")
        problems += [f"run {run}: {line}" for line in found]
    if not aborted:
        problems.append("no run ended aborted")
    report(dut, "random_aborts", problems)


# ============================================================================
# Element fence
# ============================================================================
def fence_hold(env, cycles=200):
    """Hold AW and W for cycles at the reads and writes that end or open a pass.

    A read hook holds the writes of the last steps while their reads return,
    and a write hook leaves the W beat of a pass's last write owed.
    """
    state = {"pass": None, "holds": 0}

    def hold(step):
        if step.index_in_pass >= step.pass_size - 2 or step.pass_index != state["pass"]:
            env.ctrl.hold("aw", cycles)
            env.ctrl.hold("w", cycles)
            state["holds"] += 1
        state["pass"] = step.pass_index

    def on_read(beat):
        if beat.txn.user is not None:
            hold(beat.txn.user.step)

    def on_write(beat):
        if beat.txn.user is not None:
            hold(beat.txn.user[0])

    env.ctrl.ar_hook.append(on_read)
    env.ctrl.on_aw.append(on_write)

    def remove():
        env.ctrl.ar_hook.remove(on_read)
        env.ctrl.on_aw.remove(on_write)

    return state, remove


@cocotb.test()
async def element_fence(dut):
    """March C- on one address and on four, with AW and W held 200 cycles at pass ends."""
    env = TopEnv(dut, seed=31)
    await env.reset()
    problems = []
    for range_sel in (1, 2):
        cfg = small_config()
        program = march_c_minus(range_sel, BG_CHECKER, FAST_COL) + [end()]
        env.ctrl.read_latency = (2, 30)
        env.ctrl.write_latency = (2, 30)
        await env.configure(cfg)
        await env.load_program(program)
        bench = env.attach(cfg, program)
        holds, remove = fence_hold(env)
        await env.start()
        status = await env.wait_final(RUN_TIMEOUT)
        await env.wait_idle_controller()
        remove()
        bench.detach()
        dut._log.info(f"range {range_sel}: {holds['holds']} holds of AW and W")
        if holds["holds"] < 6:
            problems.append(f"range {range_sel}: only {holds['holds']} holds, "
                            "pass boundaries not reached")
        problems += [f"range {range_sel}: {line}" for line in bench.scoreboard_errors()]
        if status.state != STATE_DONE:
            problems.append(f"range {range_sel}: {status}")
        seen = await env.results()
        problems += [f"range {range_sel}: {line}" for line in bench.compare_resolved(seen)]
        if seen["FAIL_COUNT"]:
            problems.append(f"range {range_sel}: {seen['FAIL_COUNT']} fails on a good memory")
    report(dut, "element_fence", problems)


# ============================================================================
# Abort and soft reset
# ============================================================================
@cocotb.test()
async def abort_with_w_owed(dut):
    """ABORT while the controller holds WREADY ends aborted with every ID answered once."""
    env = TopEnv(dut, seed=41)
    await env.reset()
    backpressure(env, 0.2)
    cfg = small_config()
    program = [element(3, False, FAST_COL, BG_SOLID, "w0"),
               element(3, False, FAST_ROW, BG_SOLID, "r0,w1"),
               element(3, True, FAST_ROW, BG_SOLID, "r1,w0"),
               element(3, False, FAST_COL, BG_SOLID, "r0"), end()]
    await env.configure(cfg)
    await env.load_program(program)
    bench = env.attach(cfg, program)
    await env.start()

    # locked register and second START while busy
    await env.write("GEOM_ROW", 0x155, error_expected=True)
    await env.write("CTRL", CTRL_START, error_expected=True)
    problems = []
    if await env.read("GEOM_ROW") != cfg.geometry.row:
        problems.append("GEOM_ROW written while busy")

    # hold W in the second element until a write owes its W beat
    while len(bench.ar_cycles) < 20:
        await RisingEdge(dut.clk)
    env.ctrl.hold_on["w"] = True
    for _ in range(3000):
        if env.ctrl.writes_owing_w():
            break
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 20)
    owed = env.ctrl.writes_owing_w()
    await env.abort()
    left_running = await wait_state_change(env, (STATE_ABORTED, STATE_ABORTING), 16)
    if not left_running:
        problems.append("STATE neither aborting nor aborted 16 cycles after ABORT")
    await ClockCycles(dut.clk, 100)
    env.ctrl.hold_on["w"] = False
    status = await env.wait_final(RUN_TIMEOUT)
    await env.wait_idle_controller()
    await ClockCycles(dut.clk, 50)
    bench.detach()
    if status.state != STATE_ABORTED:
        problems.append(f"STATE {status.state}, expected aborted")
    if env.ctrl.unpaired():
        problems.append("controller left with AW or W unpaired")
    if bench.ids.outstanding(0):
        problems.append(f"{bench.ids.outstanding(0)} BIST IDs never answered")
    total = bench.reference.total_reads() + bench.reference.total_writes()
    if bench.requests.bist_reads + bench.requests.bist_writes >= total:
        problems.append("every op of the program was issued, ABORT had no effect")
    problems += bench.scoreboard_errors()
    seen = await env.results()
    problems += bench.compare_resolved(seen)
    dut._log.info(f"abort: {owed} writes owed W at ABORT, {bench.requests.bist_reads} reads "
                  f"and {bench.requests.bist_writes} writes of {total} ops issued, "
                  f"{seen['READ_COUNT']} reads returned")
    if not owed:
        problems.append("no write owed W when ABORT was written, case not reached")

    # a new run after the abort
    bench, found = await run_program(env, cfg, march_c_minus(0) + [end()])
    problems += [f"after abort: {line}" for line in found]
    report(dut, "abort_with_w_owed", problems)


@cocotb.test()
async def soft_reset_in_flight(dut):
    """SOFT_RESET with reads and writes in flight, then a clean run."""
    env = TopEnv(dut, seed=51)
    await env.reset()
    env.ctrl.read_latency = (150, 300)
    env.ctrl.write_latency = (150, 300)
    cfg = small_config()
    program = [element(3, False, FAST_COL, BG_KEYED, "w0"),
               element(3, False, FAST_ROW, BG_KEYED, "r0,w1"),
               element(3, False, FAST_ROW, BG_KEYED, "r1"), end()]
    await env.configure(cfg)
    await env.load_program(program)
    bench = env.attach(cfg, program)
    await env.start()
    while not (len(bench.ar_cycles) > 4 and env.ctrl.outstanding_reads() > 2
               and env.ctrl.outstanding_writes() > 2):
        await RisingEdge(dut.clk)
    problems = []
    in_flight = (env.ctrl.outstanding_reads(), env.ctrl.outstanding_writes())
    await env.soft_reset()
    bench.detach()
    if not await wait_state_change(env, (STATE_IDLE,), 16):
        problems.append("STATE not idle 16 cycles after SOFT_RESET")
    status = await env.status()
    if not status.srst_busy and not env.ctrl.idle():
        problems.append("SRST_BUSY clear while BIST responses are owed")
    if status.srst_busy:
        await env.start(error_expected=True)
    for _ in range(4000):
        status = await env.status()
        if not status.srst_busy:
            break
        await ClockCycles(dut.clk, 8)
    if status.srst_busy:
        problems.append("SRST_BUSY never cleared")
    if not env.ctrl.idle():
        problems.append("SRST_BUSY cleared with responses still owed")
    for name in ("LOG_COUNT", "READ_COUNT", "FAIL_COUNT", "STRAY_COUNT"):
        value = await env.read(name)
        if value:
            problems.append(f"{name} {value} after soft reset")
    if env.ctrl.unpaired():
        problems.append("controller left with AW or W unpaired")
    dut._log.info(f"soft reset with {in_flight[0]} reads and {in_flight[1]} writes in flight")

    env.ctrl.read_latency = (5, 40)
    env.ctrl.write_latency = (5, 40)
    bench, found = await run_program(env, cfg, march_c_minus(0, BG_KEYED) + [end()])
    problems += [f"after soft reset: {line}" for line in found]
    report(dut, "soft_reset_in_flight", problems)


RESET_LOW_OUTPUTS = (
    ["ddr_axi_awvalid", "ddr_axi_wvalid", "ddr_axi_arvalid", "ddr_axi_bready",
     "ddr_axi_rready", "apb_pready", "irq"]
    + [f"{port}_axi_{name}" for port in ("tm", "cpu")
       for name in ("awready", "wready", "arready", "bvalid", "rvalid")]
)


async def apb_read_first_cycle(env, offset):
    """APB read whose setup phase is the first cycle after the reset ends."""
    dut = env.dut
    dut.rst_n.value = 1
    dut.apb_psel.value = 1
    dut.apb_paddr.value = offset
    dut.apb_pwrite.value = 0
    dut.apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(16):
        await FallingEdge(dut.clk)
        if int(dut.apb_pready.value):
            break
    data = int(dut.apb_prdata.value)
    error = int(dut.apb_pslverr.value)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    return data, error


@cocotb.test()
async def block_reset_mid_run(dut):
    """Block reset with BIST reads and writes in flight, an APB read in the first cycle after."""
    env = TopEnv(dut, seed=91)
    await env.reset()
    backpressure(env, 0.2)
    env.ctrl.read_latency = (60, 120)
    cfg = small_config()
    program = [element(3, False, FAST_COL, BG_KEYED, "w0"),
               element(3, False, FAST_ROW, BG_KEYED, "r0,w1"), end()]
    await env.configure(cfg)
    await env.write("IRQ_ENABLE", 0xFF)
    await env.load_program(program)
    bench = env.attach(cfg, program)
    await env.start()
    while not (len(bench.ar_cycles) > 4 and env.ctrl.outstanding_reads() > 2
               and env.ctrl.outstanding_writes() > 0):
        await RisingEdge(dut.clk)
    bench.detach()
    problems = list(bench.scoreboard_errors())

    # every valid and ready low while the reset is sampled low
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    for _ in range(8):
        await FallingEdge(dut.clk)
        high = [name for name in RESET_LOW_OUTPUTS if int(getattr(dut, name).value) != 0]
        if high:
            problems.append(f"high during reset: {high}")
            break
        await RisingEdge(dut.clk)

    data, error = await apb_read_first_cycle(env, 0x000)
    if (data, error) != (0x4F574D42, 0):
        problems.append(f"ID read in the first cycle after reset gave {data:#x}, "
                        f"PSLVERR {error}")
    resets = {"STATUS": 0, "MODE": 1, "IRQ_STATUS": 0, "IRQ_ENABLE": 0,
              "GEOM_ROW": 0x1FFFF, "GEOM_BANK": 0x3337F, "PORT_WEIGHT": 0x101,
              "LOG_COUNT": 0, "READ_COUNT": 0, "FAIL_COUNT": 0, "STRAY_COUNT": 0,
              "WRITE_ERR_COUNT": 0, "WERR_INFO": 0}
    for name, value in resets.items():
        seen = await env.read(name)
        if seen != value:
            problems.append(f"{name} {seen:#x} after reset, expected {value:#x}")
    map_words = AddressMap().registers()
    for index, value in enumerate(map_words):
        seen = await env.read(0x080 + 4 * index)
        if seen != value:
            problems.append(f"MAP{index} {seen:#x} after reset, expected {value:#x}")

    env.ctrl.read_latency = (5, 40)
    bench, found = await run_program(env, cfg, march_c_minus(0, BG_KEYED) + [end()])
    problems += [f"after reset: {line}" for line in found]
    report(dut, "block_reset_mid_run", problems)


# ============================================================================
# Program errors
# ============================================================================
@cocotb.test()
async def program_errors(dut):
    """Each check of the program store stops the run with its code and index."""
    env = TopEnv(dut, seed=61)
    await env.reset()
    backpressure(env, 0.2)
    cfg = small_config()
    cfg.ranges[3] = Range(Phys(0, 0, 0, 3, 0), Phys(0, 0, 0, 2, 0))
    cfg.ranges[1] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 0, 0, 8, 0))
    ok = element(2, False, FAST_COL, BG_SOLID, "w0,r0")
    cases = [
        ("op count 0", [ok, element(2, ops="r0", count=0), end()], ERR_EMPTY, 1),
        ("op count 7", [ok, ok, element(2, ops="r0", count=7), end()], ERR_EMPTY, 2),
        ("loop count 0", [ok, loop(3, 0), ok, ok, end()], ERR_LOOP, 1),
        ("loop last not above", [ok, loop(1, 2), ok, end()], ERR_LOOP, 1),
        ("loop nesting five", [loop(6, 2), loop(6, 1), loop(6, 1), loop(6, 1), loop(6, 1),
                               ok, ok, end()], ERR_LOOP, 4),
        ("inner loop past outer", [ok, loop(4, 2), loop(5, 2), ok, ok, ok, end()], ERR_LOOP, 2),
        ("range first above last", [ok, element(3), end()], ERR_RANGE, 1),
        ("range above geometry", [ok, ok, ok, element(1), end()], ERR_RANGE, 3),
        ("unknown opcode", [ok, 7 << 60, end()], ERR_OPCODE, 1),
        ("error inside a loop", [loop(2, 3), ok, element(3), end()], ERR_RANGE, 2),
        ("past instruction 63", [element(2, ops="w0")] * 64, ERR_OPCODE, 63),
    ]
    problems = []
    for name, program, code, index in cases:
        bench, found = await run_program(env, cfg, program, expect_state=STATE_PROG_ERROR)
        problems += [f"{name}: {line}" for line in found]
        if (bench.reference.run.error, bench.reference.run.error_index) != (code, index):
            problems.append(f"{name}: model gives {bench.reference.run.error} at "
                            f"{bench.reference.run.error_index}, case wants {code} at {index}")
        irq = await env.read("IRQ_STATUS")
        if not irq & 2:
            problems.append(f"{name}: IRQ_STATUS {irq:#x} without PROG_ERROR")
        await env.write("IRQ_STATUS", 0xFF)

    # map check refuses START
    bad = small_config()
    select = list(AddressMap().select)
    select[3] = select[4]
    bad.map = AddressMap(select)
    await env.configure(bad)
    await env.load_program([ok, end()])
    await env.start()
    await ClockCycles(dut.clk, 50)
    status = await env.status()
    irq = await env.read("IRQ_STATUS")
    if status.error != ERR_MAP or status.busy:
        problems.append(f"bad map: {status}, expected ERROR {ERR_MAP} and not busy")
    if not irq & (1 << 5):
        problems.append(f"bad map: IRQ_STATUS {irq:#x} without MAP_ERROR")
    if env.ctrl.outstanding_reads() or env.ctrl.outstanding_writes():
        problems.append("bad map: BIST traffic after a refused START")
    report(dut, "program_errors", problems)


# ============================================================================
# Streaming
# ============================================================================
def steady_rate(cycles, trim):
    """Accepted handshakes per cycle with the ramps at both ends left out."""
    if len(cycles) < 2 * trim + 2:
        return 0.0
    middle = cycles[trim:len(cycles) - trim]
    return (len(middle) - 1) / max(1, middle[-1] - middle[0])


@cocotb.test()
async def streaming_rate(dut):
    """Sequential write, read and read-then-write elements against the streaming controller."""
    env = TopEnv(dut, seed=71)
    await env.reset()
    env.ctrl.streaming(True)
    env.ctrl.read_sample = "return"
    env.ctrl.write_commit = "complete"
    cfg = small_config()
    cfg.geometry = Phys(rank=0, bg=3, ba=3, row=63, col=127)
    cfg.ranges[0] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 3, 3, 0, 127))
    cfg.ranges[1] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 0, 1, 63, 7))
    cfg.ranges[2] = Range(Phys(0, 1, 0, 0, 0), Phys(0, 1, 0, 0, 63))
    program = [element(0, False, FAST_COL, BG_SOLID, "w0"),
               element(0, False, FAST_COL, BG_SOLID, "r0"),
               element(1, False, FAST_ROW, BG_SOLID, "w0"),
               element(1, False, FAST_ROW, BG_SOLID, "r0,w1"),
               element(2, False, FAST_COL, BG_SOLID, "r0,w1"),
               end()]
    bench, problems = await run_program(env, cfg, program, timeout=400_000)
    if bench.seen["FAIL_COUNT"]:
        problems.append(f"{bench.seen['FAIL_COUNT']} fails on a good memory")

    # element of every AW from the fences: AWs between two read elements
    ars = {index: [cycle for cycle, element_index in bench.ar_elements
                   if element_index == index] for index in (1, 3, 4)}
    writes = [cycle for cycle in bench.aw_cycles if cycle < min(ars[1])]
    mixed_row = [cycle for cycle in bench.aw_cycles if min(ars[3]) <= cycle <= max(ars[3]) + 200
                 and cycle < min(ars[4])] + ars[3]
    mixed_col = [cycle for cycle in bench.aw_cycles if cycle >= min(ars[4])] + ars[4]
    trim = 64
    rates = [
        ("write", steady_rate(writes, trim)),
        ("read", steady_rate(ars[1], trim)),
        ("read-then-write, fast row", steady_rate(sorted(mixed_row), trim)),
        ("read-then-write, fast column", steady_rate(sorted(mixed_col), 8)),
    ]
    for name, rate in rates:
        dut._log.info(f"streaming {name} rate {rate:.3f}")
        print(f"streaming {name} rate {rate:.3f}")
    for name, rate in rates[:2]:
        if rate < 0.9:
            problems.append(f"streaming {name} rate {rate:.3f} below 0.9")
    report(dut, "streaming_rate", problems)
