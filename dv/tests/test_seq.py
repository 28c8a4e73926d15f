# ============================================================================
# test_seq.py : sequencer unit tests against the walk model
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import walk_model as wm

# ============================================================================
# Encodings
# ============================================================================
ST_IDLE, ST_WAIT, ST_ACTIVE, ST_ABORTING = 0, 1, 2, 3
ST_DONE, ST_ABORTED, ST_PROG_ERROR, ST_FATAL, ST_STOPPING = 4, 5, 6, 7, 8
FINAL_STATES = (ST_DONE, ST_ABORTED, ST_PROG_ERROR, ST_FATAL)

GEOMETRY_FULL = {"col": 127, "row": 0x1FFFF, "ba": 3, "bg": 3, "rank": 3}
ZERO = {name: 0 for name in wm.FIELDS}
CYCLE_LIMIT = 20000

# Cycles from a step handshake at the address map output to issue_idle low:
# the register on issue_idle, which sees the handshake itself
ISSUE_IDLE_DROP = 1

# Steps that can still leave the address map after a stop: the sequencer's
# step register and the two slots of the address map buffer
STEPS_IN_FLIGHT = 3

# Reset address map of the interface specification, physical bit -> AXI bit
RESET_SELECTS = ([6 + c for c in range(7)] + [17 + r for r in range(17)]
                 + [15, 16] + [13, 14] + [34, 35])


def pack_map(selects):
    return sum(sel << (6 * bit) for bit, sel in enumerate(selects))


def encode(selects, phys):
    addr = 0
    for bit, sel in enumerate(selects):
        if (phys >> bit) & 1:
            addr |= 1 << sel
    return addr


def span(col=(0, 0), row=(0, 0), ba=(0, 0), bg=(0, 0), rank=(0, 0)):
    pairs = {"col": col, "row": row, "ba": ba, "bg": bg, "rank": rank}
    return ({k: v[0] for k, v in pairs.items()},
            {k: v[1] for k, v in pairs.items()})


def pack_ranges(ranges):
    value = 0
    for index, (first, last) in enumerate(ranges):
        word = (wm.pack_phys(first) << 30) | wm.pack_phys(last)
        value |= word << (60 * index)
    return value


def pack_windows(windows):
    value = 0
    for index, (valid, rank, row_first, row_last) in enumerate(windows):
        word = (valid << 36) | (rank << 34) | (row_first << 17) | row_last
        value |= word << (37 * index)
    return value


