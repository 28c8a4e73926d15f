# =============================================================================
# test_top_online.py : ow_top online and diagnostic runs beside mission traffic
# =============================================================================

import logging
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBurstType

from axi_checkers import (DECERR, FIXED, FRAGMENT_BEATS, INCR, OKAY, REFUSED, WRAP, FirewallMonitor, MissionBench, ShareMonitor,
                          requests_touching, sample, split_downstream_id)
from ow_ref import (BG_SOLID, FAST_BG, FAST_COL, FAST_ROW, REG, AddressMap, Phys, Range, element, end, expected_burst,
                    loop, march_c_minus, walk)
from scoreboards import FirewallScoreboard, IdScoreboard
from top_env import TopEnv

log = logging.getLogger("cocotb.online")
log.setLevel(logging.INFO)

# -----------------------------------------------------------------------------
# Registers and codes
# -----------------------------------------------------------------------------
CTRL          = 0x004
MODE          = 0x008
STATUS        = 0x00C
IRQ_STATUS    = 0x010
IRQ_ENABLE    = 0x014
DIAG          = 0x018
RANGE0        = 0x040
MAP           = 0x080
PORT_WEIGHT   = 0x0A0
SHARE         = 0x0A4
VIOL_COUNT    = 0x0E4
VIOL_ADDR_LO  = 0x0E8
VIOL_ADDR_HI  = 0x0EC
WINDOW        = 0x100
WINDOW_COMMIT = 0x140
WINDOW_STATUS = 0x144

START = 1 << 0
ABORT = 1 << 1

MODE_ONLINE = 1
MODE_DIAG   = 2

IRQ_VIOLATION = 1 << 4
IRQ_MAP_ERROR = 1 << 5

STATE_RUNNING    = 2
STATE_ABORTING   = 3
STATE_DONE       = 4
STATE_ABORTED    = 5
STATE_PROG_ERROR = 6
STATE_FATAL      = 7
FINAL_STATES     = (STATE_DONE, STATE_ABORTED, STATE_PROG_ERROR, STATE_FATAL)
ERROR_WINDOW_CHANGE = 9

STATUS_PENDING = 1 << 9
STATUS_DRAIN   = 1 << 8

SHARE_EIGHTH = 32
SHARE_LOW    = 0.115
SHARE_HIGH   = 0.135
SHARE_WINDOW = 4096
SETTLE       = 4096
MEASURED     = 3
# Saturating ports need a controller that pushes back once its queue is full
CONTROLLER_QUEUE = 32

ROW_SHIFT  = 17
RANK_SHIFT = 34
# Mission pages set AXI bit 12, so their columns never meet the BIST range's columns 0 to 3
MISSION_PAGE = 0x1000


