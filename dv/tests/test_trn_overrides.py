# ============================================================================
# test_trn_overrides.py : overrides and late run codes around tracking windows
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from trn_checks import check, report
from trn_env import (CTRL_TRACK_EN, IRQ_DRIFT, IRQ_PROTOCOL, STATE_DONE, STEP_WR_EYE, TrnEnv,
                     sweep_value)
from trn_phy import BYTES, CODE_RD_DQS, CODE_WR_DQ, MR_MISSION, SkewSet

INTERVAL     = 400
SLOW_INTERVAL = 1000
WRITE_MIN    = 16
GUARD        = 1
OFFSET       = WRITE_MIN // 2 - GUARD
CENTER       = 60
PHY_DELAY    = 15
WRITE_LIMIT  = 2
TRACK_LIMITS = 0x20 | 0x80 << 8     # READ_LIMIT and GATE_LIMIT at their defaults
DELAY_MAX    = 127


def flat_skews(seed, half, center=CENTER):
    """Every write eye centered on one code with one half width, at the
    mission VrefDQ, so the loaded write DQ code is the center and every
    write deskew 0."""
    skews = SkewSet(seed)
    for rank in range(4):
        skews.write_vref_optimum[rank] = MR_MISSION[6] & 0x3F
        skews.write_center[rank] = [center] * len(skews.write_center[rank])
        skews.write_half[rank] = [half] * len(skews.write_half[rank])
    return skews


class Windows:
    """Request, grant and release cycles of every tracking window."""

    def __init__(self, env, interval):
        self.env = env
        self.interval = interval
        self.requests = []
        self.done = []
        self.grant = None
        self.previous = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            request = int(dut.ctl_dfi_phymstr_req.value)
            ack = int(dut.ctl_dfi_phymstr_ack.value)
            window = int(dut.ctl_dfi_phymstr_type.value) == 0
            cycle = self.env.cycle
            if request and not self.previous and window:
                self.requests.append(cycle)
            if request and ack and window and self.grant is None:
                self.grant = cycle
            elif self.grant is not None and not request:
                self.done.append((self.grant, cycle))
                self.grant = None
            self.previous = request

    def after(self, cycle):
        """The first window released after a cycle, or None."""
        return next(((grant, release) for grant, release in self.done if release > cycle), None)

    def next_request(self, margin):
        """The predicted request of the first window at least margin cycles
        ahead, one interval after the last request."""
        due = self.requests[-1] + self.interval
        while due - self.env.cycle < margin:
            due += self.interval
        return due


async def tracked_rank(dut, skews, limits=None, interval=INTERVAL, **options):
    env = TrnEnv(dut, skews=skews, watchdog=400_000, **options)
    await env.reset()
    await env.program_timing()
    await env.write("IRQ_ENABLE", 0xFF)
    if limits is not None:
        await env.write("TRACK_LIMIT", limits)
    await env.load_codes(0, skews.trained_codes(0))
    await env.write("RANKS", 0x1 | env.present << 4 | 0x1 << 8)
    await env.cycles(40)
    windows = Windows(env, interval)
    await env.write("TRACK_WIN", interval)
    await env.write("CTRL", CTRL_TRACK_EN)
    while len(windows.done) < 2:
        await env.cycles(50)
    return env, windows


async def override_at(env, byte, value, start):
    """CODE_DATA write of a byte's write DQ code whose access begins in the
    given cycle. Returns that cycle."""
    await env.write("CODE_SEL", byte | CODE_WR_DQ << 8)
    while env.cycle < start:
        await RisingEdge(env.dut.clk)
    begun = env.cycle
    await env.access("CODE_DATA", value)
    return begun


def transfers(env, byte, since, until):
    return [(cycle, value) for cycle, rank, kind, index, value in env.core.code_log
            if rank == 0 and kind == CODE_WR_DQ and index == byte and since <= cycle <= until]


async def transfer_window(env, windows, byte, value, begun):
    """The cycle of the override's transfer, and the grant and release of the
    first window released after it."""
    while True:
        moved = transfers(env, byte, begun, env.cycle)
        transfer = next((cycle for cycle, code in moved if code == value), None)
        if transfer is not None and windows.after(transfer) is not None:
            break
        await env.cycles(16)
    grant, release = windows.after(transfer)
    return transfer, grant, release