# ============================================================================
# Testbench
# ============================================================================
class Bench:
    def __init__(self, dut, seed, ready_chance=0.7):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_chance = ready_chance
        self.steps = []
        self.events = []
        self.cycle = 0
        self.states = []
        self.step_cycles = []
        self.issue_idle = 1
        self.busy_after_step = 0
        self.hold_busy = 0
        self.flight = None
        self.trace = []

    async def start_clock(self):
        cocotb.start_soon(Clock(self.dut.clk, 3200, unit="ps").start())

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("mode", "diag_index", "geometry", "ranges", "windows",
                     "prog_we", "prog_waddr", "prog_wdata", "cmd_start",
                     "cmd_abort", "cmp_busy", "fmap_busy", "fatal",
                     "fatal_code", "step_ready", "window_commit",
                     "window_changed", "window_new", "drain_busy"):
            getattr(dut, name).value = 0
        dut.map.value = pack_map(RESET_SELECTS)
        dut.issue_idle.value = 1
        dut.mission_drained.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def load(self, program, cfg):
        dut = self.dut
        words = list(program) + [0] * (wm.PROG_DEPTH - len(program))
        await FallingEdge(dut.clk)
        for index, word in enumerate(words):
            dut.prog_we.value = 1
            dut.prog_waddr.value = index
            dut.prog_wdata.value = word
            await FallingEdge(dut.clk)
        dut.prog_we.value = 0
        dut.mode.value = cfg.mode
        dut.diag_index.value = cfg.diag_index
        dut.geometry.value = wm.pack_phys(cfg.geometry)
        dut.ranges.value = pack_ranges(cfg.ranges)
        dut.windows.value = pack_windows(cfg.windows)

    async def monitor(self):
        """Samples the step channel and events once a cycle, drives ready
        and a small issue model that goes busy after each accepted step."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() < self.ready_chance)
            dut.step_ready.value = ready
            if self.busy_after_step > 0:
                self.busy_after_step -= 1
            idle = int(self.busy_after_step == 0 and self.hold_busy == 0)
            if self.flight is not None:
                driven = self.cycle + 1
                idle = int(not any(low <= driven <= high for low, high in self.flight))
            dut.issue_idle.value = idle
            await ReadOnly()
            self.cycle += 1
            valid = int(dut.step_valid.value)
            self.states.append(int(dut.state.value))
            self.trace.append({
                "state": self.states[-1],
                "busy": int(dut.windows_busy.value),
                "engine_idle": int(dut.engine_idle.value),
                "sent": valid and ready,
                "element": int(dut.step_element.value),
            })
            if valid and ready:
                self.steps.append(self.sample_step())
                self.step_cycles.append(self.cycle)
                self.busy_after_step = self.rng.randint(0, 12)
                if self.flight is not None:
                    low = self.cycle + ISSUE_IDLE_DROP
                    self.flight.append((low, low + self.rng.randint(0, 12)))
            for name in ("ev_done", "ev_prog_error", "ev_fatal", "run_start"):
                if int(getattr(dut, name).value):
                    self.events.append((self.cycle, name))

    def sample_step(self):
        dut = self.dut
        count = int(dut.step_op_count.value)
        ops_word = int(dut.step_ops.value)
        ops = [((ops_word >> (2 * k)) & 1, (ops_word >> (2 * k + 1)) & 1)
               for k in range(count)]
        phys = int(dut.step_phys.value)
        assert int(dut.step_addr.value) == encode(RESET_SELECTS, phys), \
            "step address not the encoded physical address"
        return {
            "phys": int(dut.step_phys.value),
            "ops": ops,
            "background": int(dut.step_background.value),
            "element": int(dut.step_element.value),
            "iteration": int(dut.step_iteration.value),
            "fence": int(dut.step_fence.value),
            "row_order": int(dut.step_row_order.value),
        }

    async def pulse(self, name):
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 1
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    async def wait_final(self, limit=CYCLE_LIMIT):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            state = int(self.dut.state.value)
            if state in FINAL_STATES:
                # Let the monitor sample the cycle of the change
                await FallingEdge(self.dut.clk)
                await FallingEdge(self.dut.clk)
                return state
        raise AssertionError("run did not finish within %d cycles" % limit)

    async def run(self, program, cfg):
        self.steps = []
        self.events = []
        await self.load(program, cfg)
        await self.pulse("cmd_start")
        return await self.wait_final()

    def check_outcome(self, state, expected, label):
        dut = self.dut
        compare_steps(self.steps, expected.steps, label)
        if expected.error:
            assert state == ST_PROG_ERROR, "%s: state %d" % (label, state)
            assert int(dut.error.value) == expected.error, \
                "%s: error %d, expected %d" % (label, int(dut.error.value),
                                               expected.error)
            assert int(dut.error_index.value) == expected.index, \
                "%s: index %d, expected %d" % (
                    label, int(dut.error_index.value), expected.index)
            assert sum(1 for _, n in self.events if n == "ev_prog_error") == 1
        else:
            assert state == ST_DONE, "%s: state %d" % (label, state)
            assert int(dut.error.value) == 0
            assert sum(1 for _, n in self.events if n == "ev_done") == 1
        assert sum(1 for _, n in self.events if n == "run_start") == 1


def compare_steps(seen, expected, label):
    for number, (got, want) in enumerate(zip(seen, expected)):
        if got != want:
            raise AssertionError(
                "%s: step %d differs\n  seen     %s (%s)\n  expected %s (%s)"
                % (label, number, got, wm.unpack_phys(got["phys"]), want,
                   wm.unpack_phys(want["phys"])))
    assert len(seen) == len(expected), \
        "%s: %d steps, expected %d" % (label, len(seen), len(expected))


async def bench_up(dut, seed, ready_chance=0.7):
    bench = Bench(dut, seed, ready_chance)
    await bench.start_clock()
    await bench.reset()
    cocotb.start_soon(bench.monitor())
    return bench


def small_config(ranges, mode=wm.MODE_OFFLINE, windows=None, diag_index=0):
    ranges = list(ranges) + [span()] * (4 - len(ranges))
    return wm.Config(ranges, dict(GEOMETRY_FULL), mode, windows, diag_index)


# ============================================================================
# Walks
# ============================================================================
@cocotb.test()
async def walk_every_order(dut):
    """Every fast axis code and direction over a range where all fields vary."""
    bench = await bench_up(dut, 11)
    ranges = [span(col=(1, 3), row=(5, 7), ba=(0, 1), bg=(1, 2), rank=(2, 3)),
              span(col=(126, 127), row=(0x1FFFE, 0x1FFFF), ba=(2, 3),
                   bg=(0, 1), rank=(0, 1)),
              span(col=(9, 9), row=(300, 300), ba=(3, 3), bg=(2, 2),
                   rank=(1, 1))]
    cfg = small_config(ranges)
    program = []
    for fast in range(4):
        for down in range(2):
            for range_sel in range(3):
                program.append(wm.element(range_sel, [(0, 0)], down, fast))
    program.append(wm.end())
    state = await bench.run(program, cfg)
    bench.check_outcome(state, wm.run_program(program, cfg), "orders")


@cocotb.test()
async def walk_random_ranges(dut):
    """Random ranges, orders, backgrounds and op lists."""
    bench = await bench_up(dut, 12, ready_chance=0.5)
    rng = random.Random(1212)
    for trial in range(6):
        ranges = []
        for _ in range(4):
            first, last = {}, {}
            for name, width in wm.WIDTHS.items():
                low = rng.randrange(1 << width)
                size = rng.choice([0, 0, 1, 2]) if name != "col" else \
                    rng.choice([0, 1, 3])
                high = min(low + size, (1 << width) - 1)
                first[name], last[name] = low, high
            ranges.append((first, last))
        cfg = small_config(ranges)
        program = []
        for _ in range(rng.randint(3, 8)):
            ops = [(rng.randint(0, 1), rng.randint(0, 1))
                   for _ in range(rng.randint(1, 6))]
            program.append(wm.element(rng.randrange(4), ops, rng.randint(0, 1),
                                      rng.randrange(3), rng.randrange(8)))
        program.append(wm.end())
        state = await bench.run(program, cfg)
        bench.check_outcome(state, wm.run_program(program, cfg),
                            "random %d" % trial)


@cocotb.test()
async def walk_full_small_geometry(dut):
    """A full range of a small geometry, both directions, row fastest."""
    bench = await bench_up(dut, 13, ready_chance=0.9)
    first = dict(ZERO)
    last = {"col": 3, "row": 3, "ba": 1, "bg": 1, "rank": 1}
    cfg = wm.Config([(first, last)] + [span()] * 3, last)
    program = [wm.element(0, [(1, 0)], 0, 1), wm.element(0, [(0, 0), (1, 1)], 1, 1),
               wm.end()]
    state = await bench.run(program, cfg)
    bench.check_outcome(state, wm.run_program(program, cfg), "full")


# ============================================================================
# Loops, fences and row order
# ============================================================================
@cocotb.test()
async def loops_nested(dut):
    """Loops two to four deep, shared last instructions, iteration numbers."""
    bench = await bench_up(dut, 21)
    ranges = [span(col=(0, 1)), span(row=(4, 5), bg=(0, 1)), span(rank=(1, 1))]
    cfg = small_config(ranges)
    programs = [
        [wm.element(0, [(1, 0)]), wm.loop(3, 3), wm.element(0, [(0, 0), (1, 1)]),
         wm.element(1, [(0, 1)], 1, 2), wm.element(2, [(0, 0)]), wm.end()],
        [wm.loop(5, 2), wm.loop(3, 3), wm.element(0, [(0, 0)]),
         wm.element(1, [(1, 0)]), wm.loop(5, 2), wm.element(2, [(0, 1)]),
         wm.end()],
        [wm.loop(6, 2), wm.loop(6, 2), wm.loop(6, 2), wm.loop(6, 3),
         wm.element(0, [(0, 0)]), wm.pause(2), wm.element(2, [(1, 0)], 1),
         wm.element(1, [(0, 0), (0, 1)]), wm.end()],
        [wm.loop(2, 2100), wm.element(2, [(0, 0)]), wm.element(2, [(1, 0)]),
         wm.end()],
    ]
    for number, program in enumerate(programs):
        state = await bench.run(program, cfg)
        bench.check_outcome(state, wm.run_program(program, cfg),
                            "loops %d" % number)


@cocotb.test()
async def fence_and_row_order(dut):
    """Fence bits across reads, writes, mixed elements, hammer and pause."""
    bench = await bench_up(dut, 22, ready_chance=0.6)
    ranges = [span(col=(0, 2)), span(row=(1, 2), col=(5, 6))]
    cfg = small_config(ranges)
    program = [
        wm.element(0, [(0, 0)]), wm.element(0, [(0, 1)]),
        wm.element(0, [(1, 0)]), wm.element(0, [(0, 0)]),
        wm.element(1, [(0, 0), (1, 1)]), wm.element(1, [(0, 1), (0, 0)]),
        wm.hammer(3, 9, 1, 2, 0, 2), wm.element(0, [(0, 0)]),
        wm.element(0, [(1, 1)]), wm.hammer(7, 8, 0, 0, 1, 0),
        wm.element(0, [(0, 1)]), wm.pause(5), wm.element(1, [(0, 0)]),
        wm.element(1, [(1, 0), (1, 1), (0, 1)]), wm.end(),
    ]
    state = await bench.run(program, cfg)
    bench.check_outcome(state, wm.run_program(program, cfg), "fence")


# ============================================================================
# Hammer and pause
# ============================================================================
@cocotb.test()
async def hammer_and_pause(dut):
    """Hammer steps, and a pause that waits for idle and then its cycles."""
    bench = await bench_up(dut, 31)
    cfg = small_config([span(col=(0, 3))])
    program = [wm.element(0, [(1, 0)]),
               wm.hammer(0x1ABCD, 0x00123, 2, 1, 3, 5),
               wm.pause(200), wm.element(0, [(0, 0)]), wm.end()]
    await bench.load(program, cfg)
    await bench.pulse("cmd_start")
    # Hold issue busy across the pause so its count starts late
    for _ in range(3000):
        await FallingEdge(dut.clk)
        if len(bench.steps) == 14:
            break
    bench.hold_busy = 1
    await FallingEdge(dut.clk)
    held_at = bench.cycle
    for _ in range(300):
        await FallingEdge(dut.clk)
    assert len(bench.steps) == 14, "step emitted while the pause waited"
    bench.hold_busy = 0
    released = bench.cycle
    state = await bench.wait_final()
    await FallingEdge(dut.clk)
    expected = wm.run_program(program, cfg)
    bench.check_outcome(state, expected, "hammer-pause")
    gap = bench.step_cycles[14] - released
    assert gap >= 200, "pause ended %d cycles after idle" % gap
    assert held_at > 0


# ============================================================================
# Program errors
# ============================================================================
@cocotb.test()
async def program_errors(dut):
    """Every program error code with its index."""
    bench = await bench_up(dut, 41)
    good = span(col=(0, 1), row=(10, 12))
    geometry = {"col": 15, "row": 100, "ba": 1, "bg": 2, "rank": 1}
    bad_ranges = [
        span(col=(2, 1)), span(row=(5, 4)), span(ba=(1, 0)), span(bg=(2, 1)),
        span(rank=(1, 0)), span(col=(0, 16)), span(row=(0, 101)),
        span(ba=(0, 2)), span(bg=(0, 3)), span(rank=(0, 2)),
    ]
    cases = []
    for opcode in range(5, 16):
        cases.append(("opcode %d" % opcode, [good], [
            wm.element(0, [(1, 0)]), opcode << 60, wm.end()], wm.MODE_OFFLINE))
    for count in (0, 7):
        cases.append(("op count %d" % count, [good], [
            wm.element(0, [(1, 0)]), wm.element(0, [(0, 0)], op_count=count),
            wm.end()], wm.MODE_OFFLINE))
    for number, bad in enumerate(bad_ranges):
        cases.append(("range %d" % number, [good, bad], [
            wm.element(0, [(1, 0)]), wm.loop(2, 2), wm.element(0, [(0, 0)]),
            wm.element(1, [(0, 0)]), wm.end()], wm.MODE_OFFLINE))
    cases += [
        ("loop count 0", [good], [wm.element(0, [(1, 0)]), wm.loop(2, 0),
                                  wm.element(0, [(0, 0)]), wm.end()],
         wm.MODE_OFFLINE),
        ("loop last own", [good], [wm.loop(0, 2), wm.end()], wm.MODE_OFFLINE),
        ("loop last below", [good], [wm.element(0, [(0, 0)]), wm.loop(0, 2),
                                     wm.end()], wm.MODE_OFFLINE),
        ("loop five deep", [good], [wm.loop(6, 2), wm.loop(6, 2),
                                    wm.loop(6, 2), wm.loop(6, 2),
                                    wm.loop(6, 2), wm.element(0, [(0, 0)]),
                                    wm.element(0, [(0, 0)]), wm.end()],
         wm.MODE_OFFLINE),
        ("loop inner after outer", [good], [
            wm.loop(3, 2), wm.element(0, [(0, 0)]), wm.loop(4, 2),
            wm.element(0, [(1, 0)]), wm.element(0, [(0, 0)]), wm.end()],
         wm.MODE_OFFLINE),
        ("past the end", [span()], [wm.element(0, [(0, 0)])] * 64,
         wm.MODE_OFFLINE),
        ("past the end in a loop", [span()],
         [wm.element(0, [(0, 0)])] * 61 + [wm.loop(63, 2), wm.element(0, [(0, 0)]),
                                          wm.element(0, [(1, 0)])],
         wm.MODE_OFFLINE),
    ]
    windows = [(1, 0, 8, 20), (0, 0, 0, 0x1FFFF), (1, 1, 0, 50), (0, 0, 0, 0)]
    cases += [
        ("window none", [good], [wm.element(0, [(0, 0)]), wm.end()],
         wm.MODE_ONLINE, [(0, 0, 0, 0x1FFFF)] * 4),
        ("window rank", [good, span(row=(10, 12), rank=(0, 1))],
         [wm.element(0, [(0, 0)]), wm.element(1, [(0, 0)]), wm.end()],
         wm.MODE_ONLINE, windows),
        ("window rows", [good, span(row=(7, 12))],
         [wm.element(0, [(0, 0)]), wm.element(1, [(0, 0)]), wm.end()],
         wm.MODE_ONLINE, windows),
        ("window last row", [good, span(row=(19, 21))],
         [wm.element(0, [(0, 0)]), wm.element(1, [(0, 0)]), wm.end()],
         wm.MODE_ONLINE, windows),
        ("window other rank", [span(row=(40, 50), rank=(1, 1)),
                               span(row=(40, 51), rank=(1, 1))],
         [wm.element(0, [(1, 0)]), wm.element(1, [(0, 0)]), wm.end()],
         wm.MODE_ONLINE, windows),
        ("offline ignores windows", [span(row=(40, 51), rank=(1, 1))],
         [wm.element(0, [(1, 0)]), wm.end()], wm.MODE_OFFLINE,
         [(0, 0, 0, 0)] * 4),
    ]
    hammer_cases = [
        ("hammer rank", wm.hammer(1, 2, 0, 0, 2, 1)),
        ("hammer bank group", wm.hammer(1, 2, 0, 3, 0, 1)),
        ("hammer bank", wm.hammer(1, 2, 2, 0, 0, 1)),
        ("hammer row a", wm.hammer(101, 2, 0, 0, 0, 1)),
        ("hammer row b", wm.hammer(1, 101, 1, 2, 1, 1)),
        ("hammer no pairs", wm.hammer(1, 0x1FFFF, 0, 0, 0, 0)),
    ]
    for label, word in hammer_cases:
        cases.append((label, [good], [wm.element(0, [(1, 0)]), wm.loop(2, 2),
                                      wm.element(0, [(0, 0)]), word, wm.end()],
                      wm.MODE_OFFLINE))
    hammer_windows = [(1, 0, 8, 20), (1, 0, 30, 40), (1, 1, 0, 50), (0, 1, 0, 100)]
    for label, word in [
            ("window hammer none", wm.hammer(60, 61, 0, 0, 0, 1)),
            ("window hammer rank", wm.hammer(45, 46, 0, 0, 0, 1)),
            ("window hammer row a", wm.hammer(7, 12, 0, 1, 0, 2)),
            ("window hammer row b", wm.hammer(12, 21, 1, 1, 0, 2)),
            ("window hammer split", wm.hammer(10, 35, 0, 0, 0, 1)),
            ("window hammer idle window", wm.hammer(60, 70, 0, 0, 1, 1))]:
        cases.append((label, [good], [wm.element(0, [(0, 0)]), word, wm.end()],
                      wm.MODE_ONLINE, hammer_windows))
    cases += [
        ("hammer in windows", [good],
         [wm.element(0, [(0, 0)]), wm.hammer(40, 30, 1, 1, 0, 2),
          wm.hammer(0, 50, 0, 0, 1, 1), wm.end()],
         wm.MODE_ONLINE, hammer_windows),
        ("offline hammer ignores windows", [good],
         [wm.hammer(60, 100, 1, 2, 1, 1), wm.end()], wm.MODE_OFFLINE,
         [(0, 0, 0, 0)] * 4),
    ]
    for case in cases:
        label, ranges, program = case[0], case[1], case[2]
        mode = case[3]
        window_list = case[4] if len(case) > 4 else None
        cfg = wm.Config(list(ranges) + [span()] * (4 - len(ranges)),
                        geometry, mode, window_list)
        expected = wm.run_program(program, cfg)
        if label.startswith("window") or label.startswith("loop") or \
                label.startswith("past") or label.startswith("range") or \
                label.startswith("op") or label.startswith("hammer "):
            assert (expected.error == 0) == (label == "hammer in windows"), label
        state = await bench.run(program, cfg)
        bench.check_outcome(state, expected, label)


# ============================================================================
# Run control
# ============================================================================
@cocotb.test()
async def abort_mid_element(dut):
    """Abort under backpressure, then a fresh run from the start."""
    bench = await bench_up(dut, 51, ready_chance=0.4)
    cfg = small_config([span(col=(0, 127), row=(0, 3))])
    program = [wm.element(0, [(1, 0)]), wm.element(0, [(0, 0), (1, 1)], 1),
               wm.end()]
    await bench.load(program, cfg)
    await bench.pulse("cmd_start")
    for _ in range(150):
        await FallingEdge(dut.clk)
    bench.hold_busy = 1
    await bench.pulse("cmd_abort")
    taken = len(bench.steps)
    for _ in range(50):
        await FallingEdge(dut.clk)
        assert int(dut.state.value) == ST_ABORTING
        assert int(dut.halt.value) == 1
        assert int(dut.busy.value) == 1
    assert len(bench.steps) <= taken + STEPS_IN_FLIGHT, "new steps after abort"
    bench.hold_busy = 0
    state = await bench.wait_final()
    assert state == ST_ABORTED
    await FallingEdge(dut.clk)
    assert int(dut.halt.value) == 0 and int(dut.busy.value) == 0
    expected = wm.run_program(program, cfg).steps
    compare_steps(bench.steps[:taken], expected[:taken], "abort prefix")
    assert sum(1 for _, n in bench.events if n == "ev_done") == 1
    # Abort while not busy has no effect
    await bench.pulse("cmd_abort")
    await FallingEdge(dut.clk)
    assert int(dut.state.value) == ST_ABORTED
    small = small_config([span(col=(3, 5))])
    program = [wm.element(0, [(0, 1)], 1), wm.end()]
    state = await bench.run(program, small)
    bench.check_outcome(state, wm.run_program(program, small), "after abort")


@cocotb.test()
async def offline_start_waits_for_drain(dut):
    """Offline START stays in WAIT_DRAIN until the mission side is drained;
    online START goes straight on."""
    bench = await bench_up(dut, 61)
    cfg = small_config([span(col=(0, 3))])
    program = [wm.element(0, [(1, 0)]), wm.end()]
    await bench.load(program, cfg)
    dut.mission_drained.value = 0
    await bench.pulse("cmd_start")
    for _ in range(60):
        await FallingEdge(dut.clk)
        assert int(dut.state.value) == ST_WAIT
        assert int(dut.busy.value) == 1 and int(dut.run_active.value) == 0
    assert not bench.steps
    assert [n for _, n in bench.events] == ["run_start"]
    dut.mission_drained.value = 1
    state = await bench.wait_final()
    bench.check_outcome(state, wm.run_program(program, cfg), "drain")

    windows = [(1, 0, 0, 0x1FFFF)] + [(0, 0, 0, 0)] * 3
    online = small_config([span(col=(0, 3))], wm.MODE_ONLINE, windows)
    dut.mission_drained.value = 0
    state = await bench.run(program, online)
    bench.check_outcome(state, wm.run_program(program, online), "online")
    dut.mission_drained.value = 1


@cocotb.test()
async def stopping_waits_for_idle(dut):
    """After END the run stays in STOPPING while issue, compare or the
    failure map is busy."""
    bench = await bench_up(dut, 62, ready_chance=1.0)
    cfg = small_config([span(col=(0, 3))])
    program = [wm.element(0, [(1, 0)]), wm.end()]
    await bench.load(program, cfg)
    bench.hold_busy = 1
    await bench.pulse("cmd_start")
    for _ in range(40):
        await FallingEdge(dut.clk)
    assert len(bench.steps) == 4
    for name in ("cmp_busy", "fmap_busy"):
        bench.hold_busy = 0
        getattr(dut, name).value = 1
        for _ in range(40):
            await FallingEdge(dut.clk)
            assert int(dut.state.value) == ST_STOPPING, int(dut.state.value)
            assert int(dut.run_active.value) == 1
        getattr(dut, name).value = 0
        if name == "cmp_busy":
            bench.hold_busy = 1
            await FallingEdge(dut.clk)
    state = await bench.wait_final()
    bench.check_outcome(state, wm.run_program(program, cfg), "stopping")


@cocotb.test()
async def fatal_stops_at_once(dut):
    """A fatal error stops the run for good, with halt high."""
    bench = await bench_up(dut, 71, ready_chance=0.3)
    cfg = small_config([span(col=(0, 127))])
    program = [wm.element(0, [(1, 0)]), wm.end()]
    await bench.load(program, cfg)
    await bench.pulse("cmd_start")
    for _ in range(40):
        await FallingEdge(dut.clk)
    dut.fatal_code.value = 7
    await bench.pulse("fatal")
    taken = len(bench.steps)
    assert int(dut.state.value) == ST_FATAL
    assert int(dut.halt.value) == 1 and int(dut.busy.value) == 0
    assert int(dut.error.value) == 7
    for _ in range(100):
        await FallingEdge(dut.clk)
    assert len(bench.steps) <= taken + STEPS_IN_FLIGHT
    await bench.pulse("cmd_start")
    for _ in range(20):
        await FallingEdge(dut.clk)
    assert int(dut.state.value) == ST_FATAL
    assert [n for _, n in bench.events].count("ev_fatal") == 1
    assert [n for _, n in bench.events].count("run_start") == 1


@cocotb.test()
async def diagnostic_loop(dut):
    """Diagnostic mode repeats one element until ABORT, counting repeats."""
    bench = await bench_up(dut, 81, ready_chance=0.8)
    windows = [(0, 0, 0, 0), (1, 1, 100, 200), (0, 0, 0, 0), (0, 0, 0, 0)]
    cfg = small_config([span(col=(0, 2), row=(120, 121), rank=(1, 1))],
                       wm.MODE_DIAG, windows, diag_index=5)
    program = [wm.end()] * 5 + [wm.element(0, [(0, 0), (1, 1)], 1, 1), wm.end()]
    await bench.load(program, cfg)
    await bench.pulse("cmd_start")
    while len(bench.steps) < 6 * 40 + 3:
        await FallingEdge(dut.clk)
    await bench.pulse("cmd_abort")
    state = await bench.wait_final()
    assert state == ST_ABORTED
    expected = wm.run_program(program, cfg, diag_repeats=45).steps
    compare_steps(bench.steps, expected[:len(bench.steps)], "diag")

    wrong = small_config([span(col=(0, 2), row=(120, 121), rank=(1, 1))],
                         wm.MODE_DIAG, windows, diag_index=6)
    state = await bench.run(program, wrong)
    bench.check_outcome(state, wm.run_program(program, wrong), "diag opcode")
    outside = small_config([span(col=(0, 2), row=(90, 121), rank=(1, 1))],
                           wm.MODE_DIAG, windows, diag_index=5)
    state = await bench.run(program, outside)
    bench.check_outcome(state, wm.run_program(program, outside), "diag window")


@cocotb.test()
async def drain_follows_issue(dut):
    """STOPPING and PAUSE wait for a step that issue_idle shows only three
    cycles after its handshake, and the run ends two cycles after the last
    op completes."""
    bench = await bench_up(dut, 63, ready_chance=1.0)
    bench.flight = []
    cfg = small_config([span(col=(0, 7)), span(col=(0, 0))])
    programs = [
        [wm.element(1, [(1, 0)]), wm.end()],
        [wm.element(0, [(1, 0)]), wm.end()],
        [wm.element(0, [(1, 0)]), wm.pause(4), wm.element(1, [(0, 0)]),
         wm.pause(0), wm.element(1, [(0, 0)]), wm.end()],
    ]
    for number, program in enumerate(programs):
        bench.flight = []
        bench.step_cycles = []
        state = await bench.run(program, cfg)
        bench.check_outcome(state, wm.run_program(program, cfg), "drain %d" % number)
        done = [cycle for cycle, name in bench.events if name == "ev_done"][0]
        busy_until = max(high for _, high in bench.flight)
        assert done > busy_until + 1, "drain %d: done in cycle %d, issue busy until %d" % (
            number, done, busy_until)
        assert done <= busy_until + 3, "drain %d: done %d cycles after issue went idle" % (
            number, done - busy_until - 1)

        # A pause counts its cycles only once every earlier step is done
        pauses = [(index, word & 0xFFFFFFFF) for index, word in enumerate(program)
                  if word >> 60 == wm.OPC_PAUSE]
        for index, pause_cycles in pauses:
            before = [high for (low, high), step in zip(bench.flight, bench.steps)
                      if step["element"] < index]
            first_after = [cycle for cycle, step in zip(bench.step_cycles, bench.steps)
                           if step["element"] > index][0]
            assert first_after > max(before) + pause_cycles, \
                "drain %d: pause at %d ended early" % (number, index)


# ============================================================================
# Throughput
# ============================================================================
@cocotb.test()
async def step_rate(dut):
    """One step a cycle inside a pass, at most one idle cycle between passes
    when the sink is always ready."""
    bench = await bench_up(dut, 91, ready_chance=1.0)
    cfg = small_config([span(col=(0, 15)), span(row=(3, 3))])
    program = [wm.element(0, [(0, 0)]), wm.element(0, [(0, 0)], 1),
               wm.loop(4, 3), wm.element(1, [(0, 0)]),
               wm.element(0, [(0, 0)]), wm.end()]
    state = await bench.run(program, cfg)
    expected = wm.run_program(program, cfg)
    bench.check_outcome(state, expected, "rate")
    cycles = bench.step_cycles
    for number in range(1, len(cycles)):
        # Consecutive passes of this program have different elements
        same_pass = (expected.steps[number]["element"] ==
                     expected.steps[number - 1]["element"])
        gap = cycles[number] - cycles[number - 1]
        limit = 1 if same_pass else 2
        assert gap <= limit, "step %d came %d cycles after the one before" % (
            number, gap)


# ============================================================================
# Reset
# ============================================================================
@cocotb.test()
async def reset_mid_run(dut):
    """A reset in mid-element drops the run, and START in the first cycle
    after the reset runs a fresh program."""
    bench = await bench_up(dut, 95, ready_chance=0.5)
    cfg = small_config([span(col=(0, 127))])
    program = [wm.element(0, [(1, 0)]), wm.end()]
    await bench.load(program, cfg)
    await bench.pulse("cmd_start")
    for _ in range(60):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.step_valid.value) == 0
    assert int(dut.state.value) == ST_IDLE
    assert int(dut.busy.value) == 0 and int(dut.halt.value) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.steps = []
    bench.events = []
    dut.cmd_start.value = 1
    await FallingEdge(dut.clk)
    dut.cmd_start.value = 0
    state = await bench.wait_final()
    bench.check_outcome(state, wm.run_program(program, cfg), "after reset")


@cocotb.test()
async def abort_while_waiting(dut):
    """ABORT in WAIT_DRAIN and in STOPPING ends in ABORTED."""
    bench = await bench_up(dut, 96, ready_chance=1.0)
    cfg = small_config([span(col=(0, 3))])
    program = [wm.element(0, [(1, 0)]), wm.end()]
    await bench.load(program, cfg)

    dut.mission_drained.value = 0
    await bench.pulse("cmd_start")
    for _ in range(10):
        await FallingEdge(dut.clk)
    assert int(dut.state.value) == ST_WAIT
    await bench.pulse("cmd_abort")
    assert int(dut.state.value) == ST_ABORTING
    state = await bench.wait_final()
    assert state == ST_ABORTED and not bench.steps
    dut.mission_drained.value = 1

    bench.hold_busy = 1
    await bench.pulse("cmd_start")
    for _ in range(40):
        await FallingEdge(dut.clk)
    assert int(dut.state.value) == ST_STOPPING
    await bench.pulse("cmd_abort")
    assert int(dut.state.value) == ST_ABORTING
    bench.hold_busy = 0
    state = await bench.wait_final()
    assert state == ST_ABORTED
    compare_steps(bench.steps, wm.run_program(program, cfg).steps, "stopping")
    assert [n for _, n in bench.events].count("ev_done") == 2


# ============================================================================
# Random programs
# ============================================================================
def random_block(rng, index, depth, budget):
    words = []
    while budget > 0 and index + len(words) < 60:
        choice = rng.random()
        here = index + len(words)
        if choice < 0.2 and depth < 5 and budget >= 2:
            body = random_block(rng, here + 1, depth + 1,
                                rng.randint(1, min(budget - 1, 4)))
            if not body:
                continue
            words.append(wm.loop(here + len(body), rng.randint(1, 3)))
            words.extend(body)
            budget -= 1 + len(body)
            continue
        if choice < 0.3:
            words.append(wm.hammer(rng.randrange(1 << 17), rng.randrange(1 << 17),
                                   rng.randrange(4), rng.randrange(4),
                                   rng.randrange(4), rng.randint(0, 2)))
        elif choice < 0.35:
            words.append(wm.pause(rng.randint(0, 20)))
        else:
            ops = [(rng.randint(0, 1), rng.randint(0, 1))
                   for _ in range(rng.randint(1, 6))]
            words.append(wm.element(rng.randrange(4), ops, rng.randint(0, 1),
                                    rng.randrange(3), rng.randrange(8)))
        budget -= 1
    return words


@cocotb.test()
async def random_programs(dut):
    """Random programs of elements, loops up to five deep, hammer and pause,
    some with a broken instruction."""
    bench = await bench_up(dut, 97, ready_chance=0.6)
    rng = random.Random(9797)
    for trial in range(25):
        ranges = []
        for _ in range(4):
            first, last = {}, {}
            for name, width in wm.WIDTHS.items():
                low = rng.randrange(1 << width)
                high = min(low + rng.choice([0, 0, 1]), (1 << width) - 1)
                first[name], last[name] = low, high
            ranges.append((first, last))
        cfg = small_config(ranges)
        program = random_block(rng, 0, 0, rng.randint(3, 12)) + [wm.end()]
        if rng.random() < 0.3:
            spot = rng.randrange(len(program))
            program[spot] = rng.choice([
                9 << 60, wm.element(0, [(0, 0)], op_count=0),
                wm.loop(spot, 2), wm.loop(63, 0)])
        expected = wm.run_program(program, cfg)
        state = await bench.run(program, cfg)
        bench.check_outcome(state, expected, "program %d" % trial)


# ============================================================================
# Windows, drain and the window-change stop
# ============================================================================
ERR_WINDOW, ERR_WINDOW_CHANGE = 5, 9
NO_WINDOW = (0, 0, 0, 0)


async def commit(bench, windows, changed, new, release_drain=False):
    """One commit as the registers drive it: the pulse and both masks
    announce the set, which is active from the next cycle."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.window_commit.value = 1
    dut.window_changed.value = changed
    dut.window_new.value = new
    if release_drain:
        dut.drain_busy.value = 0
    await FallingEdge(dut.clk)
    dut.windows.value = pack_windows(windows)
    dut.window_commit.value = 0
    dut.window_changed.value = 0
    dut.window_new.value = 0


