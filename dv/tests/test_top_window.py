# =============================================================================
# test_top_window.py : window changes, drains, resets and diagnostic loops
# =============================================================================

import logging
import random
import re

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiBurstType

import axi_checkers
from axi_checkers import (DECERR, FIXED, INCR, OKAY, SLVERR, WRAP, FirewallMonitor, MissionBench,
                          MissionMemory, ResetChecker, ShareMonitor, sample, split_downstream_id)
from dram_faults import Cell, RowFault, StuckAt, Transition
from ow_ref import (BG_SOLID, FAST_COL, FAST_ROW, MODE_DIAG, MODE_OFFLINE, MODE_ONLINE, REG,
                    STATE_ABORTED, STATE_DONE, STATE_FATAL, STATE_PROG_ERROR, AddressMap, Config,
                    LogRecord, Phys, Range, element, end, loop, march_c_minus, pause)
from scoreboards import FirewallScoreboard, RequestScoreboard
from top_env import TopEnv

log = logging.getLogger("cocotb.window")
log.setLevel(logging.INFO)

# -----------------------------------------------------------------------------
# Registers, fields and codes
# -----------------------------------------------------------------------------
CTRL          = 0x004
MODE          = 0x008
STATUS        = 0x00C
IRQ_STATUS    = 0x010
IRQ_ENABLE    = 0x014
DIAG          = 0x018
SHARE         = 0x0A4
STRAY_COUNT   = 0x0E0
VIOL_COUNT    = 0x0E4
READ_COUNT    = 0x0F4
WINDOW        = 0x100
WINDOW_COMMIT = 0x140
WINDOW_STATUS = 0x144

START      = 1 << 0
ABORT      = 1 << 1
SOFT_RESET = 1 << 2

STATE_IDLE     = 0
STATE_WAITING  = 1
STATE_RUNNING  = 2
STATE_ABORTING = 3
STATE_STOPPING = 8
FINAL_STATES   = (STATE_DONE, STATE_ABORTED, STATE_PROG_ERROR, STATE_FATAL)

BUSY        = 1 << 4
SRST_BUSY   = 1 << 5
DRAIN_BUSY  = 1 << 22

WS_HELD    = 0xF0
WS_DRAIN   = 1 << 8
WS_PENDING = 1 << 9

IRQ_DONE       = 1 << 0
IRQ_PROG_ERROR = 1 << 1
IRQ_FATAL      = 1 << 2
IRQ_VIOLATION  = 1 << 4

ERROR_WINDOW        = 5
ERROR_STRAY         = 7
ERROR_OUTSIDE       = 8
ERROR_WINDOW_CHANGE = 9

SHARE_FAST   = 128
SHARE_EIGHTH = 32

# Cycles from the last response of a held window's ops to its release
RELEASE_BOUND = 8

# Mission probes use burst column 64 (AXI bit 12), which no BIST range here reaches
PROBE_COLUMN = 64
RUN_LIMIT    = 400_000
PORT_COLUMN  = {"tm_axi": 0, "cpu_axi": 30}


def state_of(status):
    return status & 0xF


def error_of(status):
    return (status >> 8) & 0xF


def index_of(status):
    return (status >> 16) & 0x3F