async def window_on_override(env, windows, byte, value, begun, problems, what):
    """The override's transfer, then the first window released after it:
    the byte's probes are value -+ OFFSET and its decision is value, and the
    PHY and the master copy hold value afterwards. Returns the cycles from
    that window's grant to the transfer."""
    transfer, grant, release = await transfer_window(env, windows, byte, value, begun)
    await env.cycles(8)
    codes = [code for cycle, code in transfers(env, byte, transfer + 1, release)]
    want = [value - OFFSET, value + OFFSET, value]
    held = env.core.settled_codes(0)[CODE_WR_DQ][byte]
    copy = await env.read_code(0, CODE_WR_DQ, byte)
    env.dut._log.info("%s: byte %d override %d transferred in cycle %d, window grant %d "
                      "release %d, window codes %s, PHY %d, master copy %d", what, byte, value,
                      transfer, grant, release, codes, held, copy)
    check(codes == want and held == value and copy == value, problems,
          f"{what}: override of byte {byte} to {value} transferred {transfer - grant:+} cycles "
          f"from the grant, window codes {codes} (expected {want}), PHY {held}, master copy "
          f"{copy}")
    return transfer - grant


# ============================================================================
# Override transferred between a window's grant and its probes
# ============================================================================
@cocotb.test()
async def override_in_grant(dut):
    """Every write eye is 61 taps wide around 60, so every probe passes. The
    PHY takes each code 15 cycles after it is presented and the controller
    acks at once. In 14 windows an override of one byte's write DQ code
    to 2 taps above the code the PHY holds (60 to 62 the first time) is
    presented 2 to 15 cycles before the window's
    request, so it is transferred up to 13 cycles after the grant. It must
    be counted in the window's center: probes at the override -+ 7, the
    override as decision, and the override in the PHY and the master copy
    afterwards. A window takes about 500 cycles with this PHY, so the
    interval is 1,000 cycles, to leave room for an override before a
    request rather than only in the few cycles after a hand-back."""
    problems = []
    skews = flat_skews(int(cocotb.RANDOM_SEED), 30)
    env, windows = await tracked_rank(dut, skews, interval=SLOW_INTERVAL,
                                      ready_probability=1.0)
    env.core.code_delay = PHY_DELAY

    # cycles from the start of a CODE_DATA access to the code's presentation
    await env.write("CODE_SEL", 0 | CODE_WR_DQ << 8)
    start = windows.next_request(200) - 150
    seen = len(env.core.presented_log)
    begun = await override_at(env, 0, CENTER + 2, start)
    await env.cycles(4)
    presented = next(cycle for cycle, rank, kind, index, value in env.core.presented_log[seen:]
                     if kind == CODE_WR_DQ and index == 0)
    latency = presented - begun
    await window_on_override(env, windows, 0, CENTER + 2, begun, problems, "calibration")

    offsets = []
    for attempt in range(14):
        byte = (attempt + 1) % BYTES
        value = env.core.settled_codes(0)[CODE_WR_DQ][byte] + 2
        lead = 2 + attempt
        start = windows.next_request(60) - lead - latency
        begun = await override_at(env, byte, value, start)
        offsets.append(await window_on_override(env, windows, byte, value, begun, problems,
                                                f"attempt {attempt}, lead {lead}"))
    inside = [offset for offset in offsets if 1 <= offset <= 11]
    dut._log.info("override transfers from the grant: %s, %d of them 1 to 11 cycles after",
                  offsets, len(inside))
    check(len(inside) >= 5, problems,
          f"only {len(inside)} overrides transferred 1 to 11 cycles after a grant: {offsets}")
    report(env, problems, dut._log)


# ============================================================================
# Override refused by a held tracking step at a window's request
# ============================================================================
READ_BIAS      = 4
READ_THRESHOLD = 8
BIAS_LEAD      = 32
ATTEMPTS       = 20