async def start_case(bench, windows, program, cfg):
    """A fresh case of a looped test, started with its own window set."""
    dut = bench.dut
    bench.steps = []
    bench.events = []
    await FallingEdge(dut.clk)
    dut.windows.value = pack_windows(windows)
    await bench.load(program, cfg)
    await bench.pulse("cmd_start")


async def wait_steps(bench, count):
    while len(bench.steps) < count:
        await FallingEdge(bench.dut.clk)


async def wait_state(bench, state, limit=200):
    for _ in range(limit):
        await FallingEdge(bench.dut.clk)
        if int(bench.dut.state.value) == state:
            return
    raise AssertionError("state %d not reached" % state)


def count_events(bench, name):
    return sum(1 for _, n in bench.events if n == name)


@cocotb.test()
async def window_change_stop(dut):
    """A commit that changes a window in use stops the run with ERROR 9 at
    the running instruction; a change to another window does not."""
    bench = await bench_up(dut, 111, ready_chance=0.3)
    windows = [(1, 0, 0, 100), (1, 1, 0, 100), NO_WINDOW, NO_WINDOW]
    cfg = small_config([span(col=(0, 127), row=(0, 3)), span(col=(0, 3), rank=(1, 1))],
                       wm.MODE_ONLINE, windows)
    program = [wm.element(1, [(0, 0)]), wm.element(0, [(1, 0)]), wm.end()]
    await bench.load(program, cfg)
    await bench.pulse("cmd_start")
    while len(bench.steps) < 30:
        await FallingEdge(dut.clk)

    # Window 1 held the read-only first element. The write element's fenced
    # start waited for the engine to drain and released it.
    moved = [(1, 0, 0, 100), (1, 1, 0, 50), NO_WINDOW, NO_WINDOW]
    await commit(bench, moved, 0b0010, 0b0010)
    for _ in range(5):
        await FallingEdge(dut.clk)
        assert int(dut.state.value) == ST_ACTIVE, "stopped on a window not in use"

    grown = [(1, 0, 0, 200), (1, 1, 0, 50), NO_WINDOW, NO_WINDOW]
    await commit(bench, grown, 0b0001, 0b0001)
    taken = len(bench.steps)
    assert int(dut.state.value) == ST_STOPPING
    assert int(dut.halt.value) == 1, "stop after a window change must drop unissued ops"
    assert int(dut.error.value) == ERR_WINDOW_CHANGE
    assert int(dut.error_index.value) == 1
    state = await bench.wait_final()
    assert state == ST_PROG_ERROR
    assert int(dut.error.value) == ERR_WINDOW_CHANGE and int(dut.error_index.value) == 1
    assert count_events(bench, "ev_prog_error") == 1 and count_events(bench, "ev_done") == 0
    assert len(bench.steps) <= taken + STEPS_IN_FLIGHT, "steps after the stop"
    expected = wm.run_program(program, cfg).steps
    compare_steps(bench.steps, expected[:len(bench.steps)], "window change")
    assert int(dut.in_use.value) == 0, "windows still in use after the run"