# -----------------------------------------------------------------------------
# Bring-up and register helpers
# -----------------------------------------------------------------------------
class Online:
    """Environment, mission bench, firewall scoreboard and share monitor of one test."""

    def __init__(self, dut, seed):
        seed = seed * 7919 + cocotb.RANDOM_SEED
        self.dut = dut
        self.rng = random.Random(seed)
        self.env = TopEnv(dut, seed=seed, idle_mission=False)
        self.bench = MissionBench(dut, seed=seed)
        self.firewall = FirewallScoreboard(AddressMap())
        self.firewall_monitor = FirewallMonitor(self.bench, self.firewall)
        self.share = ShareMonitor(self.bench.sampler)
        self.feeders = []
        self.ids = None
        self.firewall_monitor.apb.listeners.append(self._apb_error)

    def watch_ids(self):
        """Every BIST ID at the controller port answered once and never reused while outstanding."""
        self.ids = IdScoreboard()
        ctrl = self.env.ctrl
        for observers, hook in ((ctrl.on_ar, self.ids.on_ar), (ctrl.on_aw, self.ids.on_aw),
                                (ctrl.on_r, self.ids.on_r), (ctrl.on_b, self.ids.on_b)):
            observers.append(hook)

    def _apb_error(self, cycle, write, offset, data, error):
        if error:
            log.info(f"cycle {cycle}: PSLVERR on the {'write' if write else 'read'} of 0x{offset:03x}, "
                     f"data 0x{data or 0:08x}")

    async def reset(self):
        await self.env.reset()

    @property
    def cycle(self):
        return self.bench.sampler.cycle

    async def read(self, offset):
        return await self.env.read(offset)

    async def write(self, offset, value):
        await self.env.write(offset, value)

    async def window(self, slot, valid, rank=0, first=0, last=0):
        await self.write(WINDOW + 16 * slot, (valid & 1) | (rank << 4))
        await self.write(WINDOW + 16 * slot + 4, first)
        await self.write(WINDOW + 16 * slot + 8, last)

    async def commit(self):
        await self.write(WINDOW_COMMIT, 1)

    async def wait_active(self, limit=20000, drained=False):
        """Poll WINDOW_STATUS until no set is pending (and, if asked, no drain runs)."""
        for _ in range(limit // 4):
            value = await self.read(WINDOW_STATUS)
            if not value & STATUS_PENDING and not (drained and value & (STATUS_DRAIN | 0xF0)):
                return value
        raise AssertionError(f"window set still pending after {limit} cycles: WINDOW_STATUS 0x{value:03x}")

    async def bist_range(self, first_row, last_row, last_col=3, banks=True):
        """Range 0 over rank 0, the rows and columns 0 to last_col, and every bank group and bank if asked."""
        await self.write(RANGE0, first_row)
        await self.write(RANGE0 + 4, last_row)
        await self.write(RANGE0 + 8, last_col << 16)
        await self.write(RANGE0 + 12, (3 << 20) | (3 << 24) if banks else 0)

    async def program(self, words):
        await self.env.load_program(words)

    async def status(self):
        return await self.read(STATUS)

    async def wait_state(self, states, limit=40000):
        value = 0
        for _ in range(limit // 4):
            value = await self.status()
            if value & 0xF in states:
                return value
        raise AssertionError(f"STATUS.STATE never reached {states}, last 0x{value:08x}")

    async def start(self):
        await self.write(CTRL, START)
        return await self.wait_state((STATE_RUNNING,) + FINAL_STATES)

    async def stop(self):
        status = await self.status()
        if status & 0x10:
            await self.write(CTRL, ABORT)
        return await self.wait_state(FINAL_STATES)

    def stop_feeders(self):
        for feeder in self.feeders:
            feeder.running = False

    async def finish(self, what):
        """Every feeder and worker drained, then every checker of the bench and the firewall."""
        self.stop_feeders()
        for feeder in self.feeders:
            await feeder.drain()
        bench = self.bench
        await bench.join()
        await self.env.wait_idle_controller(20000)
        await ClockCycles(self.dut.clk, 16)
        bench.check_complete()
        if not bench.check_controller_memory(self.env.memory):
            first = next(text for text in bench.sampler.errors if "controller memory byte" in text)
            byte_addr = int(first.split("byte ")[1].split()[0], 16)
            for line in requests_touching(bench, byte_addr):
                log.info(f"byte 0x{byte_addr:x}: {line}")
        errors = self.firewall.finish()
        if self.ids is not None:
            errors += self.ids.errors
            if self.ids.outstanding():
                errors.append(f"{self.ids.outstanding()} IDs at the controller never answered")
        for text in errors[:8]:
            bench.sampler.error(text)
        log.info(f"{what}: fragments forwarded {bench.forward.fragments_forwarded}, refused "
                 f"{bench.forward.fragments_refused}, BIST reads {bench.forward.bist_reads} and writes "
                 f"{bench.forward.bist_writes}, firewall checks {self.firewall.checks}, longest waits "
                 f"{bench.wait.report()}")
        assert not self.env.ctrl.protocol_errors, f"{what}: controller model saw {self.env.ctrl.protocol_errors[0]}"
        bench.assert_clean(what)


async def bring_up(dut, seed):
    online = Online(dut, seed)
    await online.reset()
    return online


def stall_controller(env, channels, level=0.2):
    for channel in channels:
        if channel in ("aw", "w", "ar"):
            env.ctrl.ready_prob[channel] = 1.0 - level
        else:
            env.ctrl.valid_prob[channel] = 1.0 - level


# -----------------------------------------------------------------------------
# Saturating mission traffic
# -----------------------------------------------------------------------------
class Feeder:
    """Keeps a port saturated with INCR bursts of chosen lengths outside the windows.

    Every burst takes fresh addresses, so reads and writes never meet and the
    reference memory stays exact. Lengths over 64 beats use 16-byte beats so
    that a burst stays within its 4 KB page. The lengths are a tuple to choose
    from or a function of the feeder's random generator.
    """

    def __init__(self, online, prefix, kinds=("read", "write"), lengths=(1,), depth=40, beats=640, ids=range(16)):
        self.online = online
        self.prefix = prefix
        self.master = online.bench.masters[prefix]
        self.kinds = kinds
        self.lengths = lengths
        self.depth = depth
        self.beats = beats
        self.open_beats = {}
        self.ids = list(ids)
        self.rng = random.Random(online.rng.getrandbits(32))
        self.base = online.bench.PORT_BASE[prefix] + (0xA0 << 24) + (len(online.feeders) << 26)
        self.cursor = 0
        self.events = []
        self.issued = 0
        self.running = True
        online.feeders.append(self)
        self.task = cocotb.start_soon(self._run())

    def _issue(self):
        beats = self.lengths(self.rng) if callable(self.lengths) else self.rng.choice(self.lengths)
        size = 6 if beats <= 64 else 4
        span = beats << size
        self.cursor = (self.cursor + span - 1) // span * span
        addr = self.base + self.cursor
        self.cursor += span
        kind = self.rng.choice(self.kinds)
        axi_id = self.rng.choice(self.ids)
        self.online.bench.counts[f"{self.prefix}.{kind}"] += 1
        if kind == "write":
            event = self.master.init_write(addr, self.rng.randbytes(span), awid=axi_id, size=size)
        else:
            event = self.master.init_read(addr, span, arid=axi_id, size=size)
        self.events.append(event)
        self.open_beats[id(event)] = beats
        self.issued += 1

    async def _run(self):
        clock = self.online.dut.clk
        while self.running:
            for event in self.events:
                if event.is_set():
                    self.open_beats.pop(id(event), None)
            self.events = [event for event in self.events if not event.is_set()]
            while len(self.events) < self.depth and sum(self.open_beats.values()) < self.beats:
                self._issue()
            await RisingEdge(clock)

    async def drain(self, timeout_cycles=400000):
        for _ in range(timeout_cycles // 64):
            if all(event.is_set() for event in self.events):
                return
            await ClockCycles(self.online.dut.clk, 64)
        raise TimeoutError(f"{self.prefix} feeder bursts still open after {timeout_cycles} cycles")


# -----------------------------------------------------------------------------
# BIST set-up
# -----------------------------------------------------------------------------
BIST_ROWS       = 256
BIST_RANGE_ROWS = 16


async def bist_window(online, rows=BIST_ROWS, program=None, share=SHARE_EIGHTH, fast=FAST_BG,
                      range_rows=BIST_RANGE_ROWS):
    """Window 0 over rank 0 rows 0 to rows - 1, range 0 over range_rows rows of every bank, program and SHARE.

    The default program is March C- looping, walked bank group fastest so that 16 row keys are in flight and
    the BIST always has a request ready.
    """
    await online.window(0, 1, 0, 0, rows - 1)
    await online.commit()
    await online.wait_active()
    await online.bist_range(0, range_rows - 1)
    if program is None:
        program = [loop(6, 1000)] + march_c_minus(fast=fast) + [end()]
    await online.program(program)
    await online.write(SHARE, share)


# -----------------------------------------------------------------------------
# Sharing target
# -----------------------------------------------------------------------------
def run_problems(status, stopped):
    """The BIST still running when the measurement ends, and stopped by ABORT."""
    problems = []
    if status & 0xF != STATE_RUNNING:
        problems.append(f"BIST left the run during the measurement, STATUS 0x{status:08x}")
    if stopped & 0xF != STATE_ABORTED:
        problems.append(f"ABORT gave STATUS 0x{stopped:08x}")
    return problems


async def share_case(dut, name, kinds, lengths, stalls=(), seed=1, fast=FAST_BG, target=True,
                     queue=CONTROLLER_QUEUE, latency=((8, 40), (4, 30)), ids=None, program=None,
                     stall_level=0.2, weights=None, rows=BIST_ROWS, range_rows=BIST_RANGE_ROWS, depth=40,
                     beats=640, settle=SETTLE, cycles=SETTLE + MEASURED * SHARE_WINDOW):
    """Both ports saturating beside an online run of the given cycles, judged over every 4,096-cycle window
    that starts settle cycles or more after START."""
    online = await bring_up(dut, seed)
    env = online.env
    env.ctrl.read_latency, env.ctrl.write_latency = latency
    env.ctrl.interleave = True
    env.ctrl.read_queue_limit = queue
    env.ctrl.write_queue_limit = queue
    stall_controller(env, stalls, stall_level)
    if queue is None:
        online.watch_ids()
    await bist_window(online, rows=rows, fast=fast, program=program, range_rows=range_rows)
    if weights is not None:
        await online.write(PORT_WEIGHT, weights[0] | (weights[1] << 8))
    await online.write(IRQ_STATUS, 0xFF)

    # Both ports saturated before the BIST starts, reads and writes fed apart so neither runs dry
    for number, prefix in enumerate(("tm_axi", "cpu_axi")):
        for index, kind in enumerate(kinds):
            feeder_ids = range(16) if ids is None else ids[(2 * number + index) % len(ids)]
            Feeder(online, prefix, kinds=(kind,), lengths=lengths, ids=feeder_ids, depth=depth, beats=beats)
    await ClockCycles(dut.clk, 200)
    status = await online.start()
    assert status & 0xF == STATE_RUNNING, f"{name}: START in online mode gave STATUS 0x{status:08x}"
    begin = online.cycle
    online.share.begin(begin)
    deepest = 0
    for _ in range((cycles + 64) // 64):
        await ClockCycles(dut.clk, 64)
        deepest = max([deepest] + [len(queue) for axi_id, queue in env.ctrl._read_by_id.items() if axi_id >> 7]
                      + [len(queue) for axi_id, queue in env.ctrl._write_by_id.items() if axi_id >> 7])
    last = online.cycle
    online.stop_feeders()
    status = await online.status()
    stopped = await online.stop()

    figures = online.share.windows(begin + settle, last, SHARE_WINDOW)
    tiles = [online.share.windows(first, first + SHARE_WINDOW, SHARE_WINDOW)
             for first in range(begin, last - SHARE_WINDOW + 1, SHARE_WINDOW)]
    log.info(f"share {name}: BIST share of consecutive windows from START "
             f"{[round(100 * tile['lowest'][0], 2) for tile in tiles]}%")
    low, low_at = figures["lowest"]
    high, high_at = figures["highest"]
    waits = online.bench.wait.worst()
    log.info(f"share {name}: worst windows {100 * low:.2f}% at cycle {low_at} and {100 * high:.2f}% at cycle "
             f"{high_at}, overall {figures['bist']} of {figures['beats']} data beats in {figures['cycles']} cycles, "
             f"longest port wait {waits[0]}, head wait {waits[1]}, most open fragments of one mission ID {deepest}, "
             f"STATUS 0x{status:08x} before ABORT")
    log.info(f"share {name}: BIST R beats {figures['read_bist']} of {figures['read_beats']}, BIST W beats "
             f"{figures['write_bist']} of {figures['write_beats']}, from {settle} cycles after START")
    problems = run_problems(status, stopped)
    if target and not (SHARE_LOW <= low and high <= SHARE_HIGH):
        problems.append(f"BIST share {100 * low:.2f}% to {100 * high:.2f}% of the data beats, target 11.5% to 13.5%")

    # The share is reported even when a checker of the drain fails
    try:
        await online.finish(f"share {name}")
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, f"{name}: " + "; ".join(problems)


@cocotb.test()
async def share_reads_1(dut):
    await share_case(dut, "reads, 1 beat", ("read",), (1,))


@cocotb.test()
async def share_reads_4(dut):
    await share_case(dut, "reads, 4 beats", ("read",), (4,))


@cocotb.test()
async def share_reads_16(dut):
    await share_case(dut, "reads, 16 beats", ("read",), (16,))


@cocotb.test()
async def share_reads_256(dut):
    await share_case(dut, "reads, 256 beats", ("read",), (256,))


@cocotb.test()
async def share_writes_1(dut):
    await share_case(dut, "writes, 1 beat", ("write",), (1,))


@cocotb.test()
async def share_writes_4(dut):
    await share_case(dut, "writes, 4 beats", ("write",), (4,))


@cocotb.test()
async def share_writes_16(dut):
    await share_case(dut, "writes, 16 beats", ("write",), (16,))


@cocotb.test()
async def share_writes_256(dut):
    await share_case(dut, "writes, 256 beats", ("write",), (256,))


@cocotb.test()
async def share_mixed(dut):
    await share_case(dut, "mixed", ("read", "write"), (1, 4, 16, 256))


@cocotb.test()
async def share_stalls(dut):
    await share_case(dut, "mixed, every channel stalled", ("read", "write"), (1, 4, 16, 256),
                     stalls=("aw", "w", "ar", "r", "b"))


@cocotb.test()
async def share_column_walk(dut):
    """March C- walked column fastest, whose same-row order can leave it short of requests. Figure only."""
    await share_case(dut, "mixed, March C- column fastest", ("read", "write"), (1, 4, 16, 256), fast=FAST_COL,
                     target=False)


@cocotb.test()
async def share_ar_r_stalls(dut):
    await share_case(dut, "reads, AR and R stalled", ("read",), (1, 4, 16), stalls=("ar", "r"))


# A controller with no queue limit and a slow return lets each mission ID reach its limit of 63 open
# fragments. One ID a feeder and long bursts put the heads there while R and W still have idle cycles.
# The BIST element has a single op so that its trackers, and not the same-row order, bound it.
SLOW_RETURN  = ((550, 650), (550, 650))
SLOW_IDS     = ((3,), (7,), (9,), (12,))
SLOW_LENGTHS = (16, 256)


def single_op_program(ops):
    """One element of a single op over range 0 looped, which always has a request ready at a slow return."""
    return [loop(1, 60000), element(0, fast=FAST_BG, ops=ops), end()]


@cocotb.test()
async def share_slow_return_reads(dut):
    await share_case(dut, "no queue limit, slow return, BIST reads", ("read", "write"), SLOW_LENGTHS,
                     queue=None, latency=SLOW_RETURN, ids=SLOW_IDS, program=single_op_program("r0"))


@cocotb.test()
async def share_slow_return_writes(dut):
    """Mission reads only, because 64 BIST writes open at this latency could not keep up with a busy W channel."""
    await share_case(dut, "no queue limit, slow return, BIST writes", ("read",), SLOW_LENGTHS,
                     queue=None, latency=SLOW_RETURN, ids=SLOW_IDS, program=single_op_program("w0"))


# -----------------------------------------------------------------------------
# Share with one slow controller channel
# -----------------------------------------------------------------------------
SLOW_CHANNEL_LEVEL   = 0.7
SLOW_CHANNEL_CYCLES  = 22000
SLOW_CHANNEL_ROWS    = 64
SLOW_CHANNEL_RANGE   = 32
SLOW_CHANNEL_DEPTH   = 16
SLOW_CHANNEL_LATENCY = ((20, 60), (10, 30))


def mission_mix(rng):
    """One beat 25%, two beats 25%, 3 to 16 beats 45% and 17 to 256 beats 5% of the bursts."""
    pick = rng.random()
    if pick < 0.25:
        return 1
    if pick < 0.5:
        return 2
    if pick < 0.95:
        return rng.randint(3, 16)
    return rng.randint(17, 256)


def march_loop():
    """March C- looped 60,000 times, walked bank group fastest, starting with its write-only element."""
    return [loop(6, 60000)] + march_c_minus(fast=FAST_BG) + [end()]


async def slow_channel_case(dut, name, channel, weights, program):
    """One controller channel moving in 30% of cycles, both ports reading and writing, every window from START.

    The controller takes 32 reads and 32 writes at most, returns R after 20 to 60 cycles and B after 10 to
    30, and keeps every other channel ready. Each feeder keeps 16 bursts open, which the beat limit never cuts.
    """
    await share_case(dut, name, ("read", "write"), mission_mix, stalls=(channel,), stall_level=SLOW_CHANNEL_LEVEL,
                     latency=SLOW_CHANNEL_LATENCY, program=program, weights=weights, rows=SLOW_CHANNEL_ROWS,
                     range_rows=SLOW_CHANNEL_RANGE, depth=SLOW_CHANNEL_DEPTH, beats=SLOW_CHANNEL_DEPTH * 256,
                     settle=0, cycles=SLOW_CHANNEL_CYCLES)


@cocotb.test()
async def share_slow_w(dut):
    await slow_channel_case(dut, "WREADY in 30% of cycles, weights (4,4)", "w", (4, 4), march_loop())


@cocotb.test()
async def share_slow_w_weights(dut):
    await slow_channel_case(dut, "WREADY in 30% of cycles, weights (1,3)", "w", (1, 3), march_loop())


@cocotb.test()
async def share_slow_w_uneven(dut):
    """The most uneven weights, whose light port waits through four grants of the other."""
    await slow_channel_case(dut, "WREADY in 30% of cycles, weights (1,4)", "w", (1, 4), march_loop())


@cocotb.test()
async def share_slow_r_uneven(dut):
    """The most uneven weights the other way round, with the read side slow."""
    await slow_channel_case(dut, "RVALID in 30% of cycles, BIST reads, weights (4,1)", "r", (4, 1),
                            single_op_program("r0"))


@cocotb.test()
async def share_slow_r(dut):
    await slow_channel_case(dut, "RVALID in 30% of cycles, BIST reads, weights (4,4)", "r", (4, 4),
                            single_op_program("r0"))


@cocotb.test()
async def share_slow_ar(dut):
    await slow_channel_case(dut, "ARREADY in 30% of cycles, BIST reads, weights (4,4)", "ar", (4, 4),
                            single_op_program("r0"))


# Uneven weights beside each slow channel. The light port waits through up to four grants of the other
# for each of its own, which leaves the BIST the fewest grants while that port's heads wait.
SLOW_CHANNEL_NAMES = {"r": "RVALID", "ar": "ARREADY", "aw": "AWREADY", "b": "BVALID"}


async def slow_uneven_case(dut, channel, weights):
    program = single_op_program("r0" if channel in ("r", "ar") else "w0")
    kind = "reads" if channel in ("r", "ar") else "writes"
    await slow_channel_case(dut, f"{SLOW_CHANNEL_NAMES[channel]} in 30% of cycles, BIST {kind}, weights "
                            f"({weights[0]},{weights[1]})", channel, weights, program)


@cocotb.test()
async def share_slow_r_weights_2_1(dut):
    await slow_uneven_case(dut, "r", (2, 1))


@cocotb.test()
async def share_slow_r_weights_1_2(dut):
    await slow_uneven_case(dut, "r", (1, 2))


@cocotb.test()
async def share_slow_r_weights_3_1(dut):
    await slow_uneven_case(dut, "r", (3, 1))


@cocotb.test()
async def share_slow_r_weights_1_4(dut):
    await slow_uneven_case(dut, "r", (1, 4))


@cocotb.test()
async def share_slow_r_weights_4_2(dut):
    await slow_uneven_case(dut, "r", (4, 2))


@cocotb.test()
async def share_slow_ar_weights_4_1(dut):
    await slow_uneven_case(dut, "ar", (4, 1))


@cocotb.test()
async def share_slow_ar_weights_1_4(dut):
    await slow_uneven_case(dut, "ar", (1, 4))


@cocotb.test()
async def share_slow_ar_weights_3_1(dut):
    await slow_uneven_case(dut, "ar", (3, 1))


@cocotb.test()
async def share_slow_aw_weights_4_1(dut):
    await slow_uneven_case(dut, "aw", (4, 1))


@cocotb.test()
async def share_slow_aw_weights_1_4(dut):
    await slow_uneven_case(dut, "aw", (1, 4))


@cocotb.test()
async def share_slow_b_weights_4_1(dut):
    await slow_uneven_case(dut, "b", (4, 1))


@cocotb.test()
async def share_slow_b_weights_1_4(dut):
    await slow_uneven_case(dut, "b", (1, 4))


# -----------------------------------------------------------------------------
# Diagnostic loop at full rate
# -----------------------------------------------------------------------------
RATE_TARGET = 0.9
RATE_RAMP   = 256
RATE_SPAN   = 4096
RATE_BG     = 0x5A_C3A5_0FF0_3C96_E187


async def diagnostic_rate_run(online, diag, kind, cycles, minimum=0):
    """One diagnostic loop of the element at DIAG, with the accepted requests of one channel counted.

    The loop runs past the window of measurement until at least minimum requests are accepted, or for
    as long again as the window.
    """
    dut = online.dut
    env = online.env
    await online.write(DIAG, diag)
    await online.write(IRQ_STATUS, 0xFF)
    await online.write(CTRL, START)
    await online.wait_state((STATE_RUNNING,))

    # Window of measurement: RATE_SPAN cycles from RATE_RAMP cycles after the first accepted request
    for _ in range(4000):
        if cycles:
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError(f"diagnostic {kind} loop: no request reached the controller")
    first = cycles[0] + RATE_RAMP
    last = first + RATE_SPAN
    while env.ctrl.cycle < last + 16 or (len(cycles) < minimum and env.ctrl.cycle < last + RATE_SPAN):
        await ClockCycles(dut.clk, 64)
        status = await online.status()
        assert status & 0xF == STATE_RUNNING, f"diagnostic {kind} loop left running: STATUS 0x{status:08x}"
    await online.write(CTRL, ABORT)
    stopped = await online.wait_state(FINAL_STATES)
    accepted = sum(1 for cycle in cycles if first <= cycle < last)
    return accepted / RATE_SPAN, stopped


@cocotb.test()
async def diagnostic_full_rate(dut):
    """SHARE 255, no mission traffic, streaming controller: a write-only and a read-only diagnostic loop."""
    online = await bring_up(dut, 9)
    online.watch_ids()
    env = online.env
    env.ctrl.streaming(True)
    env.ctrl.read_sample = "return"
    env.ctrl.write_commit = "complete"

    # Window 0 over rows 0 to 63, range 0 over rows 0 and 1 of every bank and column: 4,096 steps a repeat
    await online.window(0, 1, 0, 0, 63)
    await online.commit()
    await online.wait_active(drained=True)
    await online.bist_range(0, 1, last_col=127)
    for index, offset in enumerate(("BG_WORD0", "BG_WORD1", "BG_WORD2")):
        await online.write(REG[offset], (RATE_BG >> (32 * index)) & 0xFFFFFFFF)
    await online.program([element(0, fast=FAST_COL, ops="w0"), element(0, fast=FAST_COL, ops="r0"), end()])
    await online.write(SHARE, 255)
    await online.write(MODE, MODE_DIAG)

    reads, writes, returned = [], [], []
    env.ctrl.on_ar.append(lambda beat: reads.append(beat.cycle) if beat.axi_id >> 7 == 0 else None)
    env.ctrl.on_aw.append(lambda beat: writes.append(beat.cycle) if beat.axi_id >> 7 == 0 else None)
    env.ctrl.on_r.append(lambda beat: returned.append(beat.cycle) if beat.axi_id >> 7 == 0 and beat.last else None)

    problems = []
    steps = walk(Range(Phys(0, 0, 0, 0, 0), Phys(0, 3, 3, 1, 127)), FAST_COL, False)
    write_rate, write_stop = await diagnostic_rate_run(online, 0, "write", writes, minimum=len(steps))
    await env.wait_idle_controller(4000)

    # Every address of the range holds the element's data once a whole repeat was written
    wrong = [phys for phys in steps
             if env.memory.peek_burst(AddressMap().encode(phys)) != expected_burst(0, RATE_BG, phys, BG_SOLID, False)]
    if len(writes) < len(steps):
        problems.append(f"only {len(writes)} writes, fewer than the {len(steps)} steps of one repeat")
    elif wrong:
        problems.append(f"{len(wrong)} addresses of the range without the written data, first {wrong[0]}")

    read_rate, read_stop = await diagnostic_rate_run(online, 1, "read", reads)
    await env.wait_idle_controller(4000)
    await ClockCycles(dut.clk, 32)
    counts = {name: await online.read(REG[name]) for name in ("READ_COUNT", "FAIL_COUNT", "LOG_COUNT",
                                                              "READ_ERR_COUNT", "WRITE_ERR_COUNT")}
    for name, rate, stopped in (("write-only", write_rate, write_stop), ("read-only", read_rate, read_stop)):
        log.info(f"diagnostic {name} loop at SHARE 255: {rate:.3f} accepted bursts a cycle over cycles "
                 f"{RATE_RAMP} to {RATE_RAMP + RATE_SPAN} after the first request, STATUS 0x{stopped:08x} after ABORT")
        print(f"diagnostic {name} loop rate {rate:.3f}")
        if rate < RATE_TARGET:
            problems.append(f"diagnostic {name} loop: {rate:.3f} accepted bursts a cycle, target {RATE_TARGET}")
        if stopped & 0xF != STATE_ABORTED:
            problems.append(f"diagnostic {name} loop: ABORT gave STATUS 0x{stopped:08x}")
    log.info(f"diagnostic loops: {len(writes)} writes, {len(reads)} reads, {len(returned)} reads returned, {counts}")
    if counts["READ_COUNT"] != len(returned):
        problems.append(f"READ_COUNT {counts['READ_COUNT']}, {len(returned)} BIST reads returned")
    if counts["FAIL_COUNT"] or counts["LOG_COUNT"] or counts["READ_ERR_COUNT"] or counts["WRITE_ERR_COUNT"]:
        problems.append(f"fails or errors on a good memory: {counts}")
    for text in problems:
        online.bench.sampler.error(text)
    await online.finish("diagnostic full rate")


# -----------------------------------------------------------------------------
# Wait bound beside online and diagnostic runs
# -----------------------------------------------------------------------------
WEIGHTS = ((1, 1), (4, 4), (1, 4), (4, 1))


class WaitLog(dict):
    """Longest waits of each case, logged as each is measured."""

    def __setitem__(self, case, waits):
        super().__setitem__(case, waits)
        log.info(f"wait bound {case}: longest port wait {waits[0]}, head wait {waits[1]}")


async def flood_cases(online, label, longest):
    bench = online.bench
    env = online.env
    for tm_weight, cpu_weight in WEIGHTS:
        await online.write(PORT_WEIGHT, tm_weight | (cpu_weight << 8))
        events = bench.flood("tm_axi", 100) + bench.flood("cpu_axi", 100)
        await bench.wait_events(events)
        longest[f"{label} ({tm_weight},{cpu_weight})"] = bench.wait.worst()
        bench.wait.clear_longest()

    # Bursts cut into fragments
    await online.write(PORT_WEIGHT, 0x404)
    feeders = [Feeder(online, prefix, lengths=(1, 4, 16, 64), depth=24) for prefix in ("tm_axi", "cpu_axi")]
    await ClockCycles(online.dut.clk, 4000)
    for feeder in feeders:
        feeder.running = False
    for feeder in feeders:
        await feeder.drain()
    longest[f"{label} (4,4) long bursts"] = bench.wait.worst()
    bench.wait.clear_longest()

    # Controller stalls on AR and AW, which the count leaves out
    env.ctrl.ready_prob = {"aw": 0.6, "w": 1.0, "ar": 0.6}
    events = bench.flood("tm_axi", 100) + bench.flood("cpu_axi", 100)
    await bench.wait_events(events)
    longest[f"{label} (4,4) AR and AW stalled"] = bench.wait.worst()
    bench.wait.clear_longest()
    env.ctrl.ready_prob = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    await online.write(PORT_WEIGHT, 0x101)


async def wait_case(dut, mode, share=SHARE_EIGHTH):
    online = await bring_up(dut, 3)
    env = online.env
    env.ctrl.read_latency = (4, 24)
    env.ctrl.write_latency = (2, 12)
    if mode == MODE_DIAG:
        program = [element(0, fast=FAST_BG, ops="r0,w0"), end()]
        await bist_window(online, program=program, share=share)
        await online.write(MODE, MODE_DIAG)
        await online.write(DIAG, 0)
        label = "diagnostic"
    else:
        await bist_window(online, share=share)
        label = "online"
    label += f", share {share}"
    status = await online.start()
    assert status & 0xF == STATE_RUNNING, f"{label}: START gave STATUS 0x{status:08x}"
    before = online.bench.forward.bist_reads + online.bench.forward.bist_writes
    longest = WaitLog()
    await flood_cases(online, label, longest)
    status = await online.status()
    bist = online.bench.forward.bist_reads + online.bench.forward.bist_writes - before
    stopped = await online.stop()
    worst = max(max(port, head) for port, head in longest.values())
    log.info(f"wait bound beside the {label} run: worst counted wait {worst} cycles, BIST requests {bist}")
    await online.finish(f"wait bound, {label}")
    assert status & 0xF == STATE_RUNNING, f"{label}: BIST left the run during the floods, STATUS 0x{status:08x}"
    assert stopped & 0xF == STATE_ABORTED, f"{label}: ABORT gave STATUS 0x{stopped:08x}"
    assert bist > 0, f"{label}: no BIST request during the floods"


@cocotb.test()
async def wait_bound_online(dut):
    await wait_case(dut, MODE_ONLINE)


@cocotb.test()
async def wait_bound_diagnostic(dut):
    await wait_case(dut, MODE_DIAG)


@cocotb.test()
async def wait_bound_share_top(dut):
    await wait_case(dut, MODE_ONLINE, share=255)


# -----------------------------------------------------------------------------
# Firewall, random windows and commits
# -----------------------------------------------------------------------------
FIREWALL_ROWS = 96


class WindowWorker:
    """One burst at a time in its own page of random rows of ranks 0 and 1."""

    def __init__(self, online, prefix, index, ids):
        self.online = online
        self.master = online.bench.masters[prefix]
        self.prefix = prefix
        self.index = index
        self.ids = ids
        self.rng = random.Random(online.rng.getrandbits(32))
        self.running = True
        self.bursts = 0

    def page(self, rank, row):
        return (rank << RANK_SHIFT) | (row << ROW_SHIFT) | (self.index << 13) | MISSION_PAGE

    async def run(self):
        bench = self.online.bench
        while self.running:
            rng = self.rng
            rank = rng.choice((0, 0, 1))
            row = rng.randrange(FIREWALL_ROWS)
            base = self.page(rank, row)
            burst = rng.choice((INCR, INCR, INCR, INCR, FIXED, WRAP))
            if burst == INCR:
                size = rng.choice((6, 6, 5, 4))
                beats = rng.choice((1, 2, 4, 5, 8, 16, rng.randint(1, 32)))
                beats = min(beats, 4096 >> size)
                offset = rng.randint(0, (4096 >> size) - beats) << size
            elif burst == FIXED:
                # The master splits a burst at the page end, which would put same-address writes in flight together
                size, beats = 6, rng.randint(1, 8)
                offset = 64 * rng.randint(0, (4096 - 64 * beats) // 64)
            else:
                size, beats = 6, rng.choice((2, 4, 8, 16))
                container = 64 * beats
                offset = container * rng.randint(0, 4096 // container // 2 - 1) + 64 * rng.randint(0, beats - 1)
            span = beats << size
            kind = rng.choice(("read", "write"))
            axi_id = rng.choice(self.ids)
            bench.counts[f"{self.prefix}.{kind}"] += 1
            if kind == "write":
                await self.master.write(base + offset, rng.randbytes(span), awid=axi_id, size=size,
                                        burst=AxiBurstType(burst))
            else:
                await self.master.read(base + offset, span, arid=axi_id, size=size, burst=AxiBurstType(burst))
            self.bursts += 1


def random_window(rng):
    first = rng.randrange(FIREWALL_ROWS)
    return (1, rng.choice((0, 1)), first, min(FIREWALL_ROWS - 1, first + rng.randint(0, 24)))


async def watch_commit(online, seen, polls):
    """Poll WINDOW_STATUS until no set is pending, counting what the polls saw."""
    value = 0
    for _ in range(polls):
        value = await online.read(WINDOW_STATUS)
        seen["pending"] += bool(value & STATUS_PENDING)
        seen["drain"] += bool(value & STATUS_DRAIN)
        seen["held"] += bool(value & 0xF0)
        if not value & STATUS_PENDING:
            # A second read a few cycles on, which the firewall scoreboard judges as well
            await ClockCycles(online.dut.clk, 4)
            return await online.read(WINDOW_STATUS)
    return value


async def settle_commit(online, seen, phase):
    """Wait for the last commit to be active, stopping the BIST when a hold keeps it pending."""
    value = await watch_commit(online, seen, 500)
    if value & STATUS_PENDING:
        assert value & (STATUS_DRAIN | 0xF0), f"phase {phase}: set pending with no drain or hold, 0x{value:03x}"
        status = await online.status()
        if status & 0x10:
            await online.write(CTRL, ABORT)
            seen["aborted for a hold"] += 1
        value = await watch_commit(online, seen, 4000)
        assert not value & STATUS_PENDING, (
            f"phase {phase}: window set pending after the BIST stopped, WINDOW_STATUS 0x{value:03x}")
    return value


@cocotb.test()
async def firewall_random(dut):
    online = await bring_up(dut, 5)
    env = online.env
    rng = online.rng
    env.ctrl.randomize(0.2)
    env.ctrl.read_latency = (4, 50)
    env.ctrl.write_latency = (2, 40)
    env.ctrl.interleave = True
    online.bench.backpressure(0.1)

    # BIST window 0 over rows 0 to 15, three random windows
    shadow = [(1, 0, 0, 15)] + [random_window(rng) for _ in range(3)]
    for slot, window in enumerate(shadow):
        await online.window(slot, *window)
    await online.commit()
    await online.wait_active()
    await online.bist_range(0, 15)
    await online.program([loop(6, 40)] + march_c_minus(fast=FAST_ROW) + [end()])
    await online.write(SHARE, 64)
    await online.write(IRQ_STATUS, 0xFF)
    await online.write(IRQ_ENABLE, IRQ_VIOLATION)

    workers = []
    for prefix in ("tm_axi", "cpu_axi"):
        for number in range(3):
            worker = WindowWorker(online, prefix, len(workers), ids=(1, 2, 5, 9))
            worker.task = cocotb.start_soon(worker.run())
            workers.append(worker)

    runs = {"started": 0, "window change": 0, "done": 0, "aborted": 0}
    seen = {"pending": 0, "drain": 0, "held": 0, "double commits": 0, "commits during a drain": 0,
            "bist window changed": 0, "aborted for a hold": 0}
    await online.write(CTRL, START)
    runs["started"] += 1
    for phase in range(14):
        await ClockCycles(dut.clk, rng.randint(200, 1200))

        # New shadow set, sometimes changing the BIST window's last row
        for slot in rng.sample(range(1, 4), rng.randint(1, 3)):
            shadow[slot] = random_window(rng) if rng.random() < 0.8 else (0, 0, 0, 0)
        if rng.random() < 0.3:
            shadow[0] = (1, 0, 0, 23 if shadow[0][3] == 15 else 15)
            seen["bist window changed"] += 1
        for slot, window in enumerate(shadow):
            await online.window(slot, *window)
        await online.commit()

        # A second commit while the first set is pending
        if rng.random() < 0.4:
            slot = rng.randrange(1, 4)
            shadow[slot] = random_window(rng)
            await online.window(slot, *shadow[slot])
            await online.commit()
            seen["double commits"] += 1
        value = await settle_commit(online, seen, phase)

        # A further commit while the new set drains
        if value & STATUS_DRAIN or (await online.read(WINDOW_STATUS)) & STATUS_DRAIN:
            slot = rng.randrange(1, 4)
            shadow[slot] = random_window(rng)
            await online.window(slot, *shadow[slot])
            await online.commit()
            seen["commits during a drain"] += 1
            await settle_commit(online, seen, phase)

        # Restart a run that a window change or its end stopped
        status = await online.status()
        if status & 0xF in FINAL_STATES:
            error = (status >> 8) & 0xF
            if status & 0xF == STATE_PROG_ERROR and error == ERROR_WINDOW_CHANGE:
                runs["window change"] += 1
            elif status & 0xF == STATE_DONE:
                runs["done"] += 1
            elif status & 0xF == STATE_ABORTED:
                runs["aborted"] += 1
            else:
                raise AssertionError(f"phase {phase}: run ended with STATUS 0x{status:08x}")
            await online.write(CTRL, START)
            runs["started"] += 1

    for worker in workers:
        worker.running = False
    stopped = await online.stop()
    for worker in workers:
        await worker.task
    await ClockCycles(dut.clk, 200)

    count = await online.read(VIOL_COUNT)
    address = await online.read(VIOL_ADDR_LO) | (await online.read(VIOL_ADDR_HI) << 32)
    irq_status = await online.read(IRQ_STATUS)
    await online.finish("firewall random")
    violations = online.firewall.violations()
    first_done = min((item[5] for item in violations), default=None)
    candidates = {item[1] for item in violations if item[4] <= first_done} if violations else set()
    log.info(f"firewall random: runs {runs}, WINDOW_STATUS seen {seen}, bursts {dict(online.bench.counts)}, "
             f"refused fragments {len(violations)}, forwarded fragments on rows that a window held at some time "
             f"{online.firewall.window_rows_forwarded}, VIOL_COUNT {count}, VIOL_ADDR 0x{address:x}, final STATUS "
             f"0x{stopped:08x}")
    assert violations, "no mission fragment was refused"
    assert seen["double commits"] and seen["pending"], "no commit met a pending set"
    assert seen["commits during a drain"], "no commit was written while a drain ran"
    assert count == len(violations), f"VIOL_COUNT {count}, expected {len(violations)} refused fragments"
    assert address in candidates, (
        f"VIOL_ADDR 0x{address:x} is not a fragment that can have been refused first ({len(candidates)} candidates)"
    )
    assert irq_status & IRQ_VIOLATION and sample(dut.irq) == 1, f"IRQ VIOLATION not raised: 0x{irq_status:02x}"
    assert stopped & 0xF in (STATE_ABORTED, STATE_DONE, STATE_PROG_ERROR), f"final STATUS 0x{stopped:08x}"


# -----------------------------------------------------------------------------
# Commits with an unchecked map or mid-burst
# -----------------------------------------------------------------------------
@cocotb.test()
async def commit_with_unchecked_map(dut):
    """A row select below AXI bit 12 written while no window is active, then a commit."""
    online = await bring_up(dut, 6)
    env = online.env

    # Physical column bit 5 and row bit 0 swap AXI bits 11 and 17
    select = list(AddressMap().select)
    select[5], select[7] = select[7], select[5]
    bad = AddressMap(select)
    for index, value in enumerate(bad.registers()):
        await online.write(MAP + 4 * index, value)
    await online.write(IRQ_STATUS, 0xFF)
    await online.window(0, 1, 0, 100, 110)
    error = await env.write_response(WINDOW_COMMIT, 1)
    await ClockCycles(dut.clk, 4)
    irq_status = await online.read(IRQ_STATUS)
    window_status = await online.read(WINDOW_STATUS)
    log.info(f"commit with a row select at AXI bit 11: PSLVERR {error}, IRQ_STATUS 0x{irq_status:02x}, "
             f"WINDOW_STATUS 0x{window_status:03x}")
    assert error == 1, "WINDOW_COMMIT with a row select below AXI bit 12 was not refused"
    assert irq_status & IRQ_MAP_ERROR, f"IRQ MAP_ERROR not raised: IRQ_STATUS 0x{irq_status:02x}"
    assert window_status & (0xFF | STATUS_PENDING) == 0, f"a window became active: 0x{window_status:03x}"

    # A burst from row 100 into row 101 is forwarded, as no window is closed
    master = online.bench.masters["tm_axi"]
    start = bad.encode(Phys(row=100, col=31))
    assert bad.decode(start + 64).row == 101
    await master.read(start, 128, arid=3, size=6)
    request = online.bench.ports["tm_axi"].completed[-1]
    assert request.forwarded is not None and set(request.resp) == {OKAY}, (
        f"straddling read answered {request.resp}, forwarded {request.forwarded is not None}")

    # The reset map commits, and MAP is then locked
    for index, value in enumerate(AddressMap().registers()):
        await online.write(MAP + 4 * index, value)
    await online.commit()
    window_status = await online.wait_active()
    assert window_status & 0xF == 1, f"WINDOW_STATUS 0x{window_status:03x} after a legal commit"
    error = await env.write_response(MAP, AddressMap().registers()[0])
    assert error == 1, "MAP written while window 0 is active"
    await online.finish("commit with an unchecked map")


async def commit_mid_burst(online, kind, beats, size, row):
    """Hold the controller channel with the first fragment granted, commit a window over the burst."""
    env = online.env
    bench = online.bench
    master = bench.masters["cpu_axi"]
    channel = "aw" if kind == "write" else "ar"
    addr = (row << ROW_SHIFT) | MISSION_PAGE
    span = beats << size
    before = await online.read(VIOL_COUNT)
    checker = bench.ports["cpu_axi"]
    taken = len(checker.completed)

    env.ctrl.hold_on[channel] = True
    if kind == "write":
        event = master.init_write(addr, online.rng.randbytes(span), awid=6, size=size)
    else:
        event = master.init_read(addr, span, arid=6, size=size)
    valid = getattr(online.dut, f"ddr_axi_{channel}valid")
    ident = getattr(online.dut, f"ddr_axi_{channel}id")
    for _ in range(2000):
        await RisingEdge(online.dut.clk)
        if sample(valid) == 1 and split_downstream_id(sample(ident))[0] == 2:
            break
    else:
        raise AssertionError(f"{kind} of {beats} beats: no fragment reached the controller port")
    await ClockCycles(online.dut.clk, 8)

    await online.window(1, 1, 0, row, row + 1)
    await online.commit()
    await online.wait_active()
    env.ctrl.hold_on[channel] = False
    await event.wait()
    await ClockCycles(online.dut.clk, 20)

    request = next(r for r in checker.completed[taken:] if r.addr == addr)
    states = ["refused" if part is REFUSED else "forwarded" for part in request.parts]
    forwarded = states.count("forwarded")
    count = await online.read(VIOL_COUNT) - before
    label = f"{kind} of {beats} beats"
    log.info(f"commit mid-burst, {label}: {forwarded} of {len(states)} fragments forwarded, responses "
             f"{sorted(set(request.resp))}, VIOL_COUNT +{count}")
    problems = []
    if states != ["forwarded"] * forwarded + ["refused"] * (len(states) - forwarded):
        problems.append(f"fragments forwarded out of order: {states}")
    if forwarded < 1:
        problems.append("the fragment granted before the commit was refused")
    if forwarded == len(states):
        problems.append("no fragment after the commit was refused")
    if kind == "write" and request.resp != [DECERR]:
        problems.append(f"B {request.resp}, expected one DECERR")
    if kind == "read":
        expected = [OKAY] * (FRAGMENT_BEATS * forwarded) + [DECERR] * (beats - FRAGMENT_BEATS * forwarded)
        if request.resp != expected:
            problems.append(f"R responses {request.resp}, expected {forwarded * FRAGMENT_BEATS} OKAY then DECERR")
    if count != len(states) - forwarded:
        problems.append(f"VIOL_COUNT grew by {count}, expected {len(states) - forwarded}")

    # Window removed again, with its drain and hold over
    await online.window(1, 0)
    await online.commit()
    await online.wait_active(drained=True)
    return problems


@cocotb.test()
async def commit_in_mid_burst(dut):
    online = await bring_up(dut, 7)
    online.env.ctrl.read_latency = (10, 30)
    online.env.ctrl.write_latency = (5, 20)
    problems = []
    for kind, beats, size, row in (("write", 16, 6, 200), ("read", 16, 6, 204), ("write", 256, 4, 208),
                                   ("read", 256, 4, 212)):
        problems += [f"{kind} of {beats} beats: {text}"
                     for text in await commit_mid_burst(online, kind, beats, size, row)]
    for text in problems:
        online.bench.sampler.error(text)
    await online.finish("commit in mid-burst")


# -----------------------------------------------------------------------------
# Share beside saturating mission writes
# -----------------------------------------------------------------------------
PUSHBACK_READY   = 0.8
PUSHBACK_WINDOWS = 4
PUSHBACK_ROWS    = 64
PUSHBACK_RANGE   = 32


def short_or_long(rng):
    """One or two beats half the time, otherwise up to 256."""
    if rng.random() < 0.5:
        return rng.choice((1, 2))
    return rng.randint(1, 256)


GAP_LENGTHS = (200, 400)
GAP_SETTLE  = 32
GAP_LEAST   = 0.1


def w_gaps(pattern):
    """Pause values of a W channel, read from a pattern that both ports share."""
    for value in pattern:
        yield value
    while True:
        yield False


def gap_pattern(rng, cycles):
    """WVALID high for 50 to 400 cycles, then low for 200 to 400, until the cycles are filled."""
    pattern = []
    while len(pattern) < cycles:
        pattern += [False] * rng.randint(50, 400) + [True] * rng.randint(*GAP_LENGTHS)
    return pattern


class OwedWrites:
    """Cycle by cycle, whether a mission write accepted by the controller still owes it W beats."""

    def __init__(self, sampler, ctrl):
        self.ctrl = ctrl
        self.owed = []
        self.start = None
        sampler.attach(self)

    def begin(self, cycle):
        self.start = cycle
        self.owed = []

    def on_cycle(self, sampler):
        if sampler.in_reset or self.start is None:
            return
        self.owed.append(any(axi_id >> 7 for axi_id in self.ctrl.ids_owing_w()))


def quiet_stretches(share, owed, first, last, least):
    """(first cycle, cycles, BIST beats) of each run at least `least` cycles long with no mission data beat.

    A cycle in which a mission write owes W beats to the controller is not quiet, because every later
    W beat, the BIST's included, waits for the initiator.
    """
    stretches = []
    begin = None
    for index in range(first - share.start, last - share.start + 1):
        quiet = (index < min(len(share.total), len(owed.owed), last - share.start)
                 and share.total[index] == share.bist[index] and not owed.owed[index])
        if quiet and begin is None:
            begin = index
        elif not quiet and begin is not None:
            if index - begin >= least:
                stretches.append((begin + share.start, index - begin, sum(share.bist[begin + GAP_SETTLE:index])))
            begin = None
    return stretches


async def share_write_pushback(dut, seed, initiator_gaps=False):
    """Both ports saturated with INCR writes while the controller holds AWREADY, WREADY and BVALID low at random.

    With initiator_gaps the controller accepts every cycle and both initiators hold WVALID low together
    in long stretches instead. Every 4,096-cycle window from START is judged, the first included.
    """
    name = f"writes {'with initiator W gaps' if initiator_gaps else 'under W backpressure'}, seed {seed}"
    online = await bring_up(dut, seed)
    env = online.env
    ctrl = env.ctrl
    ctrl.read_latency = (20, 60)
    ctrl.write_latency = (10, 30)
    ctrl.interleave = True
    ctrl.read_queue_limit = CONTROLLER_QUEUE
    ctrl.write_queue_limit = CONTROLLER_QUEUE
    if not initiator_gaps:
        ctrl.ready_prob = {"aw": PUSHBACK_READY, "w": PUSHBACK_READY, "ar": 1.0}
        ctrl.valid_prob = {"r": 1.0, "b": PUSHBACK_READY}

    # Window 0 over 64 rows, March C- over 32 rows, 16 banks and 4 columns
    weights = (online.rng.randint(1, 4), online.rng.randint(1, 4))
    await online.window(0, 1, 0, 0, PUSHBACK_ROWS - 1)
    await online.commit()
    await online.wait_active()
    await online.bist_range(0, PUSHBACK_RANGE - 1)
    await online.program([loop(6, 1000)] + march_c_minus(fast=FAST_BG) + [end()])
    await online.write(SHARE, SHARE_EIGHTH)
    await online.write(PORT_WEIGHT, weights[0] | (weights[1] << 8))
    await online.write(IRQ_STATUS, 0xFF)

    pattern = gap_pattern(online.rng, PUSHBACK_WINDOWS * SHARE_WINDOW + 400) if initiator_gaps else None
    for prefix in ("tm_axi", "cpu_axi"):
        Feeder(online, prefix, kinds=("write",), lengths=short_or_long, depth=16, beats=16 * 256)
        if initiator_gaps:
            online.bench.masters[prefix].write_if.w_channel.set_pause_generator(w_gaps(pattern))
    await ClockCycles(dut.clk, 200)
    status = await online.start()
    assert status & 0xF == STATE_RUNNING, f"{name}: START in online mode gave STATUS 0x{status:08x}"
    begin = online.cycle
    online.share.begin(begin)
    owed = OwedWrites(online.bench.sampler, ctrl)
    owed.begin(begin)
    await ClockCycles(dut.clk, PUSHBACK_WINDOWS * SHARE_WINDOW + 64)
    last = online.cycle
    online.stop_feeders()
    status = await online.status()
    stopped = await online.stop()

    figures = online.share.windows(begin, last, SHARE_WINDOW)
    tiles = [online.share.windows(first, first + SHARE_WINDOW, SHARE_WINDOW)
             for first in range(begin, last - SHARE_WINDOW + 1, SHARE_WINDOW)]
    low, low_at = figures["lowest"]
    high, high_at = figures["highest"]
    waits = online.bench.wait.worst()
    log.info(f"share {name}: PORT_WEIGHT {weights}, BIST share of consecutive windows from START "
             f"{[round(100 * tile['lowest'][0], 2) for tile in tiles]}%, worst windows {100 * low:.2f}% at cycle "
             f"{low_at} and {100 * high:.2f}% at cycle {high_at}, overall {figures['bist']} of {figures['beats']} "
             f"data beats in {figures['cycles']} cycles, longest port wait {waits[0]}, head wait {waits[1]}, "
             f"STATUS 0x{status:08x} before ABORT")
    problems = run_problems(status, stopped)
    if not (SHARE_LOW <= low and high <= SHARE_HIGH) and not initiator_gaps:
        problems.append(f"BIST share {100 * low:.2f}% to {100 * high:.2f}% of the data beats, target 11.5% to 13.5%")

    # Cycles that the initiators leave idle refill the bucket, so only the lower bound holds, and a
    # mission write waiting for its own W beats must not keep the BIST from its grants
    if initiator_gaps:
        if low < SHARE_LOW:
            problems.append(f"BIST share down to {100 * low:.2f}% of the data beats, below 11.5%")
        stretches = quiet_stretches(online.share, owed, begin, last, GAP_LENGTHS[0] // 2)
        starved = [item for item in stretches if item[2] < GAP_LEAST * (item[1] - GAP_SETTLE)]
        log.info(f"share {name}: (first cycle, cycles, BIST beats) of the stretches with no mission data beat "
                 f"and no mission W beat owed {stretches}")
        if not stretches:
            problems.append("no stretch without mission data beats, so the case did not run")
        if starved:
            problems.append(f"BIST beats under {100 * GAP_LEAST:.0f}% of the cycles while the initiators held W, "
                            f"(first cycle, cycles, BIST beats) {starved}")

    # The share is reported even when a checker of the drain fails
    try:
        await online.finish(f"share {name}")
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, f"{name}: " + "; ".join(problems)


@cocotb.test()
async def share_write_pushback_1(dut):
    await share_write_pushback(dut, 11)


@cocotb.test()
async def share_write_pushback_2(dut):
    await share_write_pushback(dut, 12)


@cocotb.test()
async def share_write_initiator_gaps(dut):
    await share_write_pushback(dut, 13, initiator_gaps=True)