@cocotb.test()
async def override_refused_at_request(dut):
    """Every write eye is 61 taps wide around 60. The PHY takes each code 15
    cycles after it is presented. From 300 to 14 cycles before each
    attempt's window request the controller reads rank 0 back to back, with
    READ_THRESHOLD 8 and gate steps off, and it is idle at the request, so
    it acks at once. 32 cycles before the request one byte's read eye is
    moved 4 taps, so a read DQS step of that byte follows. 30 cycles before
    the request two overrides that keep their codes are written, a write DQ
    code of that byte, then its read DQS code, which waits behind the first
    in the output register. Once a read DQS step of that byte waits behind
    it (the code channel's lane hold, read from the design), or 5 cycles
    before the request, an override of the next byte's write DQ code, 3
    taps up, is written. While the step waits the override is refused, and
    when the read DQS override is transferred after the grant the step is
    dropped and the output register is empty for a cycle with the override
    still offered. In every attempt the override must end in the PHY and
    the master copy, the window's probes of its byte must be centered on
    one value, and the next window's probes must be centered on the
    override, so that the tracker's center holds it. At least one attempt
    must reach the case, and IRQ PROTOCOL must stay clear, because a
    refresh that falls due in a window is held by the controller until the
    hand-back."""
    problems = []
    skews = flat_skews(int(cocotb.RANDOM_SEED), 30)
    env, windows = await tracked_rank(dut, skews, interval=SLOW_INTERVAL,
                                      ready_probability=1.0)
    env.core.code_delay = PHY_DELAY
    await env.write("TRACK_CTRL", READ_THRESHOLD | 0 << 8 | 4 << 16)
    env.ctl.write_share = 0.0
    held_lane = dut.u_codes.step_lane_held

    reached = 0
    for attempt in range(ATTEMPTS):
        read_byte = attempt % (BYTES - 1)
        byte = read_byte + 1
        due = windows.next_request(400)
        while env.cycle < due - 300:
            await RisingEdge(dut.clk)
        env.ctl.traffic = True
        while env.cycle < due - BIAS_LEAD:
            await RisingEdge(dut.clk)
        for bit in range(read_byte * 8, read_byte * 8 + 8):
            skews.read_center[0][bit] += READ_BIAS if attempt % 2 else -READ_BIAS
        while env.cycle < due - 30:
            await RisingEdge(dut.clk)

        # write DQ and read DQS overrides at their present codes, then the
        # override under test once a step waits behind them
        codes = env.core.settled_codes(0)
        begun = env.cycle
        await env.write_code(0, CODE_WR_DQ, read_byte, codes[CODE_WR_DQ][read_byte])
        await env.write_code(0, CODE_RD_DQS, read_byte, codes[CODE_RD_DQS][read_byte])
        old = env.core.settled_codes(0)[CODE_WR_DQ][byte]
        value = old + 3
        await env.write("CODE_SEL", byte | CODE_WR_DQ << 8)

        # an idle controller acks the window's request at once
        while env.cycle < due - 14:
            await RisingEdge(dut.clk)
        env.ctl.traffic = False
        while env.cycle < due - 5 and not int(held_lane.value):
            await RisingEdge(dut.clk)
        behind = int(held_lane.value) == 1
        held_at = env.cycle
        await env.write("CODE_DATA", value)

        transfer, grant, release = await transfer_window(env, windows, byte, value, begun)
        request = next(cycle for cycle in windows.requests if cycle > begun)
        await env.cycles(8)
        read_move = next((cycle for cycle, rank, kind, index, _ in env.core.code_log
                          if rank == 0 and kind == CODE_RD_DQS and index == read_byte and
                          cycle >= begun), None)
        window = [code for cycle, code in transfers(env, byte, transfer + 1, release)]
        held = env.core.settled_codes(0)[CODE_WR_DQ][byte]
        copy = await env.read_code(0, CODE_WR_DQ, byte)
        # the centers can be latched up to three cycles after the read DQS
        # override's transfer
        case = behind and read_move is not None and grant - 3 <= read_move < transfer
        reached += case
        dut._log.info("attempt %d: request %d, step held %s (cycle %d), read DQS override of "
                      "byte %d transferred in cycle %s, write DQ override of byte %d from %d to "
                      "%d in cycle %d, window grant %d release %d, window codes %s, PHY %d, "
                      "master copy %d%s", attempt, request, behind, held_at, read_byte,
                      read_move, byte, old, value, transfer, grant, release, window, held, copy,
                      ", refused at the window's latch" if case else "")
        centered = len(window) == 3 and window[0] + window[1] == 2 * window[2] and \
            window[2] in (old, value)
        check(centered and held == value and copy == value, problems,
              f"attempt {attempt}: write DQ override of byte {byte} from {old} to {value} "
              f"transferred in cycle {transfer} (window grant {grant}), window codes {window}, "
              f"PHY {held}, master copy {copy}")

        # the next window probes around the override
        while windows.after(release) is None:
            await env.cycles(50)
        grant, release = windows.after(release)
        await env.cycles(8)
        window = [code for cycle, code in transfers(env, byte, grant, release)]
        check(window == [value - OFFSET, value + OFFSET, value], problems,
              f"attempt {attempt}: next window codes of byte {byte} {window}, expected probes "
              f"around {value}")

    env.ctl.traffic = False
    dut._log.info("%d of %d attempts had the override refused at the window's latch", reached,
                  ATTEMPTS)
    check(reached > 0, problems, "no write DQ override was refused at a window's latch")
    irq = await env.read("IRQ_STATUS")
    check(not irq & IRQ_PROTOCOL, problems, f"IRQ_STATUS {irq:#x} with PROTOCOL set")
    report(env, problems, dut._log)