@cocotb.test()
async def window_change_same_cycle(dut):
    """An element may start in the cycle of a pulse that announces no new
    window. It was checked against the old set, so its windows count as in
    use in that cycle and a removal of one stops the run. With a new window
    announced it does not start in that cycle and is checked again."""
    bench = await bench_up(dut, 112, ready_chance=1.0)
    windows = [(1, 0, 0, 100), (1, 0, 0, 200), NO_WINDOW, NO_WINDOW]
    removed = [NO_WINDOW, (1, 0, 0, 200), NO_WINDOW, NO_WINDOW]
    narrowed = [(1, 0, 0, 50), (1, 0, 0, 200), NO_WINDOW, NO_WINDOW]
    ranges = [span(col=(0, 7), row=(10, 10))]
    program = [wm.element(0, [(1, 0)]), wm.end()]
    for new_set, changed, new in ((removed, 0b0001, 0b0000), (narrowed, 0b0001, 0b0001)):
        cfg = small_config(ranges, wm.MODE_ONLINE, windows)
        await start_case(bench, windows, program, cfg)
        await wait_state(bench, ST_ACTIVE)
        dut.drain_busy.value = 1
        for _ in range(12):
            await FallingEdge(dut.clk)
            assert int(dut.state.value) == ST_ACTIVE
        assert not bench.steps, "element started during a drain"

        # The drain ends in the cycle of the pulse
        await commit(bench, new_set, changed, new, release_drain=True)
        state = await bench.wait_final()
        if new:
            after = small_config(ranges, wm.MODE_ONLINE, new_set)
            bench.check_outcome(state, wm.run_program(program, after), "narrowed")
        else:
            assert state == ST_PROG_ERROR
            assert int(dut.error.value) == ERR_WINDOW_CHANGE
            assert int(dut.error_index.value) == 0
            assert len(bench.steps) <= 1, "more than the first step after the stop"