# =============================================================================
# Bench
# =============================================================================
class Bench:
    """Top environment, mission bench, firewall scoreboard and BIST write tracking."""

    def __init__(self, dut, seed):
        seed = seed * 6007 + int(cocotb.RANDOM_SEED)
        self.dut = dut
        self.rng = random.Random(seed)
        self.env = TopEnv(dut, seed=seed, idle_mission=False)
        self.mission = MissionBench(dut, seed=seed)
        self.map = AddressMap()
        self.firewall = FirewallScoreboard(AddressMap())
        self.firewall_monitor = FirewallMonitor(self.mission, self.firewall)
        self.bist = None
        self.bist_writes_open = 0
        self.bist_reads_open = 0
        self.first_bist = None
        self.bist_requests = []
        self.env.ctrl.on_aw.append(self._on_aw)
        self.env.ctrl.on_b.append(self._on_b)
        self.env.ctrl.on_ar.append(self._on_ar)
        self.env.ctrl.on_r.append(self._on_r)

        # One request scoreboard from reset on, because W beats can cross before a run's model attaches
        self.requests = RequestScoreboard()
        self.env.ctrl.on_ar.append(self.requests.on_ar)
        self.env.ctrl.on_aw.append(self.requests.on_aw)
        self.env.ctrl.on_w.append(self.requests.on_w)
        self.mission.forward.listeners.append(self._forward)
        self.problems = []
        self.last_commit_cycle = None

    # Controller observers
    def _on_aw(self, beat):
        if beat.axi_id >> 7 == 0:
            self.bist_writes_open += 1

    def _on_b(self, beat):
        if beat.axi_id >> 7 == 0 and not beat.txn.stray:
            self.bist_writes_open -= 1

    def _on_ar(self, beat):
        if beat.axi_id >> 7 == 0:
            self.bist_reads_open += 1

    def _on_r(self, beat):
        if beat.axi_id >> 7 == 0 and beat.last and not beat.txn.stray:
            self.bist_reads_open -= 1

    def _forward(self, event, *items):
        if event == "bist":
            kind, request = items
            self.bist_requests.append((request.valid_cycle, request.cycle, kind, request.addr))

    @property
    def cycle(self):
        return self.mission.sampler.cycle

    def bist_open(self):
        return self.bist_writes_open + self.bist_reads_open

    # Registers
    async def reset(self):
        await self.env.reset()

    async def read(self, offset):
        return await self.env.read(offset)

    async def write(self, offset, value):
        await self.env.write(offset, value)

    async def write_error(self, offset, value):
        """PSLVERR of one write, without failing on it."""
        return await self.env.write_response(offset, value)

    async def status(self):
        return await self.read(STATUS)

    async def window(self, slot, valid, rank=0, first=0, last=0):
        await self.write(WINDOW + 16 * slot, (valid & 1) | (rank << 4))
        await self.write(WINDOW + 16 * slot + 4, first)
        await self.write(WINDOW + 16 * slot + 8, last)

    async def windows(self, windows):
        for slot, window in enumerate(windows):
            await self.window(slot, *window)

    async def commit(self):
        await self.write(WINDOW_COMMIT, 1)

    async def wait_window(self, predicate, limit=20_000, what="WINDOW_STATUS"):
        value = 0
        for _ in range(limit // 4):
            value = await self.read(WINDOW_STATUS)
            if predicate(value):
                return value
        raise AssertionError(f"{what} not reached in {limit} cycles, WINDOW_STATUS 0x{value:03x}")

    async def poll_window(self, predicate, limit):
        """WINDOW_STATUS polled until the predicate holds or the limit passes. Returns the last value."""
        value = await self.read(WINDOW_STATUS)
        for _ in range(limit // 4):
            if predicate(value):
                break
            value = await self.read(WINDOW_STATUS)
        return value

    async def commit_traced(self, reads, gap=0):
        """WINDOW_COMMIT, then WINDOW_STATUS read back to back on the pins.

        Returns (edge, value) for each read, where edge counts the clock edges
        from the one that completes the commit write to the one that completes
        the read. The first read completes at edge gap + 2 and every read two
        edges after the one before.
        """
        dut = self.dut
        await self.env.apb.wait()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.apb_psel.value = 1
        dut.apb_paddr.value = WINDOW_COMMIT
        dut.apb_pwdata.value = 1
        dut.apb_pwrite.value = 1
        dut.apb_pstrb.value = 0xF
        dut.apb_penable.value = 0
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.apb_pready.value) == 1 and int(dut.apb_pslverr.value) == 0, \
            "WINDOW_COMMIT with a wait state or PSLVERR"
        await RisingEdge(dut.clk)
        edge = 0
        trace = []
        await FallingEdge(dut.clk)
        self.last_commit_cycle = self.cycle
        if gap:
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            for _ in range(gap):
                await RisingEdge(dut.clk)
                edge += 1
                await FallingEdge(dut.clk)
        for _ in range(reads):
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = 0
            dut.apb_paddr.value = WINDOW_STATUS
            await RisingEdge(dut.clk)
            edge += 1
            dut.apb_penable.value = 1
            await FallingEdge(dut.clk)
            assert int(dut.apb_pready.value) == 1, "WINDOW_STATUS read with a wait state"
            value = int(dut.apb_prdata.value)
            await RisingEdge(dut.clk)
            edge += 1
            trace.append((edge, value))
            await FallingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        return trace

    async def wait_active(self, limit=20_000):
        return await self.wait_window(lambda value: not value & WS_PENDING, limit, "commit")

    async def wait_quiet(self, limit=40_000):
        return await self.wait_window(lambda value: not value & (WS_PENDING | WS_DRAIN | WS_HELD),
                                      limit, "no drain, hold or pending set")

    async def wait_state(self, states, limit=RUN_LIMIT):
        value = 0
        for _ in range(limit // 4):
            value = await self.status()
            if state_of(value) in states:
                return value
        raise AssertionError(f"STATE never reached {states}, STATUS 0x{value:08x}")

    async def wait_srst(self, limit=40_000):
        value = 0
        for _ in range(limit // 4):
            value = await self.status()
            if not value & SRST_BUSY:
                return value
        raise AssertionError(f"SRST_BUSY still set, STATUS 0x{value:08x}")

    async def until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{what} not seen within {limit} cycles")

    # BIST runs
    def online_config(self, first_row, last_row, windows, mode=MODE_ONLINE, columns=3, banks=0):
        cfg = Config()
        cfg.mode = mode
        cfg.seed = self.rng.getrandbits(64)
        cfg.bg_word = self.rng.getrandbits(72)
        cfg.ranges[0] = Range(Phys(0, 0, 0, first_row, 0), Phys(0, banks, banks, last_row, columns))
        cfg.windows = [tuple(window) for window in windows]
        return cfg

    def attach(self, cfg, program, faults=()):
        self.bist = self.env.attach(cfg, program, faults)
        self.bist.requests = QuietRequests()
        return self.bist

    def bist_errors(self):
        """Scoreboard errors of BIST requests, leaving out mission IDs that began before attach."""
        bench = self.bist
        ids = []
        for text in bench.ids.errors:
            found = re.search(r"ID (0x[0-9a-f]+)", text)
            if found is None or int(found.group(1), 16) >> 7 == 0:
                ids.append(text)
        return (bench.order.errors + ids + self.requests.errors + bench.reference.errors
                + self.env.ctrl.protocol_errors)

    async def check_log(self, what):
        """Registers and log against the reference model, and every BIST scoreboard."""
        await self.env.wait_idle_controller(40_000)
        await ClockCycles(self.dut.clk, 20)
        seen = await self.env.results()
        problems = list(self.bist_errors())
        problems += self.bist.compare_resolved(seen)
        if self.bist.ids.outstanding(0):
            problems.append(f"{self.bist.ids.outstanding(0)} BIST IDs never answered")
        log.info(f"{what}: READ_COUNT {seen['READ_COUNT']}, FAIL_COUNT {seen['FAIL_COUNT']}, LOG_COUNT "
                 f"{seen['LOG_COUNT']}, order checks {self.bist.order.checks}, model search steps "
                 f"{self.bist.reference.search_nodes}")
        self.bist.detach()
        self.problems += [f"{what}: {text}" for text in problems]
        return seen

    # Mission probes
    def probe_addr(self, rank, row, column=PROBE_COLUMN, offset=0):
        return self.map.encode(Phys(rank, 0, 0, row, column + offset))

    async def probe(self, prefix, kind, rank, row, axi_id=11, limit=3000, offset=0):
        """One single-beat mission access. Returns its response, or None when unanswered in time."""
        master = self.mission.masters[prefix]
        addr = self.probe_addr(rank, row, offset=offset)
        if kind == "write":
            event = master.init_write(addr, self.rng.randbytes(64), awid=axi_id, size=6)
        else:
            event = master.init_read(addr, 64, arid=axi_id, size=6)
        for _ in range(limit):
            if event.is_set():
                return int(event.data.resp)
            await RisingEdge(self.dut.clk)
        return None

    def expect(self, condition, text):
        if not condition:
            self.problems.append(text)
            self.dut._log.error(text)

    async def finish(self, what, firewall=True):
        """Mission traffic drained and every checker read."""
        await self.mission.join(400_000)
        await self.env.wait_idle_controller(40_000)
        await ClockCycles(self.dut.clk, 16)
        self.mission.check_complete()
        self.mission.check_controller_memory(self.env.memory)
        if firewall:
            for text in self.firewall.finish()[:8]:
                self.mission.sampler.error(text)
        self.problems += [f"mission: {text}" for text in self.mission.errors()[:10]]
        log.info(f"{what}: fragments forwarded {self.mission.forward.fragments_forwarded}, refused "
                 f"{self.mission.forward.fragments_refused}, BIST reads {self.mission.forward.bist_reads}, "
                 f"writes {self.mission.forward.bist_writes}, bursts {dict(self.mission.counts)}")
        for text in self.problems[:20]:
            self.dut._log.error(f"{what}: {text}")
        assert not self.problems, f"{what}: {len(self.problems)} problems, first: {self.problems[0]}"


class QuietRequests:
    """Stands in for a run's request scoreboard, which the bench keeps from reset on."""

    errors = []

    def on_ar(self, beat):
        pass

    def on_aw(self, beat):
        pass

    def on_w(self, beat):
        pass


class EndWatch:
    """First cycle in which the irq pin is high, with IRQ_ENABLE set to DONE and PROG_ERROR only."""

    def __init__(self, bench):
        self.cycle = None
        bench.mission.sampler.attach(self)

    def on_cycle(self, sampler):
        if self.cycle is None and sample(sampler.dut.irq) == 1:
            self.cycle = sampler.cycle


def judge_release(bench, what, row, after, last_response, end_cycle=None):
    """Probes of one row taken after a cycle, judged against the release bound of a held window.

    A grant lies between the fragment's acceptance at the port and its valid at
    the controller, so a forwarded fragment is an error only when its valid
    precedes the last response. The run's end is taken from the irq pin, which
    can follow STATE by a cycle.
    """
    reference = max(last_response, end_cycle if end_cycle is not None else last_response)
    refused, forwarded = 0, 0
    lowest, highest = None, None
    for checker in bench.mission.ports.values():
        for request in checker.completed:
            if bench.map.decode(request.addr).row != row or request.cycle <= after:
                continue
            part = request.parts[0]
            if part is axi_checkers.REFUSED:
                refused += 1
                delay = request.cycle + 1 - last_response
                lowest = delay if lowest is None else max(lowest, delay)
                bench.expect(request.cycle - reference < RELEASE_BOUND,
                             f"{what}: {request.port} {request.kind} of row {row} taken at cycle {request.cycle} "
                             f"refused, {request.cycle - last_response} cycles after the last BIST response at "
                             f"cycle {last_response} (run end seen at {end_cycle})")
                bench.expect(set(request.resp) == {DECERR}, f"{what}: refused {request.kind} of row {row} "
                             f"answered {request.resp}, expected DECERR")
            elif part is not None:
                forwarded += 1
                delay = part.valid_cycle - last_response
                highest = delay if highest is None else min(highest, delay)
                bench.expect(part.valid_cycle >= last_response,
                             f"{what}: {request.port} {request.kind} of row {row} taken at cycle {request.cycle} "
                             f"forwarded at cycle {part.valid_cycle}, before the last BIST response at cycle "
                             f"{last_response}")
                bench.expect(set(request.resp) == {OKAY}, f"{what}: forwarded {request.kind} of row {row} "
                             f"answered {request.resp}")
    bench.expect(refused >= 3 and forwarded >= 3, f"{what}: {refused} probes refused and {forwarded} forwarded "
                 f"after the commit, too few on one side")
    log.info(f"{what}: release delay from {lowest} to {highest} cycles after the last BIST response at cycle "
             f"{last_response}, run end on irq at {end_cycle}, probes refused {refused}, forwarded {forwarded}")
    return refused, forwarded, (lowest, highest)


async def bring_up(dut, seed, stall=0.2):
    bench = Bench(dut, seed)
    await bench.reset()
    bench.env.ctrl.randomize(stall)
    bench.env.ctrl.interleave = True
    return bench


def background(bench, bursts=60, workers=2, gap=6, kinds=(FIXED, WRAP)):
    """Mission bursts on both ports, in rows far above every window of these tests.

    FIXED and WRAP bursts are sent whole, so these streams do not depend on
    the fragment size.
    """
    return bench.mission.launch(bursts=bursts, workers=workers, gap=gap, kinds=kinds)


def looped_march(count, fast=FAST_ROW):
    return [loop(6, count)] + march_c_minus(fast=fast) + [end()]


async def setup_online(bench, windows, first_row, last_row, program, share=SHARE_FAST, mode=MODE_ONLINE,
                       faults=(), diag=0, columns=3, banks=0, second_range=None):
    """Configuration before any window (MAP is locked once one is valid), windows, SHARE and the model."""
    cfg = bench.online_config(first_row, last_row, windows, mode=mode, columns=columns, banks=banks)
    if second_range is not None:
        cfg.ranges[1] = second_range
    cfg.diag = diag
    await bench.env.configure(cfg)
    await bench.env.load_program(program)
    await bench.windows(windows)
    await bench.commit()
    await bench.wait_quiet()
    await bench.write(SHARE, share)
    bench.attach(cfg, program, faults)
    return cfg


async def start(bench):
    await bench.write(IRQ_STATUS, 0xFF)
    await bench.write(CTRL, START)


# =============================================================================
# Window change with BIST writes in flight
# =============================================================================
OLD_WINDOW = (1, 0, 100, 115)
CHANGES = {
    "shrink": ((1, 0, 100, 107), 112, None),
    "move":   ((1, 0, 200, 215), 105, 205),
    "remove": ((0, 0, 0, 0), 109, None),
}


async def window_change_case(dut, name, seed):
    bench = await bring_up(dut, seed, stall=0.25)
    env = bench.env
    new_window, old_row, new_row = CHANGES[name]
    windows = [OLD_WINDOW, (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    program = looped_march(40)
    await setup_online(bench, windows, 100, 115, program)
    background(bench, bursts=50)
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))

    # Writes of the window in flight with W and B held, so AWs owe W beats too
    await bench.until(lambda: len(bench.bist.r_cycles) >= 80 and bench.bist_writes_open >= 2, 60_000,
                      "BIST reads returned and writes in flight")
    env.ctrl.hold_on["b"] = True
    env.ctrl.hold("w", 80)
    await ClockCycles(dut.clk, 30)
    open_writes = bench.bist_writes_open
    owing = env.ctrl.writes_owing_w()
    await bench.window(0, *new_window)
    await bench.commit()
    await ClockCycles(dut.clk, 6)

    status = await bench.status()
    window_status = await bench.read(WINDOW_STATUS)
    log.info(f"{name}: commit with {open_writes} BIST writes open ({owing} owing W): STATUS 0x{status:08x}, "
             f"WINDOW_STATUS 0x{window_status:03x}")
    bench.expect(error_of(status) == ERROR_WINDOW_CHANGE,
                 f"{name}: ERROR {error_of(status)} after the commit, expected 9 (STATUS 0x{status:08x})")
    bench.expect(state_of(status) in (STATE_STOPPING, STATE_PROG_ERROR),
                 f"{name}: STATE {state_of(status)} with BIST responses held, expected stopping")
    bench.expect(window_status & 0x10, f"{name}: old window 0 not held, WINDOW_STATUS 0x{window_status:03x}")
    bench.expect(window_status & 0xF == new_window[0],
                 f"{name}: active bits 0x{window_status & 0xF:x}, expected 0x{new_window[0]:x}")

    # Old rows refused while the BIST writes are held
    for prefix, kind in (("tm_axi", "read"), ("cpu_axi", "write"), ("cpu_axi", "read")):
        resp = await bench.probe(prefix, kind, 0, old_row, limit=400)
        bench.expect(resp == DECERR, f"{name}: {prefix} {kind} of old row {old_row} answered {resp} while BIST "
                     f"writes are held, expected DECERR")
    await ClockCycles(dut.clk, 150)
    resp = await bench.probe("tm_axi", "write", 0, old_row, limit=400)
    bench.expect(resp == DECERR, f"{name}: write of old row {old_row} answered {resp} later in the hold")
    held = await bench.read(WINDOW_STATUS)
    bench.expect(held & 0x10, f"{name}: hold released with BIST writes outstanding, WINDOW_STATUS 0x{held:03x}")

    # Release, program error 9, then the old rows open
    env.ctrl.hold_on["b"] = False
    final = await env.wait_final(RUN_LIMIT)
    irq_status = await bench.read(IRQ_STATUS)
    bench.expect((final.state, final.error) == (STATE_PROG_ERROR, ERROR_WINDOW_CHANGE),
                 f"{name}: run ended {final}, expected program error with ERROR 9")
    bench.expect(1 <= final.error_index <= 6,
                 f"{name}: ERROR_INDEX {final.error_index}, expected an element of the loop body")
    bench.expect(irq_status & IRQ_PROG_ERROR and not irq_status & IRQ_FATAL,
                 f"{name}: IRQ_STATUS 0x{irq_status:02x}, expected PROG_ERROR and no FATAL")
    released = await bench.wait_window(lambda value: not value & WS_HELD, 20_000, "hold release")
    bench.expect(bench.bist_open() == 0, f"{name}: hold released with {bench.bist_open()} BIST requests open")
    for prefix, kind in (("tm_axi", "write"), ("cpu_axi", "read")):
        resp = await bench.probe(prefix, kind, 0, old_row)
        bench.expect(resp == OKAY, f"{name}: {prefix} {kind} of old row {old_row} answered {resp} after the "
                     f"release, expected OKAY")
    if new_row is not None:
        resp = await bench.probe("tm_axi", "read", 0, new_row)
        bench.expect(resp == DECERR, f"{name}: read of new row {new_row} answered {resp}, expected DECERR")
    log.info(f"{name}: {final}, WINDOW_STATUS after release 0x{released:03x}")
    await bench.check_log(name)
    await bench.finish(f"window change, {name}")


@cocotb.test()
async def window_change_shrink(dut):
    await window_change_case(dut, "shrink", 1)


@cocotb.test()
async def window_change_move(dut):
    await window_change_case(dut, "move", 2)


@cocotb.test()
async def window_change_remove(dut):
    await window_change_case(dut, "remove", 3)


# =============================================================================
# Window change with slow B: refusals end with the last BIST response
# =============================================================================
SLOW_B        = (500, 700)
SLOW_OLD_ROW  = 112
SLOW_NEW      = (1, 0, 100, 107)


async def prober(bench, prefix, kind, row, offset, axi_id, flag):
    """One single-beat access at a time to one address until the flag drops."""
    while flag["running"]:
        await bench.probe(prefix, kind, 0, row, axi_id=axi_id, limit=6000, offset=offset)
        await ClockCycles(bench.dut.clk, 3)


@cocotb.test()
async def window_change_slow_b(dut):
    """Window 0 shrunk with BIST writes in flight and B taking 500 to 700 cycles."""
    bench = await bring_up(dut, 22, stall=0.0)
    env = bench.env
    env.ctrl.read_latency = (4, 30)
    env.ctrl.write_latency = SLOW_B
    windows = [OLD_WINDOW, (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    await setup_online(bench, windows, 100, 115, looped_march(40))
    requests = []
    bench.mission.forward.listeners.append(
        lambda event, *items: requests.append(items[1]) if event == "bist" else None)
    await bench.write(IRQ_ENABLE, IRQ_DONE | IRQ_PROG_ERROR)
    await start(bench)
    end_watch = EndWatch(bench)
    await bench.wait_state((STATE_RUNNING,))
    await bench.until(lambda: bench.bist_writes_open >= 4, 60_000, "BIST writes in flight")

    # Old row 112 probed from both ports across the commit, the hold and the release
    flag = {"running": True}
    probes = (("tm_axi", "read"), ("cpu_axi", "write"), ("cpu_axi", "read"), ("tm_axi", "write"), ("tm_axi", "read"))
    tasks = [cocotb.start_soon(prober(bench, prefix, kind, SLOW_OLD_ROW, number, 10 + number, flag))
             for number, (prefix, kind) in enumerate(probes)]
    await ClockCycles(dut.clk, 40)
    open_writes = bench.bist_writes_open
    await bench.window(0, *SLOW_NEW)
    await bench.commit()
    commit_cycle = bench.cycle
    await ClockCycles(dut.clk, 4)
    status = await bench.status()
    bench.expect(error_of(status) == ERROR_WINDOW_CHANGE and state_of(status) in (STATE_STOPPING, STATE_PROG_ERROR),
                 f"STATUS 0x{status:08x} after the commit, expected stopping or program error with ERROR 9")

    await ClockCycles(dut.clk, 100)
    during = await bench.read(WINDOW_STATUS)
    during_open = bench.bist_writes_open
    final = await env.wait_final(RUN_LIMIT)
    await bench.until(lambda: bench.bist_open() == 0, 20_000, "every BIST response")
    await ClockCycles(dut.clk, 400)
    flag["running"] = False
    for task in tasks:
        await task
    last_response = max(request.done_cycle for request in requests)
    released = await bench.read(WINDOW_STATUS)

    judge_release(bench, "slow B", SLOW_OLD_ROW, commit_cycle + 2, last_response, end_watch.cycle)
    log.info(f"slow B: {open_writes} BIST writes open at the commit (cycle {commit_cycle}), last BIST response at "
             f"cycle {last_response}, {final}, WINDOW_STATUS 0x{released:03x}")
    bench.expect(last_response - commit_cycle >= 200, f"last BIST response {last_response - commit_cycle} cycles "
                 f"after the commit, too soon to see the hold")
    bench.expect((final.state, final.error) == (STATE_PROG_ERROR, ERROR_WINDOW_CHANGE),
                 f"run ended {final}, expected program error with ERROR 9")
    bench.expect(not during_open or during & 0x10, f"old window 0 not held with {during_open} BIST writes open, "
                 f"WINDOW_STATUS 0x{during:03x}")
    bench.expect(released & 0xF1 == 0x1, f"WINDOW_STATUS 0x{released:03x} after the last response")
    resp = await bench.probe("tm_axi", "read", 0, 104)
    bench.expect(resp == DECERR, f"read of row 104 in the new window answered {resp}")
    await bench.check_log("slow B")
    await bench.finish("window change with slow B")


# =============================================================================
# Commit with mission writes in flight to the window's rows
# =============================================================================
@cocotb.test()
async def commit_drains_mission_writes(dut):
    bench = await bring_up(dut, 4, stall=0.1)
    env = bench.env
    windows = [(1, 0, 100, 115), (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    program = [element(0, ops="w0"), element(0, ops="r0,w1"), element(0, ops="r1"), end()]
    cfg = bench.online_config(300, 303, windows)
    await env.configure(cfg)
    await env.load_program(program)
    await bench.windows(windows)
    await bench.commit()
    await bench.wait_quiet()
    await bench.write(SHARE, SHARE_FAST)

    # The model sees every W beat from here, as a W can reach the controller before its AW
    cfg.windows = [windows[0], (1, 0, 300, 315), (0, 0, 0, 0), (0, 0, 0, 0)]
    bench.attach(cfg, program)

    # Mission writes to rows 300 to 303 forwarded with their B held
    env.ctrl.hold_on["b"] = True
    tm = bench.mission.masters["tm_axi"]
    cpu = bench.mission.masters["cpu_axi"]
    events = []
    for number in range(8):
        master = tm if number % 2 else cpu
        addr = bench.probe_addr(0, 300 + number % 4, offset=number // 4)
        events.append(master.init_write(addr, bench.rng.randbytes(64), awid=number % 3, size=6))
    await bench.until(lambda: env.ctrl.outstanding_writes() >= 8, 2000, "mission writes at the controller")

    # One more write granted and left in the controller stage
    env.ctrl.hold_on["aw"] = True
    events.append(tm.init_write(bench.probe_addr(0, 302, offset=5), bench.rng.randbytes(64), awid=4, size=6))
    await bench.until(lambda: sample(dut.ddr_axi_awvalid) == 1, 500, "mission AW waiting at the controller")
    await ClockCycles(dut.clk, 4)
    before = set(id(request) for checker in bench.mission.ports.values() for queue in checker.writes.values()
                 for request in queue)

    # Window 1 over the rows, then START
    windows[1] = (1, 0, 300, 315)
    await bench.window(1, *windows[1])
    await bench.commit()
    await ClockCycles(dut.clk, 4)
    window_status = await bench.read(WINDOW_STATUS)
    bench.expect(window_status & WS_DRAIN and window_status & 0xF == 0x3,
                 f"WINDOW_STATUS 0x{window_status:03x} after the commit, expected windows 0 and 1 with the drain")
    await start(bench)
    await ClockCycles(dut.clk, 4)
    for phase in ("B and AW held", "B held"):
        for _ in range(20):
            status = await bench.status()
            bench.expect(state_of(status) == STATE_WAITING and status & DRAIN_BUSY,
                         f"{phase}: STATUS 0x{status:08x}, expected STATE 1 with DRAIN_BUSY")
            await ClockCycles(dut.clk, 10)
        bench.expect(not bench.bist_requests, f"{phase}: BIST request at the controller during the drain")
        env.ctrl.hold_on["aw"] = False
        await ClockCycles(dut.clk, 20)

    # Mission requests into the window are refused meanwhile
    resp = await bench.probe("cpu_axi", "read", 0, 301, offset=9, limit=400)
    bench.expect(resp == DECERR, f"read of row 301 during the drain answered {resp}, expected DECERR")

    env.ctrl.hold_on["b"] = False
    final = await env.wait_final(RUN_LIMIT)
    bench.expect(final.state == STATE_DONE and not final.error, f"run ended {final}, expected done")
    for event in events:
        while not event.is_set():
            await RisingEdge(dut.clk)
    drained = [request for checker in bench.mission.ports.values() for request in checker.completed
               if id(request) in before]
    last = max(part.done_cycle for request in drained for part in request.forwarded.parts)
    first = min((valid for valid, _, _, _ in bench.bist_requests), default=None)
    log.info(f"drain: {len(drained)} mission writes drained, last controller B at cycle {last}, first BIST "
             f"request valid at cycle {first}")
    bench.expect(len(drained) == 9, f"{len(drained)} of 9 drained mission writes found")
    bench.expect(first is not None and first > last,
                 f"BIST request valid at cycle {first} before the last drained B at cycle {last}")
    await bench.check_log("drain")
    await bench.finish("commit drains mission writes")


# =============================================================================
# Mission error responses beside BIST reads
# =============================================================================
@cocotb.test()
async def mission_errors_beside_reads(dut):
    bench = await bring_up(dut, 5, stall=0.2)
    env = bench.env
    env.ctrl.read_error_prob = 0.03
    env.ctrl.write_error_prob = 0.03
    windows = [(1, 0, 100, 115), (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    faults = [StuckAt(Cell(0, 0, 0, 103, 9, 17), 1), RowFault(0, 0, 0, 110, "invert")]
    await setup_online(bench, windows, 100, 115, looped_march(2), faults=faults)
    background(bench, bursts=80, workers=3, gap=2)

    # Same-ID mission reads and writes with controller error responses by address
    tasks = []
    for prefix in ("tm_axi", "cpu_axi"):
        for number in range(12):
            addr = bench.probe_addr(0, 2000 + number, offset=PORT_COLUMN[prefix])
            kind = "r" if number % 2 else "w"
            env.ctrl.error_addr[(kind, addr)] = SLVERR if number % 3 else DECERR
        tasks.append(cocotb.start_soon(error_stream(bench, prefix)))
    await start(bench)
    final = await env.wait_final(RUN_LIMIT)
    for task in tasks:
        await task
    bench.expect(final.state == STATE_DONE, f"run ended {final}, expected done")
    env.ctrl.read_error_prob = 0.0
    env.ctrl.write_error_prob = 0.0
    seen = await bench.check_log("errors")
    errors = sum(1 for checker in bench.mission.ports.values() for request in checker.completed
                 if request.forwarded is not None and set(request.resp) - {OKAY})
    bench.expect(errors >= 8, f"only {errors} mission bursts with a controller error response")
    bench.expect(seen["READ_ERR_COUNT"] or seen["WRITE_ERR_COUNT"], "no BIST error response in the run")
    await bench.finish("mission errors beside BIST reads")


async def error_stream(bench, prefix):
    master = bench.mission.masters[prefix]
    for repeat in range(3):
        events = []
        for number in range(12):
            addr = bench.probe_addr(0, 2000 + number, offset=PORT_COLUMN[prefix])
            if number % 2:
                events.append(master.init_read(addr, 64, arid=number % 2 + 2, size=6))
            else:
                events.append(master.init_write(addr, bench.rng.randbytes(64), awid=number % 2 + 2, size=6))
        for event in events:
            await event.wait()
        await ClockCycles(bench.dut.clk, bench.rng.randint(50, 300))


# =============================================================================
# ABORT with W beats owed in online mode
# =============================================================================
@cocotb.test()
async def abort_with_w_owed_online(dut):
    bench = await bring_up(dut, 6, stall=0.15)
    env = bench.env
    windows = [(1, 0, 100, 115), (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    program = [element(0, ops="w0"), loop(3, 20), element(0, fast=FAST_ROW, ops="r0,w1"),
               element(0, fast=FAST_ROW, ops="r1,w0"), end()]
    await setup_online(bench, windows, 100, 115, program)
    background(bench, bursts=60, workers=2, gap=4)
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))
    await ClockCycles(dut.clk, 300)
    env.ctrl.hold_on["w"] = True
    await bench.until(lambda: env.ctrl.writes_owing_w() >= 2, 20_000, "BIST AWs owing W beats")
    owing = env.ctrl.writes_owing_w()
    await bench.write(CTRL, ABORT)
    await ClockCycles(dut.clk, 40)
    status = await bench.status()
    bench.expect(state_of(status) == STATE_ABORTING, f"STATUS 0x{status:08x} with W held, expected aborting")
    taken = sum(len(checker.completed) for checker in bench.mission.ports.values())
    await ClockCycles(dut.clk, 60)
    env.ctrl.hold_on["w"] = False
    final = await env.wait_final(RUN_LIMIT)
    bench.expect(final.state == STATE_ABORTED, f"ABORT ended {final}, expected aborted")
    await env.wait_idle_controller(40_000)
    bench.expect(not env.ctrl.unpaired(), "AW left without its W beats at the controller")
    log.info(f"abort: {owing} AWs owed W at the ABORT, {taken} mission bursts answered by then, {final}")
    await bench.check_log("abort")
    after = sum(len(checker.completed) for checker in bench.mission.ports.values())
    bench.expect(after > taken, "no mission burst answered after the ABORT")
    await bench.finish("abort with W owed, online")


# =============================================================================
# Soft reset and block reset under mission traffic in online mode
# =============================================================================
async def first_cycle_accesses(bench, rows):
    """Mission reads and writes queued so their valid rises in the next cycle."""
    events = []
    for prefix, master in bench.mission.masters.items():
        for row in rows:
            offset = 20 + PORT_COLUMN[prefix]
            events.append(master.init_read(bench.probe_addr(0, row, offset=offset), 64, arid=12, size=6))
            events.append(master.init_write(bench.probe_addr(0, row, offset=offset + 1),
                                            bench.rng.randbytes(64), awid=13, size=6))
    return events


@cocotb.test()
async def soft_reset_online(dut):
    bench = await bring_up(dut, 7, stall=0.2)
    env = bench.env
    windows = [(1, 0, 100, 115), (1, 0, 300, 301), (0, 0, 0, 0), (0, 0, 0, 0)]
    await setup_online(bench, windows, 100, 115, looped_march(40))
    background(bench, bursts=60, workers=2, gap=4)
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))
    await bench.until(lambda: env.ctrl.outstanding_reads() and bench.bist_writes_open, 20_000,
                      "BIST reads and writes in flight")
    env.ctrl.hold("b", 100)
    env.ctrl.hold("r", 100)

    # SOFT_RESET, with accesses on APB and both mission ports in the cycle after it
    await bench.write(CTRL, SOFT_RESET)
    reset_cycle = bench.cycle
    events = await first_cycle_accesses(bench, (300, 5000))
    block_id = await bench.read(0x000)
    bench.expect(block_id == 0x4F574D42, f"ID read right after SOFT_RESET gave 0x{block_id:08x}")
    status = await bench.status()
    bench.expect(state_of(status) == STATE_IDLE and status & SRST_BUSY,
                 f"STATUS 0x{status:08x} right after SOFT_RESET, expected idle with SRST_BUSY")
    for event in events:
        await event.wait()
    probes = {(row, PROBE_COLUMN + offset) for row in (300, 5000) for offset in (20, 21, 50, 51)}
    taken = [request for checker in bench.mission.ports.values() for request in checker.completed
             if request.cycle > reset_cycle
             and (bench.map.decode(request.addr).row, bench.map.decode(request.addr).col) in probes]
    first = min((request.cycle for request in taken), default=None)
    bench.expect(first is not None and first - reset_cycle <= 4,
                 f"first mission request after the soft reset taken at cycle {first}, reset at {reset_cycle}")
    for request in taken:
        row = bench.map.decode(request.addr).row
        want = DECERR if row == 300 else OKAY
        bench.expect(set(request.resp) == {want}, f"{request.port} {request.kind} of row {row} after the soft "
                     f"reset answered {request.resp}, expected {want}")
    window_status = await bench.read(WINDOW_STATUS)
    bench.expect(window_status & 0xF == 0x3, f"windows lost by the soft reset: WINDOW_STATUS 0x{window_status:03x}")
    mode_error = await bench.write_error(MODE, MODE_ONLINE)
    srst = await bench.status()
    if srst & SRST_BUSY:
        bench.expect(mode_error == 1, "MODE written while SRST_BUSY was set")
    await bench.wait_srst()
    stray = await bench.read(STRAY_COUNT)
    bench.expect(stray == 0, f"STRAY_COUNT {stray} after the soft reset")
    bench.bist.detach()

    # A clean run after it
    cfg = bench.online_config(100, 115, windows)
    program = looped_march(1)
    await env.configure(cfg, changed_only=True)
    await env.load_program(program)
    bench.attach(cfg, program)
    await start(bench)
    final = await env.wait_final(RUN_LIMIT)
    bench.expect(final.state == STATE_DONE, f"run after the soft reset ended {final}")
    await bench.check_log("after the soft reset")
    await bench.finish("soft reset, online")


@cocotb.test()
async def block_reset_online(dut):
    bench = await bring_up(dut, 8, stall=0.2)
    env = bench.env
    dut_reset = bench.mission.sampler.attach(ResetChecker(bench.mission.sampler, dut, ("tm_axi", "cpu_axi")))
    windows = [(1, 0, 100, 115), (1, 0, 300, 301), (0, 0, 0, 0), (0, 0, 0, 0)]
    await setup_online(bench, windows, 100, 115, looped_march(40))
    background(bench, bursts=200, workers=2, gap=4)
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))
    await bench.until(lambda: env.ctrl.outstanding_reads() and bench.bist_writes_open, 20_000,
                      "BIST reads and writes in flight")
    bench.bist.detach()

    # Block, controller and masters reset together, requests queued for the first cycle
    bench.mission.cancel()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 12)
    env.ctrl.streaming(True)
    bench.mission.memory = MissionMemory()
    events = await first_cycle_accesses(bench, (300,))
    dut.rst_n.value = 1
    await Timer(1, "ns")
    block_id = await bench.read(0x000)
    for event in events:
        await event.wait()
    dut_reset.check_first_cycle()
    bench.expect(block_id == 0x4F574D42, f"ID read in the first cycle after the reset gave 0x{block_id:08x}")
    for checker in bench.mission.ports.values():
        for request in checker.completed[-2:]:
            bench.expect(set(request.resp) == {OKAY} and request.forwarded is not None,
                         f"{request.port} {request.kind} of former window row 300 answered {request.resp} after "
                         f"the block reset, expected forwarding")
    window_status = await bench.read(WINDOW_STATUS)
    shadow = [await bench.read(WINDOW + 16 * slot) for slot in range(2)]
    mode = await bench.read(MODE)
    bench.expect(window_status == 0 and shadow == [0, 0] and mode == MODE_ONLINE,
                 f"after the block reset WINDOW_STATUS 0x{window_status:03x}, WINDOW0_CTRL and WINDOW1_CTRL "
                 f"{shadow}, MODE {mode}")
    env.ctrl.streaming(False)
    env.ctrl.randomize(0.2)
    background(bench, bursts=20, workers=2)
    bench.firewall = FirewallScoreboard(AddressMap())
    await bench.finish("block reset, online", firewall=False)
    bench.expect(not dut_reset.failures, f"outputs high during the reset: {dut_reset.failures[:4]}")
    assert not bench.problems, bench.problems[0]


# =============================================================================
# Held commit, commits after fatal stop and soft reset
# =============================================================================
@cocotb.test()
async def held_commit_keeps_its_set(dut):
    bench = await bring_up(dut, 9, stall=0.1)
    env = bench.env
    await bench.windows([(0, 0, 0, 0)] * 4)

    # Mission writes forwarded with their B held, then a commit that drains
    env.ctrl.hold_on["b"] = True
    events = [bench.mission.masters["tm_axi"].init_write(bench.probe_addr(0, 6000 + n), bench.rng.randbytes(64),
                                                         awid=n, size=6) for n in range(4)]
    await bench.until(lambda: env.ctrl.outstanding_writes() >= 4, 2000, "mission writes at the controller")
    await bench.window(1, 1, 0, 400, 409)
    await bench.commit()
    await ClockCycles(dut.clk, 4)
    first = await bench.read(WINDOW_STATUS)
    bench.expect(first & WS_DRAIN and first & 0xF == 0x2, f"first set: WINDOW_STATUS 0x{first:03x}")

    # Second set held behind the drain, then later shadow writes
    await bench.window(2, 1, 0, 500, 509)
    await bench.commit()
    await ClockCycles(dut.clk, 4)
    pending = await bench.read(WINDOW_STATUS)
    bench.expect(pending & WS_PENDING, f"second set not pending behind the drain: 0x{pending:03x}")
    trace = []
    for _ in range(16):
        trace.append((bench.cycle, await bench.read(WINDOW_STATUS)))
        await ClockCycles(dut.clk, 6)
    log.info("held commit: WINDOW_STATUS with the B responses held " +
             ", ".join(f"0x{value:03x} at {cycle}" for cycle, value in trace))
    bench.expect(all(value & WS_PENDING for _, value in trace),
                 "second set left the pending state while the first drain was still held")
    await bench.window(1, 0)
    await bench.window(2, 1, 0, 600, 609)
    await bench.window(3, 1, 1, 700, 709)
    env.ctrl.hold_on["b"] = False
    for event in events:
        await event.wait()
    await bench.wait_active()
    await ClockCycles(dut.clk, 4)
    active = await bench.read(WINDOW_STATUS)
    log.info(f"held commit: WINDOW_STATUS 0x{first:03x}, 0x{pending:03x}, then 0x{active:03x}")
    bench.expect(active & 0xF == 0x6, f"active bits 0x{active & 0xF:x}, expected 0x6 from the held commit")
    for row, want in ((405, DECERR), (505, DECERR), (605, OKAY)):
        resp = await bench.probe("cpu_axi", "read", 0, row)
        bench.expect(resp == want, f"read of row {row} answered {resp}, expected {want}")
    resp = await bench.probe("cpu_axi", "read", 1, 705)
    bench.expect(resp == OKAY, f"read of rank 1 row 705 answered {resp}, expected OKAY")
    readback = [await bench.read(WINDOW + 16 * 2 + 4)]
    bench.expect(readback == [600], f"WINDOW2_FIRST reads {readback}, expected the shadow value 600")
    await bench.finish("held commit keeps its set")


async def writes_held_in_window(bench, program_rows=(100, 115)):
    """Online run in window 0 with BIST writes held at the controller."""
    env = bench.env
    windows = [(1, 0, 100, 115), (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    await setup_online(bench, windows, *program_rows, looped_march(40))
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))
    await bench.until(lambda: bench.bist_writes_open >= 2, 20_000, "BIST writes in flight")
    env.ctrl.hold_on["b"] = True
    await ClockCycles(bench.dut.clk, 40)


async def removal_probes(bench, what, limit_cycles=150):
    resp = await bench.probe("tm_axi", "write", 0, 108, limit=400)
    bench.expect(resp == DECERR, f"{what}: write of old row 108 answered {resp} while BIST writes are held")
    await ClockCycles(bench.dut.clk, limit_cycles)
    resp = await bench.probe("cpu_axi", "read", 0, 110, limit=400)
    bench.expect(resp == DECERR, f"{what}: read of old row 110 answered {resp} while BIST writes are held")
    status = await bench.read(WINDOW_STATUS)
    bench.expect(status & 0x10, f"{what}: WINDOW_STATUS 0x{status:03x} with BIST writes held, expected hold")


@cocotb.test()
async def commit_after_fatal_stop(dut):
    bench = await bring_up(dut, 10, stall=0.1)
    env = bench.env
    await writes_held_in_window(bench)

    # Stray R with a BIST ID that is not outstanding, while the B channel stays held
    busy = {axi_id for axi_id, queue in env.ctrl._read_by_id.items() if queue}
    local = next(number for number in range(127, -1, -1) if number not in busy)
    bench.bist.ids.expect_stray("r", local)
    env.ctrl.inject_stray("r", 0, local)
    status = await bench.wait_state((STATE_FATAL,), limit=4000)
    irq_status = await bench.read(IRQ_STATUS)
    bench.expect(error_of(status) == ERROR_STRAY, f"STATUS 0x{status:08x} after the stray R, expected ERROR 7")
    bench.expect(irq_status & IRQ_FATAL and not irq_status & IRQ_PROG_ERROR,
                 f"IRQ_STATUS 0x{irq_status:02x} after the stray R, expected FATAL only")
    open_writes = bench.bist_writes_open
    await bench.window(0, 0)
    await bench.commit()
    await ClockCycles(dut.clk, 4)
    await removal_probes(bench, "fatal")
    log.info(f"fatal: {open_writes} BIST writes open at the commit")

    # The hold may last until the soft reset clears the engine
    env.ctrl.hold_on["b"] = False
    await bench.until(lambda: bench.bist_writes_open <= 0, 20_000, "BIST writes answered")
    await bench.write(CTRL, SOFT_RESET)
    await bench.wait_srst()
    await bench.wait_window(lambda value: not value & WS_HELD, 2000, "hold release after the soft reset")
    resp = await bench.probe("tm_axi", "write", 0, 108)
    bench.expect(resp == OKAY, f"write of old row 108 answered {resp} after the release, expected OKAY")
    bench.bist.detach()
    await bench.finish("commit after a fatal stop")


@cocotb.test()
async def commit_after_soft_reset(dut):
    bench = await bring_up(dut, 11, stall=0.1)
    env = bench.env
    await writes_held_in_window(bench)
    await bench.write(CTRL, SOFT_RESET)
    await ClockCycles(dut.clk, 2)
    status = await bench.status()
    bench.expect(status & SRST_BUSY and state_of(status) == STATE_IDLE,
                 f"STATUS 0x{status:08x} after SOFT_RESET with writes held, expected idle and SRST_BUSY")
    mode_error = await bench.write_error(MODE, MODE_ONLINE)
    bench.expect(mode_error == 1, "MODE written while SRST_BUSY was set")
    await bench.window(0, 0)
    await bench.commit()
    await ClockCycles(dut.clk, 4)
    await removal_probes(bench, "soft reset")
    env.ctrl.hold_on["b"] = False
    await bench.wait_srst()
    released = await bench.wait_window(lambda value: not value & WS_HELD, 4000, "hold release")
    bench.expect(bench.bist_open() == 0, f"hold released with {bench.bist_open()} BIST requests open")
    resp = await bench.probe("tm_axi", "write", 0, 108)
    bench.expect(resp == OKAY, f"write of old row 108 answered {resp} after the release, expected OKAY")
    log.info(f"soft reset: WINDOW_STATUS 0x{released:03x} after the release")
    bench.bist.detach()
    await bench.finish("commit after a soft reset")


# =============================================================================
# Activation timing, element share and refusals
# =============================================================================
@cocotb.test()
async def start_element_on_activation(dut):
    """The commit of an element's window timed around the sequencer reaching it."""
    bench = await bring_up(dut, 12, stall=0.1)
    env = bench.env
    env.ctrl.write_latency = (40, 90)
    windows = [(1, 0, 100, 101), (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    cfg = bench.online_config(100, 101, windows, columns=1)
    cfg.windows = [windows[0], (1, 0, 300, 301), (0, 0, 0, 0), (0, 0, 0, 0)]
    cfg.ranges[1] = Range(Phys(0, 0, 0, 300, 0), Phys(0, 0, 0, 301, 1))
    program = [element(0, ops="w0"), element(0, ops="r0"), element(1, ops="w1"), element(1, ops="r1"), end()]
    await env.configure(cfg)
    await env.load_program(program)
    await bench.write(SHARE, SHARE_FAST)
    background(bench, bursts=400, workers=2, gap=0, kinds=(FIXED, WRAP))
    outcomes = []
    for delay in list(range(0, 36, 2)) + [48, 72, 96]:
        await bench.windows(windows)
        await bench.commit()
        await bench.wait_quiet()
        await bench.window(1, 1, 0, 300, 301)
        bench.attach(cfg, program)
        await start(bench)
        await ClockCycles(dut.clk, delay)
        await bench.commit()
        commit_cycle = bench.cycle
        final = await env.wait_final(RUN_LIMIT)
        outcomes.append((delay, final.state, final.error))
        bench.expect(final.state != STATE_FATAL, f"delay {delay}: fatal stop {final}")
        if final.state == STATE_PROG_ERROR:
            bench.expect((final.error, final.error_index) == (ERROR_WINDOW, 2),
                         f"delay {delay}: {final}, expected done or ERROR 5 at instruction 2")
        else:
            bench.expect(final.state == STATE_DONE, f"delay {delay}: {final}")
        drained = [part.done_cycle if part.done_cycle >= 0 else float("inf") for checker in bench.mission.ports.values() for request in checker.completed
                   if request.forwarded is not None for part in request.forwarded.parts
                   if part.cycle < commit_cycle]
        window_one = [valid for valid, _, _, addr in bench.bist_requests
                      if valid > commit_cycle and bench.map.decode(addr).row >= 300]
        if window_one and drained:
            bench.expect(min(window_one) > max(drained), f"delay {delay}: BIST request into window 1 at cycle "
                         f"{min(window_one)} before the drained mission response at cycle {max(drained)}")
        bench.bist_requests.clear()
        await bench.check_log(f"delay {delay}")
    log.info(f"start on activation: (delay, state, error) {outcomes}")
    states = {state for _, state, _ in outcomes}
    bench.expect({STATE_DONE, STATE_PROG_ERROR} <= states,
                 f"the delays did not straddle the element boundary: outcomes {sorted(states)}")
    await bench.finish("start on activation")


class Saturate:
    """Keeps a port queued with 16-beat INCR bursts, reads and writes alike, above the windows."""

    def __init__(self, bench, prefix, depth=24):
        self.bench = bench
        self.master = bench.mission.masters[prefix]
        self.depth = depth
        self.base = bench.mission.PORT_BASE[prefix] + (0xC0 << 24)
        self.cursor = 0
        self.events = []
        self.running = True
        self.rng = random.Random(bench.rng.getrandbits(32))
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            self.events = [event for event in self.events if not event.is_set()]
            while len(self.events) < self.depth:
                addr = self.base + self.cursor
                self.cursor += 1024
                if self.rng.random() < 0.5:
                    self.events.append(self.master.init_read(addr, 1024, arid=self.rng.randrange(16), size=6))
                else:
                    self.events.append(self.master.init_write(addr, self.rng.randbytes(1024),
                                                              awid=self.rng.randrange(16), size=6))
            await RisingEdge(self.bench.dut.clk)

    async def stop(self):
        self.running = False
        for event in self.events:
            await event.wait()


async def share_element_case(dut, ops, seed):
    bench = await bring_up(dut, seed, stall=0.0)
    env = bench.env
    env.ctrl.read_latency = (8, 40)
    env.ctrl.write_latency = (4, 30)
    env.ctrl.read_queue_limit = 32
    env.ctrl.write_queue_limit = 32
    share = ShareMonitor(bench.mission.sampler)
    windows = [(1, 0, 100, 100), (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    cfg = bench.online_config(100, 100, windows, columns=127, banks=3)
    cfg.bg_word = 0
    program = [element(0, ops=ops), end()]
    await env.configure(cfg)
    await env.load_program(program)
    await bench.windows(windows)
    await bench.commit()
    await bench.wait_quiet()
    await bench.write(SHARE, SHARE_EIGHTH)
    bench.attach(cfg, program)
    feeders = [Saturate(bench, prefix) for prefix in ("tm_axi", "cpu_axi")]
    await ClockCycles(dut.clk, 400)
    share.begin(bench.cycle)
    await start(bench)
    final = await env.wait_final(RUN_LIMIT)
    end_cycle = bench.cycle
    for feeder in feeders:
        await feeder.stop()
    bench.expect(final.state == STATE_DONE, f"{ops}: run ended {final}")
    cycles = [fire for _, fire, _, _ in bench.bist_requests]
    first, last = min(cycles), max(cycles)
    label = f"share, element {ops}"
    if last - first < 4096 + 1024:
        bench.expect(False, f"{label}: the element lasted {last - first} cycles, too short for a 4,096-cycle window")
    else:
        figures = share.windows(first + 512, last - 256, 4096)
        low, high = figures["lowest"][0], figures["highest"][0]
        log.info(f"{label}: BIST {figures['bist']} of {figures['beats']} data beats over {figures['cycles']} "
                 f"cycles, windows {100 * low:.2f}% to {100 * high:.2f}%, longest waits "
                 f"{bench.mission.wait.report()}")
        bench.expect(0.115 <= low and high <= 0.135,
                     f"{label}: BIST share {100 * low:.2f}% to {100 * high:.2f}% of the data beats, "
                     f"target 11.5% to 13.5%")
    bench.expect(end_cycle > last, "run end before its last request")
    await bench.check_log(label)
    await bench.finish(label)


@cocotb.test()
async def share_write_element(dut):
    await share_element_case(dut, "w0", 13)


@cocotb.test()
async def share_read_element(dut):
    await share_element_case(dut, "r0", 14)


@cocotb.test()
async def start_refused_share_zero(dut):
    bench = await bring_up(dut, 15)
    windows = [(1, 0, 100, 115), (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    cfg = await setup_online(bench, windows, 100, 103, looped_march(50), share=0)
    bench.bist.detach()
    for mode in (MODE_ONLINE, MODE_DIAG):
        await bench.write(MODE, mode)
        await bench.write(DIAG, 1)
        error = await bench.write_error(CTRL, START)
        await ClockCycles(dut.clk, 4)
        status = await bench.status()
        bench.expect(error == 1, f"START in mode {mode} with SHARE 0 accepted")
        bench.expect(state_of(status) == STATE_IDLE and not status & BUSY,
                     f"mode {mode}: STATUS 0x{status:08x} after the refused START")
    await bench.write(MODE, MODE_ONLINE)
    await bench.write(SHARE, SHARE_FAST)
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))
    error = await bench.write_error(SHARE, SHARE_EIGHTH)
    bench.expect(error == 1, "SHARE written while BUSY")
    error = await bench.write_error(SHARE, 0)
    bench.expect(error == 1, "SHARE 0 written while BUSY")
    await bench.write(CTRL, ABORT)
    final = await bench.env.wait_final(RUN_LIMIT)
    bench.expect(final.state == STATE_ABORTED, f"ABORT ended {final}")
    share = await bench.read(SHARE)
    bench.expect(share == SHARE_FAST, f"SHARE reads {share} after the refused writes")
    del cfg
    await bench.finish("START refused with SHARE 0")


@cocotb.test()
async def refused_write_slow_w(dut):
    """Refused writes whose W beats come one every ten cycles: B after the last W beat."""
    bench = await bring_up(dut, 16)
    windows = [(1, 0, 100, 115), (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    await bench.windows(windows)
    await bench.commit()
    await bench.wait_quiet()

    def slow(rng):
        while True:
            for beat in range(10):
                yield beat != 0

    for master in bench.mission.masters.values():
        master.write_if.w_channel.set_pause_generator(slow(None))
    cases = (("tm_axi", 8, MODE_ONLINE, DECERR), ("cpu_axi", 4, MODE_ONLINE, DECERR),
             ("tm_axi", 2, MODE_ONLINE, DECERR), ("cpu_axi", 8, MODE_OFFLINE, SLVERR))
    for prefix, beats, mode, want in cases:
        await bench.write(MODE, mode)
        await ClockCycles(dut.clk, 4)
        master = bench.mission.masters[prefix]
        addr = bench.probe_addr(0, 104)
        checker = bench.mission.ports[prefix]
        taken = len(checker.completed)
        result = await master.write(addr, bench.rng.randbytes(64 * beats), awid=5, size=6)
        request = checker.completed[taken]
        last_w = request.wdata and len(request.wdata) == beats
        log.info(f"slow W, {beats} beats on {prefix} in mode {mode}: B {int(result.resp)} at cycle "
                 f"{request.done_cycle}, taken at {request.cycle}")
        bench.expect(int(result.resp) == want, f"{prefix} {beats}-beat write answered {int(result.resp)}, "
                     f"expected {want}")
        bench.expect(last_w and request.done_cycle - request.cycle >= 10 * (beats - 1),
                     f"{prefix} {beats}-beat write: B at cycle {request.done_cycle}, {len(request.wdata)} W beats")
    for master in bench.mission.masters.values():
        master.write_if.w_channel.clear_pause_generator()
    await bench.write(MODE, MODE_ONLINE)
    await bench.finish("refused write with slow W", firewall=False)


@cocotb.test()
async def midrun_drain_state(dut):
    """A drain that starts during a run leaves STATE at running."""
    bench = await bring_up(dut, 17, stall=0.1)
    env = bench.env
    windows = [(1, 0, 100, 115), (0, 0, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)]
    await setup_online(bench, windows, 100, 115, looped_march(6))
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))
    env.ctrl.hold_on["b"] = True
    events = [bench.mission.masters["cpu_axi"].init_write(bench.probe_addr(0, 7000 + n), bench.rng.randbytes(64),
                                                          awid=n, size=6) for n in range(3)]
    await bench.until(lambda: env.ctrl.outstanding_writes() >= 3, 3000, "mission writes at the controller")
    await bench.window(1, 1, 0, 900, 909)
    await bench.commit()
    await ClockCycles(dut.clk, 4)
    seen = set()
    for _ in range(30):
        status = await bench.status()
        if status & DRAIN_BUSY:
            seen.add(state_of(status))
        await ClockCycles(dut.clk, 8)
    bench.expect(seen == {STATE_RUNNING}, f"STATE during the mid-run drain {sorted(seen)}, expected only 2")
    env.ctrl.hold_on["b"] = False
    for event in events:
        await event.wait()
    final = await env.wait_final(RUN_LIMIT)
    bench.expect(final.state == STATE_DONE, f"run ended {final}")
    await bench.check_log("mid-run drain")
    await bench.finish("mid-run drain")


# =============================================================================
# Windows released one by one beside a diagnostic loop
# =============================================================================
WINDOW1_MOVES = (((1, 0, 400, 409), 305, 0), ((1, 0, 500, 509), 405, 1))
TRACE_READS   = 10


@cocotb.test()
async def windows_released_one_by_one(dut):
    """Window 1 moved twice while a diagnostic loop runs in window 0."""
    bench = await bring_up(dut, 21, stall=0.1)
    env = bench.env
    windows = [(1, 0, 100, 115), (1, 0, 300, 309), (0, 0, 0, 0), (0, 0, 0, 0)]
    program = [element(0, fast=FAST_ROW, ops="r0,w1,r1,w0"), end()]
    cfg = bench.online_config(100, 101, windows, mode=MODE_DIAG, columns=3)
    cfg.diag = 0
    cfg.diag_repeats = 3000
    await env.configure(cfg)
    await env.load_program(program)
    await bench.windows(windows)
    await bench.commit()
    await bench.wait_quiet()
    await bench.write(SHARE, SHARE_FAST)
    bench.attach(cfg, program)
    background(bench, bursts=80, workers=2, gap=4)
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))

    held_reads = 0
    notes = []
    for new_window, old_row, gap in WINDOW1_MOVES:
        label = f"window 1 to rows {new_window[2]} to {new_window[3]}"
        resp = await bench.probe("cpu_axi", "read", 0, 105, limit=600)
        bench.expect(resp == DECERR, f"{label}: read of window 0 row 105 answered {resp}")
        resp = await bench.probe("tm_axi", "read", 0, old_row, limit=600)
        bench.expect(resp == DECERR, f"{label}: read of row {old_row} answered {resp} before the change")

        # No drain left from the last change, so the set is active in the second cycle after its commit
        value = await bench.poll_window(lambda v: not v & (WS_DRAIN | WS_PENDING), 20_000)
        bench.expect(not value & (WS_DRAIN | WS_PENDING), f"{label}: drain or set pending before the commit, "
                     f"WINDOW_STATUS 0x{value:03x}")
        await bench.window(1, *new_window)
        trace = await bench.commit_traced(TRACE_READS, gap)
        held = [edge for edge, value in trace if value & 0x20]
        pending = [edge for edge, value in trace if value & WS_PENDING]
        held_reads += len(held)
        notes.append(f"{label}: " + " ".join(f"{edge}:0x{value:03x}" for edge, value in trace))
        last = trace[-1][1]
        bench.expect(last & 0xF == 0x3 and not last & WS_PENDING,
                     f"{label}: set not active {trace[-1][0]} edges after its commit, WINDOW_STATUS 0x{last:03x}")
        bench.expect(all(edge <= 4 for edge in held) and len(held) <= 1,
                     f"{label}: window 1 held in the reads at edges {held}, expected for one cycle only")
        bench.expect(all(edge <= 3 for edge in pending),
                     f"{label}: set pending in the reads at edges {pending}, expected in the cycle after the commit")

        # Old rows open again, with the loop still running
        value = await bench.poll_window(lambda v: not v & 0x20, 2000)
        bench.expect(not value & 0x20, f"{label}: window 1 still held 2,000 cycles after the commit, "
                     f"WINDOW_STATUS 0x{value:03x}")
        for prefix, kind in (("tm_axi", "write"), ("cpu_axi", "read"), ("cpu_axi", "write"), ("tm_axi", "read")):
            resp = await bench.probe(prefix, kind, 0, old_row, limit=2000)
            bench.expect(resp == OKAY, f"{label}: {prefix} {kind} of old row {old_row} answered {resp} after the "
                         f"release, expected OKAY")
        status = await bench.status()
        bench.expect(state_of(status) == STATE_RUNNING, f"{label}: STATUS 0x{status:08x}, the loop stopped")

    bench.expect(held_reads == 1, f"window 1 seen held in {held_reads} reads over two commits read on opposite "
                 f"edges, a hold of exactly one cycle shows in one")
    await bench.write(CTRL, ABORT)
    final = await env.wait_final(RUN_LIMIT)
    bench.expect(final.state == STATE_ABORTED, f"ABORT ended {final}")
    quiet = await bench.wait_quiet()
    for row, want in ((105, DECERR), (305, OKAY), (405, OKAY), (505, DECERR)):
        resp = await bench.probe("tm_axi", "read", 0, row)
        bench.expect(resp == want, f"read of row {row} after the loop answered {resp}, expected {want}")
    log.info("released one by one: WINDOW_STATUS reads (edge:value) " + "; ".join(notes)
             + f"; after ABORT 0x{quiet:03x}, {final}")
    await bench.check_log("windows released one by one")
    await bench.finish("windows released one by one")


# =============================================================================
# Diagnostic loops
# =============================================================================
async def diagnostic_case(dut, seed, ops, faults, what, move_unused=False):
    bench = await bring_up(dut, seed, stall=0.2)
    env = bench.env
    windows = [(1, 0, 100, 115), (1, 0, 300, 309), (0, 0, 0, 0), (0, 0, 0, 0)]
    program = [element(0, ops="w1"), element(0, fast=FAST_ROW, ops=ops), end()]
    cfg = bench.online_config(100, 101, windows, mode=MODE_DIAG, columns=3)
    cfg.bg_word = 0
    cfg.diag = 1
    cfg.diag_repeats = 600
    await env.configure(cfg)
    await env.load_program(program)
    await bench.windows(windows)
    await bench.commit()
    await bench.wait_quiet()
    await bench.write(SHARE, SHARE_FAST)
    bench.attach(cfg, program, faults)
    watched = {bench.map.encode(Phys(0, 0, 0, fault.cell.row, fault.cell.column >> 3)) for fault in faults}
    trace = []

    def on_ar(beat):
        if beat.axi_id >> 7 == 0 and beat.addr in watched:
            trace.append(f"AR {beat.axi_id:#x} row {bench.map.decode(beat.addr).row} "
                         f"col {bench.map.decode(beat.addr).col} @{beat.cycle}")

    def on_r(beat):
        if beat.axi_id >> 7 == 0 and beat.addr in watched:
            trace.append(f"R {beat.axi_id:#x} @{beat.cycle}")

    env.ctrl.on_ar.append(on_ar)
    env.ctrl.on_r.append(on_r)
    background(bench, bursts=80, workers=2, gap=4)
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))
    steps = 2 * 4
    reads_per_repeat = steps * sum(1 for op in ops.split(",") if op.startswith("r"))

    notes = []
    if move_unused:
        # Window 1 is not in use, so its old version is held for one cycle only while the loop runs
        await bench.window(1, 1, 0, 400, 409)
        await bench.commit()
        await ClockCycles(dut.clk, 8)
        held = await bench.read(WINDOW_STATUS)
        resp = await bench.probe("tm_axi", "read", 0, 305, limit=400)
        await bench.window(1, 1, 0, 500, 509)
        await bench.commit()
        active = await bench.poll_window(lambda value: not value & WS_PENDING, 2000)
        notes.append(f"after moving window 1: 0x{held:03x}, after moving it again: 0x{active:03x}, read of "
                     f"row 305 {resp}")
        bench.expect(not held & 0x20 and resp == OKAY,
                     f"old window 1 held during the loop although not in use: WINDOW_STATUS 0x{held:03x}, row 305 "
                     f"read {resp}")
        bench.expect(not active & WS_PENDING, f"second move of window 1 still pending: 0x{active:03x}")

    await bench.until(lambda: len(bench.bist.r_cycles) >= 6 * reads_per_repeat, 200_000, "six repeats")
    status = await bench.status()
    bench.expect(state_of(status) == STATE_RUNNING, f"{what}: STATUS 0x{status:08x} during the loop")
    await bench.write(CTRL, ABORT)
    final = await env.wait_final(RUN_LIMIT)
    bench.expect(final.state == STATE_ABORTED, f"{what}: ABORT ended {final}")
    repeats = len(bench.bist.r_cycles) / max(1, reads_per_repeat)
    bench.expect(repeats < cfg.diag_repeats, f"{what}: {repeats} repeats, more than the model holds")
    if move_unused:
        active = await bench.wait_quiet()
        resp = await bench.probe("tm_axi", "read", 0, 305)
        notes.append(f"after ABORT 0x{active:03x}, read of row 305 {resp}")
        bench.expect(resp == OKAY, f"row 305 read answered {resp} after the loop, expected OKAY")
        resp = await bench.probe("tm_axi", "read", 0, 505)
        bench.expect(resp == DECERR, f"row 505 read answered {resp} after the loop, expected DECERR")
    seen = await bench.check_log(what)
    records = [LogRecord.unpack(word) for word in seen["LOG"]]
    log.info(f"{what}: records (row, col, op, iteration) "
             + " ".join(f"({r.phys.row},{r.phys.col},{r.op},{r.iteration})" for r in records))
    log.info(f"{what}: fault addresses at the controller: " + "; ".join(trace))
    iterations = sorted({(word >> 15) & 0x7FF for word in seen["LOG"]})
    log.info(f"{what}: {repeats:.1f} repeats, {final}, iterations in the log {iterations[:12]} "
             f"({len(iterations)}), {'; '.join(notes)}")
    if faults:
        bench.expect(len(iterations) >= 5, f"{what}: records name only iterations {iterations}")
    await bench.finish(what)


@cocotb.test()
async def diag_read_only_loop(dut):
    faults = [StuckAt(Cell(0, 0, 0, 101, 17, 40), 1), StuckAt(Cell(0, 0, 0, 100, 9, 3), 1)]
    await diagnostic_case(dut, 18, "r0", faults, "diagnostic read-only loop", move_unused=True)


@cocotb.test()
async def diag_read_only_two_reads(dut):
    faults = [StuckAt(Cell(0, 0, 0, 100, 25, 66), 1)]
    await diagnostic_case(dut, 19, "r0,r0", faults, "diagnostic loop of two reads")


@cocotb.test()
async def diag_read_write_loop(dut):
    faults = [Transition(Cell(0, 0, 0, 101, 3, 12), True), StuckAt(Cell(0, 0, 0, 100, 30, 70), 0)]
    await diagnostic_case(dut, 20, "r0,w1,r1,w0", faults, "diagnostic read-write loop")


# =============================================================================
# Window hand-over cases from the protocol model
# =============================================================================
ROW_A = 200
ROW_B = 201
NO_WINDOW = (0, 0, 0, 0)
HANDOVER_PROBES = 4


class Handover:
    """Single-address elements, mission reads of row A on both ports, and the BIST requests seen."""

    def __init__(self, bench):
        self.bench = bench
        self.requests = []
        self.flag = {"running": False}
        self.tasks = []
        self.commit_cycle = None
        self.end_watch = None
        bench.mission.forward.listeners.append(
            lambda event, *items: self.requests.append(items) if event == "bist" else None)

    async def setup(self, windows, program, mode=MODE_ONLINE, second_range=None, attach=True):
        bench = self.bench
        cfg = bench.online_config(ROW_A, ROW_A, windows, mode=mode, columns=0)
        if second_range is not None:
            cfg.ranges[1] = Range(Phys(0, 0, 0, second_range, 0), Phys(0, 0, 0, second_range, 0))
        await bench.env.configure(cfg)
        await bench.env.load_program(program)
        await bench.windows(windows)
        await bench.commit()
        await bench.wait_quiet()
        await bench.write(SHARE, 255)
        await bench.write(IRQ_ENABLE, IRQ_DONE | IRQ_PROG_ERROR)
        if attach:
            bench.attach(cfg, program)
        return cfg

    async def start(self):
        await start(self.bench)
        self.end_watch = EndWatch(self.bench)

    def probe(self, row=ROW_A):
        self.flag["running"] = True
        for number in range(HANDOVER_PROBES):
            prefix = ("tm_axi", "cpu_axi")[number % 2]
            self.tasks.append(cocotb.start_soon(prober(self.bench, prefix, "read", row, 8 + number, 4 + number,
                                                       self.flag)))

    async def stop_probes(self):
        self.flag["running"] = False
        for task in self.tasks:
            await task
        self.tasks = []

    async def commit_now(self):
        await self.bench.commit_traced(1)
        self.commit_cycle = self.bench.last_commit_cycle

    def bist_seen(self, kind, row):
        return [request for channel, request in self.requests
                if channel == ("aw" if kind == "write" else "ar") and self.bench.map.decode(request.addr).row == row]

    def last_response(self):
        return max((request.done_cycle for _, request in self.requests), default=-1)

    def judge(self, what, last_response, row=ROW_A, end=True):
        end_cycle = self.end_watch.cycle if end else None
        refused, forwarded, _ = judge_release(self.bench, what, row, self.commit_cycle + 2, last_response, end_cycle)
        return refused, forwarded


async def wait_bist_aw(bench, limit=4000):
    await bench.until(lambda: sample(bench.dut.ddr_axi_awvalid) == 1
                      and split_downstream_id(sample(bench.dut.ddr_axi_awid))[0] == 0, limit,
                      "BIST AW at the controller port")


# The second element lies in window 0 over row B, and its fenced start keeps STATE running
ONE_WRITE       = [element(0, ops="w0"), end()]
WRITE_THEN_B    = [element(0, ops="w0"), element(1, ops="w0"), end()]
WINDOWS_A       = [NO_WINDOW, (1, 0, ROW_A, ROW_A), NO_WINDOW, NO_WINDOW]
WINDOWS_A_AND_B = [(1, 0, ROW_B, ROW_B), (1, 0, ROW_A, ROW_A), NO_WINDOW, NO_WINDOW]


def expect_change_outcome(bench, what, before, after, running, final=None):
    """A window change while running stops the run with ERROR 9, one while stopping lets it end done."""
    if running:
        bench.expect(state_of(before) == STATE_RUNNING, f"{what}: STATUS 0x{before:08x} before the commit, the "
                     f"second element should still wait for the write, so the case did not run")
        bench.expect(error_of(after) == ERROR_WINDOW_CHANGE and state_of(after) == STATE_STOPPING,
                     f"{what}: STATUS 0x{after:08x} after the commit, expected stopping with ERROR 9")
        bench.expect(final is None or (final.state, final.error) == (STATE_PROG_ERROR, ERROR_WINDOW_CHANGE),
                     f"{what}: run ended {final}, expected program error with ERROR 9")
    else:
        bench.expect(state_of(before) == STATE_STOPPING, f"{what}: STATUS 0x{before:08x} before the commit, not "
                     f"yet stopping after END, so the case did not run")
        bench.expect(error_of(after) == 0 and state_of(after) == STATE_STOPPING,
                     f"{what}: STATUS 0x{after:08x} after the commit, expected stopping with no error")
        bench.expect(final is None or (final.state, final.error) == (STATE_DONE, 0),
                     f"{what}: run ended {final}, expected done with no error")


async def handover_presented(dut, seed, what, abort=False, settle=0, running=False):
    """An element's write presented at the controller with AW held, then its window removed."""
    bench = await bring_up(dut, seed, stall=0.0)
    env = bench.env
    env.ctrl.write_latency = (40, 60)
    handover = Handover(bench)
    if running:
        await handover.setup(WINDOWS_A_AND_B, WRITE_THEN_B, second_range=ROW_B)
    else:
        await handover.setup(WINDOWS_A, ONE_WRITE)
    handover.probe()
    env.ctrl.hold_on["aw"] = True
    await handover.start()
    await wait_bist_aw(bench)
    if settle:
        await ClockCycles(dut.clk, settle)
    if abort:
        await bench.write(CTRL, ABORT)
    before = await bench.status()
    await bench.window(1, 0)
    await handover.commit_now()
    await ClockCycles(dut.clk, 6)
    status = await bench.status()
    held = await bench.read(WINDOW_STATUS)
    await ClockCycles(dut.clk, 50)
    held_late = await bench.read(WINDOW_STATUS)
    env.ctrl.hold_on["aw"] = False
    final = await env.wait_final(RUN_LIMIT)
    await bench.until(lambda: bench.bist_open() == 0, 4000, "the BIST write's B")
    await ClockCycles(dut.clk, 100)
    await handover.stop_probes()
    released = await bench.read(WINDOW_STATUS)
    irq_status = await bench.read(IRQ_STATUS)
    writes = handover.bist_seen("write", ROW_A)
    last_response = handover.last_response()
    refused, forwarded = handover.judge(what, last_response)
    log.info(f"{what}: STATUS 0x{before:08x} before the commit and 0x{status:08x} after it, WINDOW_STATUS "
             f"0x{held:03x}, 0x{held_late:03x} with AW held, 0x{released:03x} after the B, {len(writes)} BIST writes "
             f"to row A, last BIST response at cycle {last_response}, commit at {handover.commit_cycle}, {final}, "
             f"ERROR_INDEX {final.error_index}")
    if abort:
        bench.expect(final.state == STATE_ABORTED, f"{what}: run ended {final}, expected aborted")
    else:
        expect_change_outcome(bench, what, before, status, running, final)
    bench.expect(not irq_status & IRQ_FATAL and final.error != ERROR_OUTSIDE, f"{what}: fatal stop, {final}")
    bench.expect(held & 0x20 and held_late & 0x20, f"{what}: window 1 not held with the write's AW held, "
                 f"WINDOW_STATUS 0x{held:03x} and 0x{held_late:03x}")
    bench.expect(len(writes) == 1 and writes[0].done_cycle > 0, f"{what}: {len(writes)} BIST writes to row A answered")
    bench.expect(len(handover.requests) == 1, f"{what}: {len(handover.requests)} BIST requests, expected the "
                 f"write to row A alone")
    bench.expect(released & 0xFF == (0x1 if running else 0), f"{what}: WINDOW_STATUS 0x{released:03x} after the B")
    await bench.check_log(what)
    await bench.finish(what)


@cocotb.test()
async def abort_with_op_presented(dut):
    """ABORT with the only write held at the controller's AW, then its window removed: held until the B."""
    await handover_presented(dut, 31, "abort with the write presented", abort=True)


@cocotb.test()
async def remove_with_op_presented(dut):
    """The window of the last write removed after END with its AW presented: done, held until the B."""
    await handover_presented(dut, 32, "removal with the write presented")


@cocotb.test()
async def remove_with_op_waiting(dut):
    """The same with the AW held for eight cycles before the commit."""
    await handover_presented(dut, 33, "removal with the write waiting", settle=8)


@cocotb.test()
async def remove_with_op_running(dut):
    """The same with an element over row B waiting for the write's B: ERROR 9, held until the B."""
    await handover_presented(dut, 37, "removal with the run waiting on the write", settle=8, running=True)


async def soft_reset_held_case(dut, seed, what, running):
    """Window of a write with its B held removed, then a soft reset: held as long as SRST_BUSY."""
    bench = await bring_up(dut, seed, stall=0.0)
    env = bench.env
    handover = Handover(bench)
    if running:
        await handover.setup(WINDOWS_A_AND_B, WRITE_THEN_B, second_range=ROW_B, attach=False)
    else:
        await handover.setup(WINDOWS_A, ONE_WRITE, attach=False)
    stray = await bench.read(STRAY_COUNT)
    handover.probe()
    env.ctrl.hold_on["b"] = True
    await handover.start()
    await bench.until(lambda: bench.bist_writes_open >= 1, 4000, "BIST write at the controller")
    await ClockCycles(dut.clk, 10)
    before = await bench.status()
    await bench.window(1, 0)
    await handover.commit_now()
    await ClockCycles(dut.clk, 4)
    stopped = await bench.status()
    await bench.write(CTRL, SOFT_RESET)
    trace = []

    async def sample_both():
        cycle = bench.cycle
        status = await bench.status()
        trace.append((cycle, status, await bench.read(WINDOW_STATUS)))

    for _ in range(12):
        await sample_both()
    env.ctrl.hold_on["b"] = False
    await bench.until(lambda: bench.bist_open() == 0, 4000, "the BIST write's B")
    b_cycle = handover.last_response()
    for _ in range(12):
        await sample_both()
    await ClockCycles(dut.clk, 100)
    await handover.stop_probes()
    after = await bench.read(STRAY_COUNT)
    refused, forwarded = handover.judge(what, b_cycle, end=False)
    log.info(f"{what}: STATUS 0x{before:08x} before the commit, 0x{stopped:08x} before the soft reset, B at cycle "
             f"{b_cycle}, (cycle, STATUS, WINDOW_STATUS) " + " ".join(f"({cycle}, 0x{status:08x}, 0x{window:03x})"
                                                                  for cycle, status, window in trace)
             + f", probes refused {refused}, forwarded {forwarded}")
    expect_change_outcome(bench, what, before, stopped, running)
    for cycle, status, window in trace:
        if cycle < b_cycle:
            bench.expect(status & SRST_BUSY and window & 0x20, f"{what}: cycle {cycle} before the B: STATUS "
                         f"0x{status:08x}, WINDOW_STATUS 0x{window:03x}, expected SRST_BUSY and window 1 held")
        elif cycle > b_cycle + 8:
            bench.expect(not status & SRST_BUSY and not window & 0x20, f"{what}: cycle {cycle} after the B: STATUS "
                         f"0x{status:08x}, WINDOW_STATUS 0x{window:03x}, expected neither SRST_BUSY nor a hold")
    bench.expect(after == stray, f"{what}: STRAY_COUNT {stray} before and {after} after the soft reset")
    await bench.finish(what)


@cocotb.test()
async def soft_reset_with_window_held(dut):
    """The window of the last write removed after END, then a soft reset."""
    await soft_reset_held_case(dut, 34, "soft reset with window 1 held", running=False)


@cocotb.test()
async def soft_reset_with_window_held_running(dut):
    """The same with an element over row B waiting for the write's B, so the removal stops the run with ERROR 9."""
    await soft_reset_held_case(dut, 38, "soft reset with window 1 held while running", running=True)


@cocotb.test()
async def fenced_start_with_window_held(dut):
    """Write to row A in window 1 with its B held, a fenced element over row B next, then window 1 removed."""
    bench = await bring_up(dut, 35, stall=0.0)
    env = bench.env
    what = "fenced start with window 1 held"
    handover = Handover(bench)
    await handover.setup(WINDOWS_A_AND_B, WRITE_THEN_B, second_range=ROW_B)
    handover.probe()
    env.ctrl.hold_on["b"] = True
    await handover.start()
    await bench.until(lambda: bench.bist_writes_open >= 1, 4000, "BIST write at the controller")
    await ClockCycles(dut.clk, 40)
    early_b = handover.bist_seen("write", ROW_B)
    before = await bench.status()
    await bench.window(1, 0)
    await handover.commit_now()
    await ClockCycles(dut.clk, 4)
    status = await bench.status()
    held = await bench.read(WINDOW_STATUS)
    await ClockCycles(dut.clk, 40)
    env.ctrl.hold_on["b"] = False
    final = await env.wait_final(RUN_LIMIT)
    await bench.until(lambda: bench.bist_open() == 0, 4000, "the BIST write's B")
    await ClockCycles(dut.clk, 100)
    await handover.stop_probes()
    irq_status = await bench.read(IRQ_STATUS)
    writes_a = handover.bist_seen("write", ROW_A)
    writes_b = handover.bist_seen("write", ROW_B)
    last_response = max(request.done_cycle for request in writes_a) if writes_a else -1
    refused, forwarded = handover.judge(what, last_response)
    log.info(f"{what}: STATUS 0x{before:08x} before and 0x{status:08x} after the commit, WINDOW_STATUS "
             f"0x{held:03x} after it, writes to row A "
             f"{len(writes_a)} answered at {last_response}, to row B {[r.cycle for r in writes_b]}, probes refused "
             f"{refused}, forwarded {forwarded}, {final}")
    bench.expect(not early_b, f"{what}: write to row B at cycle {early_b[0].cycle if early_b else 0} before the "
                 f"B of the write to row A")
    bench.expect(all(request.cycle > last_response for request in writes_b),
                 f"{what}: write to row B before the B of the write to row A at cycle {last_response}")
    bench.expect(state_of(before) == STATE_RUNNING, f"{what}: STATUS 0x{before:08x} before the commit, the "
                 f"element over row B should still wait for the B, so the case did not run")
    bench.expect(error_of(status) == ERROR_WINDOW_CHANGE and held & 0x20,
                 f"{what}: STATUS 0x{status:08x}, WINDOW_STATUS 0x{held:03x}, expected ERROR 9 and window 1 held")
    bench.expect((final.state, final.error) == (STATE_PROG_ERROR, ERROR_WINDOW_CHANGE),
                 f"{what}: run ended {final}, expected program error with ERROR 9")
    bench.expect(not irq_status & IRQ_FATAL, f"{what}: IRQ FATAL, {final}")
    await bench.check_log(what)
    await bench.finish(what)


@cocotb.test()
async def diag_other_window_removed_and_restored(dut):
    """Diagnostic loop in window 0 while window 1 is removed and committed again, twice."""
    bench = await bring_up(dut, 36, stall=0.0)
    env = bench.env
    env.ctrl.fixed_read = 30
    env.ctrl.fixed_write = 30
    what = "window 1 removed and restored beside a diagnostic loop"
    handover = Handover(bench)
    windows = [(1, 0, ROW_A, ROW_A), (1, 0, ROW_B, ROW_B), NO_WINDOW, NO_WINDOW]
    cfg = await handover.setup(windows, [element(0, ops="w0,r0"), end()], mode=MODE_DIAG, attach=False)
    cfg.diag_repeats = 3000
    bench.attach(cfg, [element(0, ops="w0,r0"), end()])
    handover.probe(ROW_B)
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))
    await ClockCycles(dut.clk, 200)

    held_reads = 0
    spans = []
    for gap in (0, 1):
        await bench.poll_window(lambda value: not value & (WS_DRAIN | WS_PENDING | WS_HELD), 4000)
        await bench.window(1, 0)
        removal = await bench.commit_traced(6, gap)
        removed_at = bench.last_commit_cycle
        held_reads += sum(1 for _, value in removal if value & 0x20)
        await ClockCycles(dut.clk, 20)
        await bench.window(1, 1, 0, ROW_B, ROW_B)
        restore = await bench.commit_traced(6, 0)
        restored_at = bench.last_commit_cycle
        spans.append((removed_at, restored_at))
        log.info(f"{what}: removal reads " + " ".join(f"{edge}:0x{value:03x}" for edge, value in removal)
                 + ", restore reads " + " ".join(f"{edge}:0x{value:03x}" for edge, value in restore))
        bench.expect(removal[-1][1] & 0xF == 0x1 and not removal[-1][1] & WS_PENDING,
                     f"{what}: removal not active, WINDOW_STATUS 0x{removal[-1][1]:03x}")
        bench.expect(restore[-1][1] & 0xF == 0x3 and not restore[-1][1] & WS_PENDING,
                     f"{what}: restore not active, WINDOW_STATUS 0x{restore[-1][1]:03x}")
        bench.expect(all(edge <= 4 for edge, value in removal if value & 0x20),
                     f"{what}: window 1 held past the first cycles: {removal}")
        bench.expect(all(edge <= 3 for edge, value in removal + restore if value & WS_PENDING),
                     f"{what}: set pending past the cycle after its commit")
        await ClockCycles(dut.clk, 200)
        status = await bench.status()
        bench.expect(state_of(status) == STATE_RUNNING, f"{what}: loop stopped, STATUS 0x{status:08x}")
    bench.expect(held_reads == 1, f"{what}: window 1 seen held in {held_reads} reads over two removals read on "
                 f"opposite edges, a hold of exactly one cycle shows in one")
    await handover.stop_probes()
    await bench.write(CTRL, ABORT)
    final = await env.wait_final(RUN_LIMIT)
    bench.expect(final.state == STATE_ABORTED, f"{what}: ABORT ended {final}")

    # Row B probes, granted from their acceptance to their controller valid or answer. Window 1 is none
    # from the third cycle after a removal's commit to the second after the restore's, with a cycle of
    # tolerance at each end.
    passed = 0
    for checker in bench.mission.ports.values():
        for request in checker.completed:
            if bench.map.decode(request.addr).row != ROW_B:
                continue
            part = request.parts[0]
            if part is axi_checkers.REFUSED:
                for removed_at, restored_at in spans:
                    if request.cycle >= removed_at + 4 and request.done_cycle <= restored_at:
                        bench.expect(False, f"{what}: read of row B taken at {request.cycle} and refused at "
                                     f"{request.done_cycle}, window 1 removed from cycle {removed_at} to {restored_at}")
            elif part is not None:
                passed += 1
                inside = any(part.valid_cycle >= removed_at + 2 and request.cycle <= restored_at + 2
                             for removed_at, restored_at in spans)
                bench.expect(inside, f"{what}: read of row B taken at {request.cycle} forwarded at cycle "
                             f"{part.valid_cycle}, outside the removals {spans}")
    bench.expect(passed >= 2, f"{what}: only {passed} reads of row B forwarded during the removals")
    await bench.check_log(what)
    await bench.finish(what)


# =============================================================================
# Window use ended by a fenced pass boundary
# =============================================================================
USE_WINDOW  = (1, 0, 100, 115)
USE_WIDER   = (1, 0, 100, 131)
USE_SHRUNK  = (1, 0, 100, 103)
USE_ROWS    = (100, 107)
USE_PAUSE   = 4000
PAUSE_WAIT  = 200
OTHER_ROWS  = (200, 215)


async def commit_window_0(bench, window):
    """Window 0 changed and committed. Returns the commit's controller cycle and STATUS six cycles later."""
    await bench.window(0, *window)
    await bench.commit()
    commit_cycle = bench.env.ctrl.cycle
    await ClockCycles(bench.dut.clk, 6)
    return commit_cycle, await bench.status()


def expect_done(bench, final, what):
    bench.expect((final.state, final.error) == (STATE_DONE, 0), f"{what}: run ended {final}, expected done")


class BistResponses:
    """Count and cycle of the BIST responses taken from the controller."""

    def __init__(self, bench):
        self.count = 0
        self.last = None
        bench.env.ctrl.on_b.append(self._on_b)
        bench.env.ctrl.on_r.append(self._on_r)

    def _on_b(self, beat):
        if beat.axi_id >> 7 == 0 and not beat.txn.stray:
            self.count += 1
            self.last = beat.cycle

    def _on_r(self, beat):
        if beat.axi_id >> 7 == 0 and beat.last and not beat.txn.stray:
            self.count += 1
            self.last = beat.cycle


async def pause_commit_case(dut, seed, new_window, shrunk, before_ops=("w0,r0",), after_ops="r0"):
    """Elements before_ops in window 0, PAUSE, element after_ops over the same rows, and window 0 changed in the
    pause. The last element before the pause or the one after it writes, so the pause is a fenced boundary."""
    where = "after" if "w" in before_ops[-1] else "before"
    what = f"{'shrunk' if shrunk else 'widened'} window 0 committed in a pause {where} a write"
    bench = await bring_up(dut, seed, stall=0.1)
    env = bench.env
    windows = [USE_WINDOW, NO_WINDOW, NO_WINDOW, NO_WINDOW]
    after_index = len(before_ops) + 1
    program = [element(0, ops=ops) for ops in before_ops]
    program += [pause(USE_PAUSE), element(0, ops=after_ops), end()]
    cfg = await setup_online(bench, windows, *USE_ROWS, program)

    # The element after the pause is refused by the shrunk set, so the model runs up to the pause
    if shrunk:
        bench.bist.detach()
        bench.attach(cfg, program[:after_index] + [end()])
    # Columns 0 to 3 of each row
    steps = (USE_ROWS[1] - USE_ROWS[0] + 1) * 4
    first_count = steps * sum(len(ops.split(",")) for ops in before_ops)
    second_count = steps * len(after_ops.split(","))
    responses = BistResponses(bench)
    background(bench, bursts=40)
    await start(bench)
    await bench.until(lambda: responses.count >= first_count and bench.bist_open() == 0, 40_000,
                      "every response before the pause")
    last_response = responses.last
    await ClockCycles(dut.clk, PAUSE_WAIT)
    before = await bench.status()
    commit_cycle, after = await commit_window_0(bench, new_window)
    final = await env.wait_final(RUN_LIMIT)
    irq_status = await bench.read(IRQ_STATUS)
    log.info(f"{what}: last response of element 0 at cycle {last_response}, commit at {commit_cycle}, STATUS "
             f"0x{before:08x} before and 0x{after:08x} after it, {final}, ERROR_INDEX {final.error_index}, "
             f"{responses.count} BIST responses")
    bench.expect(state_of(before) == STATE_RUNNING and commit_cycle < last_response + USE_PAUSE,
                 f"{what}: STATUS 0x{before:08x} before the commit at cycle {commit_cycle}, the pause from cycle "
                 f"{last_response} should still run, so the case did not run")
    bench.expect(error_of(after) != ERROR_WINDOW_CHANGE,
                 f"{what}: STATUS 0x{after:08x} after the commit, ERROR 9 although no element is in window 0")
    if shrunk:
        expected = (STATE_PROG_ERROR, ERROR_WINDOW, after_index)
        bench.expect((final.state, final.error, final.error_index) == expected,
                     f"{what}: run ended {final} at ERROR_INDEX {final.error_index}, expected program error with "
                     f"ERROR 5 at index {after_index}")
        bench.expect(responses.count == first_count, f"{what}: {responses.count} BIST responses, expected the "
                     f"{first_count} before the pause alone")
    else:
        expect_done(bench, final, what)
        bench.expect(responses.count == first_count + second_count, f"{what}: {responses.count} BIST responses, "
                     f"expected {first_count + second_count}")
    bench.expect(not irq_status & IRQ_FATAL, f"{what}: IRQ FATAL, {final}")
    await bench.check_log(what)
    await bench.finish(what)


@cocotb.test()
async def pause_commit_widened(dut):
    await pause_commit_case(dut, 41, USE_WIDER, shrunk=False)


@cocotb.test()
async def pause_commit_shrunk(dut):
    await pause_commit_case(dut, 42, USE_SHRUNK, shrunk=True)


@cocotb.test()
async def pause_before_write_widened(dut):
    await pause_commit_case(dut, 44, USE_WIDER, shrunk=False, before_ops=("w0", "r0"), after_ops="w1")


@cocotb.test()
async def pause_before_write_shrunk(dut):
    await pause_commit_case(dut, 45, USE_SHRUNK, shrunk=True, before_ops=("w0", "r0"), after_ops="w1")


@cocotb.test()
async def element_fence_commit_widened(dut):
    """Window 0 widened once the fenced element in window 1 has started: the run goes on."""
    what = "widened window 0 committed after an element-to-element fence"
    bench = await bring_up(dut, 43, stall=0.1)
    env = bench.env
    windows = [USE_WINDOW, (1, 0, OTHER_ROWS[0], OTHER_ROWS[1]), NO_WINDOW, NO_WINDOW]
    other = Range(Phys(0, 0, 0, OTHER_ROWS[0], 0), Phys(0, 0, 0, OTHER_ROWS[1], 7))
    program = [element(0, ops="w0,r0"), element(1, ops="w0,r0"), end()]
    await setup_online(bench, windows, *USE_ROWS, program, second_range=other)
    background(bench, bursts=40)
    await start(bench)
    await bench.until(lambda: any(bench.map.decode(addr).row >= OTHER_ROWS[0]
                                  for _, _, _, addr in bench.bist_requests), 40_000, "a request of element 1")
    before = await bench.status()
    _, after = await commit_window_0(bench, USE_WIDER)
    final = await env.wait_final(RUN_LIMIT)
    log.info(f"{what}: STATUS 0x{before:08x} before and 0x{after:08x} after the commit, {final}")
    bench.expect(state_of(before) == STATE_RUNNING, f"{what}: STATUS 0x{before:08x} before the commit, element 1 "
                 f"should still run, so the case did not run")
    bench.expect(error_of(after) == 0, f"{what}: STATUS 0x{after:08x} after the commit")
    expect_done(bench, final, what)
    await bench.check_log(what)
    await bench.finish(what)


# =============================================================================
# Offline window commits during a run
# =============================================================================
async def offline_commit_case(dut, seed, label, window):
    """Offline run over window 0's rows, with window 0 changed during it: the run goes on to done."""
    what = f"offline run with window 0 {label}"
    bench = await bring_up(dut, seed, stall=0.1)
    env = bench.env
    windows = [USE_WINDOW, NO_WINDOW, NO_WINDOW, NO_WINDOW]
    await setup_online(bench, windows, 100, 115, looped_march(3), mode=MODE_OFFLINE)
    await start(bench)
    await bench.wait_state((STATE_RUNNING,))
    await bench.until(lambda: len(bench.bist_requests) >= 300, 40_000, "BIST requests of the run")
    _, status = await commit_window_0(bench, window)
    window_status = await bench.read(WINDOW_STATUS)
    final = await env.wait_final(RUN_LIMIT)
    irq_status = await bench.read(IRQ_STATUS)
    log.info(f"{what}: STATUS 0x{status:08x} and WINDOW_STATUS 0x{window_status:03x} after the commit, {final}")
    bench.expect(state_of(status) == STATE_RUNNING and error_of(status) == 0,
                 f"{what}: STATUS 0x{status:08x} after the commit, expected running")
    expect_done(bench, final, what)
    bench.expect(not irq_status & (IRQ_FATAL | IRQ_PROG_ERROR), f"{what}: IRQ_STATUS 0x{irq_status:02x}")
    await bench.check_log(what)
    await bench.finish(what)


@cocotb.test()
async def offline_commit_widened(dut):
    await offline_commit_case(dut, 44, "widened", USE_WIDER)


@cocotb.test()
async def offline_commit_shrunk(dut):
    await offline_commit_case(dut, 45, "shrunk", USE_SHRUNK)


@cocotb.test()
async def offline_commit_removed(dut):
    await offline_commit_case(dut, 46, "removed", NO_WINDOW)