# ============================================================================
# Overrides at a probe's value or at the present value
# ============================================================================
@cocotb.test()
async def override_probe_value(dut):
    """Every write eye is 81 taps wide around 60. Between two windows an
    override sets one byte's write DQ code to its present value plus or
    minus the probe offset (7). The next window must probe around the
    override, decide it and leave it in the PHY and the master copy."""
    problems = []
    skews = flat_skews(int(cocotb.RANDOM_SEED), 40)
    env, windows = await tracked_rank(dut, skews, ready_probability=1.0)
    for attempt in range(6):
        byte = attempt
        value = CENTER + (OFFSET if attempt % 2 == 0 else -OFFSET)
        start = windows.next_request(200) - 120
        begun = await override_at(env, byte, value, start)
        await window_on_override(env, windows, byte, value, begun, problems,
                                 f"attempt {attempt}")
    report(env, problems, dut._log)


@cocotb.test()
async def override_at_limit(dut):
    """WRITE_LIMIT is 2. Byte 4's write eye is 17 taps wide around 60, so a
    probe 7 taps out fails once the eye has moved. The eye moves to 62 and
    the windows follow it to the limit. An override then writes 62, the
    present value, which makes it the trained value, and the eye moves to
    64. The code must follow to 64 with no drift flag."""
    problems = []
    byte = 4
    skews = flat_skews(int(cocotb.RANDOM_SEED), 40)
    for rank in range(4):
        for bit in range(byte * 8, byte * 8 + 8):
            skews.write_half[rank][bit] = 8
    env, windows = await tracked_rank(dut, skews, limits=TRACK_LIMITS | WRITE_LIMIT << 24,
                                      ready_probability=1.0)

    async def follow(target, what):
        for _ in range(40):
            await env.cycles(INTERVAL)
            if env.core.settled_codes(0)[CODE_WR_DQ][byte] == target:
                break
        held = env.core.settled_codes(0)[CODE_WR_DQ][byte]
        flags = await env.read("DRIFT_FLAG0")
        dut._log.info("%s: byte %d at %d, DRIFT_FLAG0 %#x", what, byte, held, flags)
        check(held == target and flags == 0, problems,
              f"{what}: byte {byte} write DQ {held}, expected {target}, DRIFT_FLAG0 {flags:#x}")

    for bit in range(byte * 8, byte * 8 + 8):
        skews.write_center[0][bit] = CENTER + WRITE_LIMIT
    await follow(CENTER + WRITE_LIMIT, "eye moved to the limit")

    value = CENTER + WRITE_LIMIT
    begun = await override_at(env, byte, value, windows.next_request(200) - 120)
    await window_on_override(env, windows, byte, value, begun, problems, "override at 62")

    for bit in range(byte * 8, byte * 8 + 8):
        skews.write_center[0][bit] = CENTER + 2 * WRITE_LIMIT
    await follow(CENTER + 2 * WRITE_LIMIT, "eye moved past the old limit")
    irq_status = await env.read("IRQ_STATUS")
    check(not irq_status & IRQ_DRIFT, problems, f"IRQ_STATUS {irq_status:#x} with DRIFT")
    report(env, problems, dut._log)


# ============================================================================
# Write DQ codes of a run that reach the PHY after its end
# ============================================================================
class Handbacks:
    """Cycle in which the ack of every training grant is seen low again."""

    def __init__(self, env):
        self.env = env
        self.done = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        granted = False
        while True:
            await RisingEdge(dut.clk)
            request = int(dut.ctl_dfi_phymstr_req.value)
            ack = int(dut.ctl_dfi_phymstr_ack.value)
            training = int(dut.ctl_dfi_phymstr_type.value) == 3
            if request and ack and training:
                granted = True
            elif granted and not ack:
                self.done.append(self.env.cycle)
                granted = False