@cocotb.test()
async def window_recheck_before_start(dut):
    """A checked element that has not started when its window changes is
    checked again: it runs when the new set still holds its range and
    fails with ERROR 5 when none does."""
    bench = await bench_up(dut, 113, ready_chance=1.0)
    windows = [(1, 0, 0, 100)] + [NO_WINDOW] * 3
    cfg = small_config([span(col=(0, 7), row=(10, 10))], wm.MODE_ONLINE, windows)
    program = [wm.element(0, [(1, 0)]), wm.end()]
    cases = [
        ("still inside", [(1, 0, 5, 20)] + [NO_WINDOW] * 3, 0b0001, 0b0001, 0),
        ("moved to window 2", [NO_WINDOW, NO_WINDOW, (1, 0, 0, 10), NO_WINDOW],
         0b0001, 0b0100, 0),
        ("removed", [NO_WINDOW] * 4, 0b0001, 0b0000, ERR_WINDOW),
    ]
    for label, new_set, changed, new, error in cases:
        await start_case(bench, windows, program, cfg)
        await wait_state(bench, ST_ACTIVE)
        dut.drain_busy.value = 1
        for _ in range(8):
            await FallingEdge(dut.clk)
        await commit(bench, new_set, changed, new)
        await FallingEdge(dut.clk)
        dut.drain_busy.value = 0
        state = await bench.wait_final()
        after = small_config([span(col=(0, 7), row=(10, 10))], wm.MODE_ONLINE, new_set)
        expected = wm.run_program(program, after)
        assert expected.error == error, label
        bench.check_outcome(state, expected, label)


@cocotb.test()
async def start_held_by_drain(dut):
    """START in online mode waits in STATE 1 while a drain runs, and no
    element or hammer starts while one runs."""
    bench = await bench_up(dut, 114, ready_chance=1.0)
    windows = [(1, 0, 0, 100), (1, 2, 0, 100), NO_WINDOW, NO_WINDOW]
    cfg = small_config([span(col=(0, 15)), span(col=(0, 3), rank=(2, 2))],
                       wm.MODE_ONLINE, windows)
    program = [wm.element(0, [(0, 0)]), wm.hammer(3, 7, 1, 0, 2, 2),
               wm.element(1, [(1, 0)]), wm.end()]
    await bench.load(program, cfg)
    dut.drain_busy.value = 1
    await bench.pulse("cmd_start")
    for _ in range(30):
        await FallingEdge(dut.clk)
        assert int(dut.state.value) == ST_WAIT
        assert int(dut.busy.value) == 1 and int(dut.run_active.value) == 0
    assert not bench.steps
    dut.drain_busy.value = 0

    # A drain from the first step on: the element under way goes on, the
    # hammer and the next element wait
    while not bench.steps:
        await FallingEdge(dut.clk)
    dut.drain_busy.value = 1
    for _ in range(60):
        await FallingEdge(dut.clk)
    assert len(bench.steps) == 16, "a pass started during a drain"
    assert all(step["element"] == 0 for step in bench.steps)
    assert int(dut.state.value) == ST_ACTIVE
    dut.drain_busy.value = 0
    state = await bench.wait_final()
    bench.check_outcome(state, wm.run_program(program, cfg), "held by drain")


@cocotb.test()
async def diagnostic_windows(dut):
    """Diagnostic repeats are passes: a read-only element repeats without
    fence, and a change of its window stops the loop with ERROR 9 at DIAG,
    while a change of another window does not."""
    bench = await bench_up(dut, 115, ready_chance=0.9)
    windows = [(1, 0, 0, 10), (1, 1, 100, 200), NO_WINDOW, NO_WINDOW]
    for ops in ([(0, 0)], [(0, 0), (1, 1)]):
        cfg = small_config([span(col=(0, 2), row=(120, 121), rank=(1, 1))],
                           wm.MODE_DIAG, windows, diag_index=5)
        program = [wm.end()] * 5 + [wm.element(0, ops), wm.end()]
        await start_case(bench, windows, program, cfg)
        await wait_steps(bench, 6 * 5)
        await commit(bench, [(1, 0, 0, 20)] + windows[1:], 0b0001, 0b0001)
        for _ in range(10):
            await FallingEdge(dut.clk)
        assert int(dut.state.value) == ST_ACTIVE
        await commit(bench, [(1, 0, 0, 20), (1, 1, 90, 200), NO_WINDOW, NO_WINDOW],
                     0b0010, 0b0010)
        state = await bench.wait_final()
        assert state == ST_PROG_ERROR, "ops %s: state %d" % (ops, state)
        assert int(dut.error.value) == ERR_WINDOW_CHANGE
        assert int(dut.error_index.value) == 5
        repeats = len(bench.steps) // 6 + 2
        expected = wm.run_program(program, cfg, diag_repeats=repeats).steps
        compare_steps(bench.steps, expected[:len(bench.steps)], "diag %s" % (ops,))
        fences = [step["fence"] for step in bench.steps if step["phys"] ==
                  bench.steps[0]["phys"]]
        assert all(fences) if len(ops) == 2 else not any(fences[1:]), \
            "repeat fences %s" % fences


@cocotb.test()
async def drain_sees_address_map(dut):
    """A step held in the address map buffer keeps the run in STOPPING when
    issue goes idle, and engine_idle stays low until it leaves."""
    bench = await bench_up(dut, 116, ready_chance=0.0)
    cfg = small_config([span(col=(0, 1))])
    program = [wm.element(0, [(1, 0)]), wm.end()]
    await bench.load(program, cfg)
    bench.hold_busy = 1
    await bench.pulse("cmd_start")
    await wait_state(bench, ST_STOPPING)
    for _ in range(5):
        await FallingEdge(dut.clk)
    assert int(dut.step_valid.value) == 1 and int(dut.addr_idle.value) == 0

    # Issue goes idle with both steps still in the address map buffer
    bench.hold_busy = 0
    for _ in range(40):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.state.value) == ST_STOPPING, "drained with a step in the address map"
        assert int(dut.engine_idle.value) == 0
        assert int(dut.addr_idle.value) == 0
    await FallingEdge(dut.clk)

    # Let the steps go, issue busy for a while after each
    bench.flight = []
    bench.ready_chance = 1.0
    state = await bench.wait_final()
    bench.check_outcome(state, wm.run_program(program, cfg), "address map drain")
    done = [cycle for cycle, name in bench.events if name == "ev_done"][0]
    last_busy = max(high for _, high in bench.flight)
    assert done > last_busy + 1, "done %d, issue busy until %d" % (done, last_busy)


@cocotb.test()
async def window_added_before_start(dut):
    """An element checked without a window while the element before it runs
    starts when a commit adds its window before it is reached, and fails
    with ERROR 5 without that commit."""
    bench = await bench_up(dut, 117, ready_chance=0.2)
    windows = [(1, 0, 0, 100)] + [NO_WINDOW] * 3
    added = [(1, 0, 0, 100), (1, 1, 40, 60), NO_WINDOW, NO_WINDOW]
    ranges = [span(col=(0, 63)), span(col=(0, 3), row=(50, 50), rank=(1, 1))]
    program = [wm.element(0, [(0, 0)]), wm.element(1, [(1, 0)]), wm.end()]
    for commit_window in (False, True):
        cfg = small_config(ranges, wm.MODE_ONLINE, windows)
        await start_case(bench, windows, program, cfg)
        await wait_steps(bench, 8)
        if commit_window:
            await commit(bench, added, 0b0000, 0b0010)
        state = await bench.wait_final()
        final = small_config(ranges, wm.MODE_ONLINE, added if commit_window else windows)
        expected = wm.run_program(program, final)
        assert (expected.error == ERR_WINDOW) != commit_window
        bench.check_outcome(state, expected, "added %s" % commit_window)


# ============================================================================
# Windows busy
# ============================================================================
STEPS_BEFORE_STOP = 12
HOLD_CYCLES = 30


def holding_windows(windows, first, last):
    """Mask of the windows that hold the rank and the rows of a range."""
    mask = 0
    for index, (valid, rank, row_first, row_last) in enumerate(windows):
        if (valid and first["rank"] == rank and last["rank"] == rank and
                row_first <= first["row"] and last["row"] <= row_last):
            mask |= 1 << index
    return mask


def busy_per_element(elements, cfg):
    """Busy mask while each element of a straight program runs, from
    (index, range, writes) triples: the windows of every element since the
    last fenced one, which starts the mask afresh."""
    expected = {}
    mask = 0
    previous_write = False
    for index, range_sel, writes in elements:
        hits = holding_windows(cfg.windows, *cfg.ranges[range_sel])
        mask = hits if writes or previous_write else mask | hits
        expected[index] = mask
        previous_write = writes
    return expected


def check_busy_trace(trace, expected, label):
    """Every step finds the windows of its element busy in its own cycle and
    the next, and the mask is held from the end of the run until the engine
    is empty and cleared in the cycle after that."""
    for number, entry in enumerate(trace):
        if not entry["sent"]:
            continue
        want = expected[entry["element"]]
        assert entry["busy"] == want, "%s: step of element %d with busy %x, expected %x" % (
            label, entry["element"], entry["busy"], want)
        following = trace[number + 1]["busy"]
        assert following & want == want, "%s: busy %x after a step of element %d" % (
            label, following, entry["element"])
    running = next(number for number, entry in enumerate(trace)
                   if entry["state"] not in FINAL_STATES)
    final = next(number for number in range(running, len(trace))
                 if trace[number]["state"] in FINAL_STATES)
    empty = next((number for number in range(final, len(trace))
                  if trace[number]["engine_idle"]), None)
    assert empty is not None, "%s: engine never empty after the run" % label
    kept = trace[final]["busy"]
    assert kept != 0, "%s: busy cleared at the end of the run" % label
    for number in range(final, empty + 1):
        assert trace[number]["busy"] == kept, \
            "%s: busy changed %d cycles after the run ended with the engine busy" % (
                label, number - final)
    assert empty + 1 < len(trace), "%s: trace ends with the engine just empty" % label
    assert all(entry["busy"] == 0 for entry in trace[empty + 1:]), \
        "%s: busy kept after the engine was empty" % label