@cocotb.test()
async def run_end_late_codes(dut):
    """The PHY takes each code 15 cycles after it is presented. A WR_EYE run
    of rank 0 with EYE_STEP_LOG 2 hands back while its last write DQ codes
    still wait in the output register, so they reach the PHY after TRAINING
    has cleared. With TRACK_EN set afterwards, the first window must probe
    every byte around the code that the PHY and the master copy hold, and
    decide within one tap of it."""
    problems = []
    skews = flat_skews(int(cocotb.RANDOM_SEED), 40)
    env = TrnEnv(dut, skews=skews, watchdog=600_000, ready_probability=1.0)
    await env.reset()
    await env.program_timing()
    await env.write("IRQ_ENABLE", 0xFF)
    await env.load_codes(0, skews.trained_codes(0))
    await env.write("STEPS", 1 << STEP_WR_EYE)
    await env.write("SWEEP", sweep_value(n=2, vote_limit=0, coarse=5, scan=2, eye=2))
    await env.write("RANKS", 0x1 | env.present << 4)
    await env.cycles(40)
    env.core.code_delay = PHY_DELAY
    handbacks = Handbacks(env)

    await env.start()
    status = await env.wait_end(400_000, poll=16)
    check(status.state == STATE_DONE and status.trackable & 1, problems,
          f"run ended {status}, expected DONE with rank 0 trackable")
    end = handbacks.done[-1] if handbacks.done else env.cycle
    await env.cycles(60)
    late = sorted({index for cycle, rank, kind, index, _ in env.core.code_log
                   if rank == 0 and kind == CODE_WR_DQ and cycle > end + 1})
    held = env.core.settled_codes(0)[CODE_WR_DQ]
    copy = [await env.read_code(0, CODE_WR_DQ, byte) for byte in range(BYTES)]
    dut._log.info("hand-back ack low in cycle %d, bytes %s transferred after it, PHY %s, "
                  "master copy %s", end, late, held, copy)
    check(late, problems, "no write DQ code of the run was transferred after its end")
    check(copy == held, problems, f"master copy {copy}, PHY {held}")

    windows = Windows(env, INTERVAL)
    await env.write("TRACK_WIN", INTERVAL)
    await env.write("CTRL", CTRL_TRACK_EN)
    while not windows.done:
        await env.cycles(50)
    grant, release = windows.done[0]
    await env.cycles(8)
    # The offset is half the trained eye less GUARD, so the probes are
    # checked for being the same distance either side of the held code
    for byte in range(BYTES):
        value = held[byte]
        codes = [code for cycle, code in transfers(env, byte, grant, release)]
        centered = False
        if len(codes) == 3 and 0 < codes[0] < value:
            centered = codes[1] == min(2 * value - codes[0], DELAY_MAX)
        check(centered and abs(codes[2] - value) <= 1, problems,
              f"byte {byte} at {value}{' (late)' if byte in late else ''}: window codes "
              f"{codes}, expected probes on both sides of {value} and a decision within one tap")
    report(env, problems, dut._log)


# ============================================================================
# Read DQS override held by the spacing when a window's request is raised
# ============================================================================
@cocotb.test()
async def spaced_override_in_window(dut):
    """Read DQS overrides of bytes 0 and 1 are written about 32 cycles ahead
    of a window's request. The second waits out the spacing of read DQS and
    gate overrides past the request, so it must be held until the window's
    hand-back. Each override writes the byte's present code."""
    problems = []
    env, windows = await tracked_rank(dut, flat_skews(int(cocotb.RANDOM_SEED), 12))
    current = [await env.read_code(0, CODE_RD_DQS, byte) for byte in range(2)]
    due = windows.next_request(80)
    while env.cycle < due - 32:
        await RisingEdge(dut.clk)
    first = env.cycle
    for byte in range(2):
        await env.write_code(0, CODE_RD_DQS, byte, current[byte])
    while not windows.after(first):
        await env.cycles(16)
    await env.cycles(60)
    grant, release = windows.after(first)
    request = next(cycle for cycle in windows.requests if cycle >= first)
    codes = [(cycle, index) for cycle, rank, kind, index, _ in env.core.code_log
             if rank == 0 and kind == CODE_RD_DQS and cycle >= first]
    dut._log.info("overrides written from cycle %d, window request %d, grant %d, release %d, "
                  "read DQS transfers (cycle, byte) %s", first, request, grant, release, codes)
    check(sorted(index for _, index in codes) == [0, 1], problems,
          f"read DQS transfers {codes}, one of byte 0 and one of byte 1 expected")
    inside = [code for code in codes if request <= code[0] <= release]
    check(not inside, problems, f"read DQS override transferred from the window's request "
          f"(cycle {request}) to its release (cycle {release}): {inside}")
    report(env, problems, dut._log)