async def hold_and_check(bench, state, mask, label):
    """Issue is held busy: the run stays in its state and keeps its mask."""
    for _ in range(HOLD_CYCLES):
        await FallingEdge(bench.dut.clk)
        assert int(bench.dut.state.value) == state, "%s: state %d" % (
            label, int(bench.dut.state.value))
        assert int(bench.dut.windows_busy.value) == mask, "%s: busy %x, expected %x" % (
            label, int(bench.dut.windows_busy.value), mask)


ONLINE_WINDOWS = [(1, 0, 0, 100), (1, 1, 0, 100), (1, 0, 0, 200), NO_WINDOW]
RANGE_LOW = span(col=(0, 7), row=(10, 10))
RANGE_RANK1 = span(col=(0, 3), row=(50, 50), rank=(1, 1))
RANGE_WIDE = span(col=(0, 127), row=(10, 11))


@cocotb.test()
async def windows_busy_marks(dut):
    """windows_busy takes the windows of each element from its start, adds
    those of unfenced elements, is replaced at a fenced start, is held
    through STOPPING while issue is busy and cleared once the engine is
    empty after DONE."""
    bench = await bench_up(dut, 118, ready_chance=0.6)
    cfg = small_config([RANGE_LOW, RANGE_RANK1], wm.MODE_ONLINE, ONLINE_WINDOWS)
    dut.windows.value = pack_windows(ONLINE_WINDOWS)
    program = [wm.element(0, [(0, 0)]), wm.element(1, [(0, 0)]),
               wm.element(0, [(1, 0)]), wm.end()]
    expected = busy_per_element([(0, 0, False), (1, 1, False), (2, 0, True)], cfg)
    assert expected == {0: 0b0101, 1: 0b0111, 2: 0b0101}
    await bench.load(program, cfg)
    assert int(dut.windows_busy.value) == 0
    bench.trace = []
    await bench.pulse("cmd_start")
    while not bench.steps or bench.steps[-1]["element"] != 2:
        await FallingEdge(dut.clk)
    bench.hold_busy = 1
    await wait_state(bench, ST_STOPPING, limit=400)
    await hold_and_check(bench, ST_STOPPING, expected[2], "stopping")
    bench.hold_busy = 0
    state = await bench.wait_final()
    for _ in range(4):
        await FallingEdge(dut.clk)
    bench.check_outcome(state, wm.run_program(program, cfg), "marks")
    first = next(number for number, entry in enumerate(bench.trace) if entry["sent"])
    assert all(entry["busy"] == 0 for entry in bench.trace[:first - 1]), \
        "busy before the first element started"
    check_busy_trace(bench.trace, expected, "marks")


@cocotb.test()
async def windows_busy_kept_to_idle(dut):
    """After ABORT, a window-change stop and a fatal error, windows_busy is
    kept until the engine is empty and cleared in the next cycle, also when
    the emit side has already released its mask. A reset clears it at
    once."""
    bench = await bench_up(dut, 119, ready_chance=0.5)
    cfg = small_config([RANGE_WIDE], wm.MODE_ONLINE, ONLINE_WINDOWS)
    program = [wm.element(0, [(1, 0)]), wm.end()]
    expected = busy_per_element([(0, 0, True)], cfg)
    mask = expected[0]
    narrowed = [(1, 0, 0, 100), (1, 1, 0, 100), (1, 0, 0, 150), NO_WINDOW]

    for label in ("abort", "window change", "fatal"):
        bench.steps = []
        bench.events = []
        bench.ready_chance = 0.5
        await FallingEdge(dut.clk)
        dut.windows.value = pack_windows(ONLINE_WINDOWS)
        await bench.load(program, cfg)
        bench.trace = []
        await bench.pulse("cmd_start")
        while len(bench.steps) < STEPS_BEFORE_STOP:
            await FallingEdge(dut.clk)
        bench.hold_busy = 1
        if label == "abort":
            await bench.pulse("cmd_abort")
            await hold_and_check(bench, ST_ABORTING, mask, label)
            final = ST_ABORTED
        elif label == "window change":
            await commit(bench, narrowed, 0b0100, 0b0100)
            await hold_and_check(bench, ST_STOPPING, mask, label)
            assert int(dut.error.value) == ERR_WINDOW_CHANGE
            final = ST_PROG_ERROR
        else:
            # A step left in the step register keeps the engine busy too
            bench.ready_chance = 0.0
            dut.fatal_code.value = 7
            await bench.pulse("fatal")
            await hold_and_check(bench, ST_FATAL, mask, label)
            assert int(dut.in_use.value) == 0, "emit side kept its mask in FATAL"
            assert int(dut.step_valid.value) == 1
            bench.ready_chance = 1.0
            final = ST_FATAL
        bench.hold_busy = 0
        for _ in range(200):
            await FallingEdge(dut.clk)
            if int(dut.windows_busy.value) == 0:
                break
        for _ in range(4):
            await FallingEdge(dut.clk)
        assert int(dut.state.value) == final, "%s: state %d" % (label, int(dut.state.value))
        check_busy_trace(bench.trace, expected, label)

    # Reset in FATAL with the mask kept, then in mid-element
    for label in ("reset in fatal", "reset mid-element"):
        await pulse_reset(dut)
        await FallingEdge(dut.clk)
        dut.windows.value = pack_windows(ONLINE_WINDOWS)
        await bench.load(program, cfg)
        bench.steps = []
        await bench.pulse("cmd_start")
        while len(bench.steps) < STEPS_BEFORE_STOP:
            await FallingEdge(dut.clk)
        bench.hold_busy = 1
        if label == "reset in fatal":
            bench.ready_chance = 0.0
            dut.fatal_code.value = 7
            await bench.pulse("fatal")
            await FallingEdge(dut.clk)
            assert int(dut.state.value) == ST_FATAL
        assert int(dut.windows_busy.value) == mask, "%s: busy %x" % (
            label, int(dut.windows_busy.value))
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.windows_busy.value) == 0, "%s: busy kept through reset" % label
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        bench.hold_busy = 0
        bench.ready_chance = 1.0
        for _ in range(HOLD_CYCLES):
            await FallingEdge(dut.clk)
            assert int(dut.windows_busy.value) == 0, "%s: busy after reset" % label


async def pulse_reset(dut):
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


# ============================================================================
# Window use across a pause
# ============================================================================
PAUSE_CYCLES = 4000
PAUSE_COUNTED = 200


async def wait_engine_idle(bench, limit=200):
    for _ in range(limit):
        await FallingEdge(bench.dut.clk)
        if int(bench.dut.engine_idle.value):
            return
    raise AssertionError("engine not idle within %d cycles" % limit)


async def hold_in_pause(bench, in_use, label):
    """Eight steps, then the pause counts with in_use and windows_busy as given."""
    dut = bench.dut
    await wait_steps(bench, 8)
    await wait_engine_idle(bench)
    for _ in range(PAUSE_COUNTED):
        await FallingEdge(dut.clk)
    assert len(bench.steps) == 8, "%s: step during the pause" % label
    assert int(dut.in_use.value) == in_use, "%s: in use %x during the pause" % (
        label, int(dut.in_use.value))
    assert int(dut.windows_busy.value) == in_use, "%s: busy %x during the pause" % (
        label, int(dut.windows_busy.value))


def check_change_stop(bench, state, index, label):
    dut = bench.dut
    assert state == ST_PROG_ERROR, "%s: state %d" % (label, state)
    assert int(dut.error.value) == ERR_WINDOW_CHANGE, "%s: error %d" % (
        label, int(dut.error.value))
    assert int(dut.error_index.value) == index, "%s: index %d" % (
        label, int(dut.error_index.value))


def check_fenced_commit(bench, state, program, cfg, ranges, new_set, shrunk, label):
    """A shrunk set ends the run with ERROR 5 at the element after the pause,
    any other set lets it run to the end."""
    if new_set is shrunk:
        first = wm.run_program([program[0], wm.end()], cfg).steps
        bench.check_outcome(state, wm.Outcome(first, ERR_WINDOW, len(program) - 2), label)
    else:
        after = small_config(ranges, wm.MODE_ONLINE, new_set)
        bench.check_outcome(state, wm.run_program(program, after), label)


@cocotb.test()
async def window_use_ends_at_pause(dut):
    """A pause after a writing element is a fenced pass boundary, so the
    window of that element is no longer in use or busy once the pause has
    its responses. A later commit that widens the window lets the run go
    on, and one that shrinks it past the next element gives ERROR 5 at that
    element. After a read-only element neither of two pauses is fenced, so
    the same commit in the second one stops the run with ERROR 9."""
    bench = await bench_up(dut, 120, ready_chance=1.0)
    windows = [(1, 0, 0, 100)] + [NO_WINDOW] * 3
    widened = [(1, 0, 0, 200)] + [NO_WINDOW] * 3
    shrunk = [(1, 0, 0, 5)] + [NO_WINDOW] * 3
    ranges = [span(col=(0, 7), row=(10, 10))]
    cases = [
        ("widened", [(1, 0), (0, 0)], widened, [PAUSE_CYCLES]),
        ("shrunk", [(1, 0), (0, 0)], shrunk, [PAUSE_CYCLES]),
        ("read-only", [(0, 0)], widened, [PAUSE_COUNTED // 2, PAUSE_CYCLES]),
    ]
    for label, ops, new_set, pauses in cases:
        cfg = small_config(ranges, wm.MODE_ONLINE, windows)
        program = ([wm.element(0, ops)] + [wm.pause(cycles) for cycles in pauses]
                   + [wm.element(0, [(0, 0)]), wm.end()])
        await start_case(bench, windows, program, cfg)
        writes = any(write for write, _ in ops)
        await hold_in_pause(bench, 0 if writes else 0b0001, label)

        await commit(bench, new_set, 0b0001, 0b0001)
        state = await bench.wait_final(limit=2 * PAUSE_CYCLES)
        if not writes:
            check_change_stop(bench, state, len(program) - 3, label)
            compare_steps(bench.steps, wm.run_program(program, cfg).steps[:8], label)
        else:
            check_fenced_commit(bench, state, program, cfg, ranges, new_set, shrunk, label)


# ============================================================================
# Offline windows
# ============================================================================
@cocotb.test()
async def offline_window_change(dut):
    """Offline runs ignore the windows: a commit that changes the window
    holding the running element leaves the run going to DONE, and no bound
    check fires on it."""
    bench = await bench_up(dut, 121, ready_chance=0.3)
    windows = [(1, 0, 0, 100)] + [NO_WINDOW] * 3
    grown = [(1, 0, 0, 200)] + [NO_WINDOW] * 3
    cfg = small_config([span(col=(0, 127), row=(10, 11))], wm.MODE_OFFLINE, windows)
    program = [wm.element(0, [(1, 0)]), wm.element(0, [(0, 0)]), wm.end()]
    await bench.load(program, cfg)
    await bench.pulse("cmd_start")
    await wait_steps(bench, 30)
    assert int(dut.in_use.value) == 0b0001
    await commit(bench, grown, 0b0001, 0b0001)
    for _ in range(5):
        await FallingEdge(dut.clk)
        assert int(dut.state.value) == ST_ACTIVE, "offline run stopped on a window change"
    state = await bench.wait_final()
    bench.check_outcome(state, wm.run_program(program, cfg), "offline change")


# ============================================================================
# Window use across read-only boundaries
# ============================================================================
@cocotb.test()
async def window_use_read_only_boundary(dut):
    """A hammer, and an element after a pause, that follow a read-only
    element in another window start at a boundary that is not fenced, so the
    window of the read-only element stays in use. A commit that widens it
    while the later pass runs stops the run with ERROR 9 at that pass."""
    bench = await bench_up(dut, 122, ready_chance=0.3)
    windows = [(1, 0, 0, 100), (1, 1, 0, 100), NO_WINDOW, NO_WINDOW]
    widened = [(1, 0, 0, 200), (1, 1, 0, 100), NO_WINDOW, NO_WINDOW]
    ranges = [span(col=(0, 3), row=(10, 10)), span(col=(0, 127), row=(20, 20), rank=(1, 1))]
    cases = [
        ("hammer", [wm.element(0, [(0, 0)]), wm.hammer(20, 30, 0, 0, 1, 64), wm.end()], 1),
        ("after pause", [wm.element(0, [(0, 0)]), wm.pause(50),
                         wm.element(1, [(0, 0)]), wm.end()], 2),
    ]
    for label, program, index in cases:
        cfg = small_config(ranges, wm.MODE_ONLINE, windows)
        await start_case(bench, windows, program, cfg)
        await wait_steps(bench, 4 + 10)
        assert int(dut.in_use.value) == 0b0011, "%s: in use %x" % (label, int(dut.in_use.value))
        await commit(bench, widened, 0b0001, 0b0001)
        state = await bench.wait_final()
        check_change_stop(bench, state, index, label)
        expected = wm.run_program(program, cfg).steps
        compare_steps(bench.steps, expected[:len(bench.steps)], label)


# ============================================================================
# Window use across a pause before a write
# ============================================================================
@cocotb.test()
async def window_use_pause_before_write(dut):
    """A pause between a read-only element and a writing one is a fenced
    pass boundary because the element after it writes, so the window of the
    read-only element is no longer in use or busy once the pause has its
    responses and the writing element waits behind it. A commit that widens
    the window lets the run end in DONE, and one that shrinks it past the
    writing element gives ERROR 5 at that element. Of two pauses in a row
    only the one that the writing element waits behind is fenced, so the
    same commit in the first one stops the run with ERROR 9 there."""
    bench = await bench_up(dut, 123, ready_chance=1.0)
    windows = [(1, 0, 0, 107)] + [NO_WINDOW] * 3
    widened = [(1, 0, 0, 200)] + [NO_WINDOW] * 3
    shrunk = [(1, 0, 0, 103)] + [NO_WINDOW] * 3
    ranges = [span(col=(0, 0), row=(100, 107))]
    cases = [
        ("widened", widened, [PAUSE_CYCLES], None),
        ("shrunk", shrunk, [PAUSE_CYCLES], None),
        ("second pause", widened, [PAUSE_COUNTED // 2, PAUSE_CYCLES], None),
        ("first pause", widened, [PAUSE_CYCLES, PAUSE_COUNTED // 2], 1),
    ]
    for label, new_set, pauses, stop_index in cases:
        cfg = small_config(ranges, wm.MODE_ONLINE, windows)
        program = ([wm.element(0, [(0, 0)])] + [wm.pause(cycles) for cycles in pauses]
                   + [wm.element(0, [(1, 0)]), wm.end()])
        await start_case(bench, windows, program, cfg)
        await hold_in_pause(bench, 0b0001 if stop_index is not None else 0, label)

        await commit(bench, new_set, 0b0001, 0b0001)
        state = await bench.wait_final(limit=2 * PAUSE_CYCLES)
        if stop_index is not None:
            check_change_stop(bench, state, stop_index, label)
            compare_steps(bench.steps, wm.run_program(program, cfg).steps[:8], label)
        else:
            check_fenced_commit(bench, state, program, cfg, ranges, new_set, shrunk, label)


# The first step after a pause is presented two cycles after the last
# counted cycle (the take in IDLE and the step register). One cycle more is
# allowed here, so the count start found from that step is never late.
PAUSE_TO_STEP = 3
PAUSE_REACH = 16


@cocotb.test()
async def window_use_pause_after_loops(dut):
    """The writing element that fences a pause is reached, and the window of
    the read-only element before the pause released, within the first 16
    cycles that the pause counts, also behind four loops left at the pause
    and four entered after it. A single-step element before the pause
    leaves the fetch as far behind as it can be."""
    bench = await bench_up(dut, 124, ready_chance=1.0)
    windows = [(1, 0, 0, 107)] + [NO_WINDOW] * 3
    ranges = [span(col=(0, 0), row=(100, 107)), span(col=(0, 0), row=(100, 100))]
    cycles = 400
    program = ([wm.loop(4, 1)] * 4 + [wm.element(1, [(0, 0)])] + [wm.loop(9, 1)] * 4
               + [wm.pause(cycles)] + [wm.loop(14, 1)] * 4 + [wm.element(0, [(1, 0)]), wm.end()])
    cfg = small_config(ranges, wm.MODE_ONLINE, windows)
    await bench.load(program, cfg)
    await bench.pulse("cmd_start")
    state = await bench.wait_final()
    bench.check_outcome(state, wm.run_program(program, cfg), "loops")

    before, after = bench.step_cycles[0], bench.step_cycles[1]
    busy = {cycle: bench.trace[cycle - 1]["busy"] for cycle in range(before + 1, after)}
    assert busy[before + 1] == 0b0001, "window 0 not busy after the read-only step"
    released = min((cycle for cycle, value in busy.items() if value == 0), default=None)
    assert released is not None, "window 0 busy through the pause"
    count_start = after - cycles - PAUSE_TO_STEP
    dut._log.info("read step at cycle %d, busy low from %d, count from %d at the latest, next step %d" % (
        before, released, count_start, after))
    # windows_busy follows the mask one cycle later
    assert released - 1 < count_start + PAUSE_REACH, \
        "mask cleared in cycle %d of the count" % (released - count_start)
