# =============================================================================
# test_top_regs.py : ow_top register map, access rules and map check
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from axi_checkers import sample
from top_env import TopEnv

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ID = 0x000
CTRL = 0x004
MODE = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
DIAG = 0x018
PORT_WEIGHT = 0x0A0
SHARE = 0x0A4
WINDOW_COMMIT = 0x140
WINDOW_STATUS = 0x144
PROG_BASE = 0x800

START = 1 << 0
ABORT = 1 << 1
SOFT_RESET = 1 << 2

IRQ_DONE = 1 << 0
IRQ_MAP_ERROR = 1 << 5

MODE_OFFLINE = 0
MODE_ONLINE = 1
MODE_DIAGNOSTIC = 2

ERROR_MAP = 6
BLOCK_ID = 0x4F574D42

STATE_IDLE = 0
STATE_WAIT_DRAIN = 1
STATE_RUNNING = 2
STATE_DONE = 4
STATE_ABORTED = 5
STATE_PROG_ERROR = 6

ERROR_OPCODE = 1
IRQ_PROG_ERROR = 1 << 1

# Reset select of each physical bit: column, row, bank, bank group, rank
RESET_SELECT = (
    list(range(6, 13)) + list(range(17, 34)) + [15, 16] + [13, 14] + [34, 35]
)


def map_words(select):
    words = []
    for n in range(8):
        word = 0
        for k in range(4):
            bit = 4 * n + k
            if bit < len(select):
                word |= (select[bit] & 0x3F) << (8 * k)
        words.append(word)
    return words


# Writable registers: offset, field mask, reset value, locked
RW_REGISTERS = [
    (MODE, 0x3, 1, True),
    (IRQ_ENABLE, 0xFF, 0, False),
    (DIAG, 0x3F, 0, True),
    (0x020, 0xFFFFFFFF, 0, True),
    (0x024, 0xFFFFFFFF, 0, True),
    (0x028, 0xFFFFFFFF, 0, True),
    (0x02C, 0xFFFFFFFF, 0, True),
    (0x030, 0xFF, 0, True),
    (0x034, 0x1FFFF, 0x1FFFF, True),
    (0x038, 0x3337F, 0x3337F, True),
]
for _r in range(4):
    RW_REGISTERS += [
        (0x040 + 16 * _r, 0x1FFFF, 0, True),
        (0x044 + 16 * _r, 0x1FFFF, 0, True),
        (0x048 + 16 * _r, 0x7F007F, 0, True),
        (0x04C + 16 * _r, 0x3330333, 0, True),
    ]
for _n, _word in enumerate(map_words(RESET_SELECT)):
    RW_REGISTERS.append((0x080 + 4 * _n, 0x3F3F3F3F if _n < 7 else 0x3F3F, _word, True))
RW_REGISTERS += [
    (PORT_WEIGHT, 0x707, 0x101, False),
    (SHARE, 0xFF, 0, True),
    (0x0A8, 0xFFFFFF, 0, True),
    (0x0AC, 0x301FFFF, 0, True),
]
for _w in range(4):
    RW_REGISTERS += [
        (0x100 + 16 * _w, 0x31, 0, False),
        (0x104 + 16 * _w, 0x1FFFF, 0, False),
        (0x108 + 16 * _w, 0x1FFFF, 0, False),
    ]

# Read-only registers with a defined reset value
RO_REGISTERS = [(ID, BLOCK_ID), (STATUS, 0)]
RO_REGISTERS += [(offset, 0) for offset in range(0x0C0, 0x0FC, 4)]
RO_REGISTERS += [(WINDOW_STATUS, 0)]
RO_REGISTERS += [(0x200 + 4 * d, 0) for d in range(72)]
RO_REGISTERS += [(0x400 + 4 * c, 0) for c in range(128)]
RO_REGISTERS += [(0x600 + 8 * e, 0) for e in range(16)]
RO_REGISTERS += [(0x604 + 8 * e, 0) for e in range(16)]

# Addresses outside the map, and the holes of the failure map address set
UNMAPPED = [
    0x01C, 0x03C, 0x0B0, 0x0BC, 0x0FC, 0x10C, 0x148, 0x1FC, 0x7FC, 0xA00,
    0xFFC, 0x3000, 0x3FFC, 0x6000, 0x8000, 0xFFFC,
]
UNMAPPED_IN_FMAP_SET = [0x320, 0x3FC, 0x680, 0x688, 0x6FC]

# Failure map address set, where reads may wait up to 8 cycles
FMAP_WAIT_LIMIT = 8


def in_fmap_set(offset):
    return (
        0x0C0 <= offset <= 0x0DC
        or 0x0F0 <= offset <= 0x0F8
        or 0x200 <= offset <= 0x6FC
        or 0x1000 <= offset <= 0x2FFC
        or 0x4000 <= offset <= 0x5FFC
    )


# Instruction encodings
def element_read(range_sel=0):
    return (1 << 60) | (1 << 8) | range_sel


def pause(cycles):
    return (4 << 60) | cycles


END = 0


# -----------------------------------------------------------------------------
# APB access with checks
# -----------------------------------------------------------------------------
class ApbWatch:
    """Records wait states, PSLVERR and read data of each APB access."""

    def __init__(self, dut):
        self.dut = dut
        self.accesses = []
        self._wait = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if sample(dut.apb_psel) != 1 or sample(dut.apb_penable) != 1:
                self._wait = 0
                continue
            if sample(dut.apb_pready) != 1:
                self._wait += 1
                continue
            self.accesses.append(
                {
                    "addr": sample(dut.apb_paddr),
                    "write": sample(dut.apb_pwrite),
                    "slverr": sample(dut.apb_pslverr),
                    "rdata": sample(dut.apb_prdata),
                    "wait": self._wait,
                }
            )
            self._wait = 0


class Registers:
    def __init__(self, dut, apb):
        self.dut = dut
        # PSLVERR is checked here per access, so the master must not raise on it
        self.apb = apb
        self.apb.pslverr_present = False
        self.apb.return_int = True
        self.watch = ApbWatch(dut)
        self.failures = []

    def fail(self, text):
        self.failures.append(text)
        self.dut._log.error(text)

    async def _last(self, offset):
        await RisingEdge(self.dut.clk)
        access = self.watch.accesses[-1]
        limit = FMAP_WAIT_LIMIT if (not access["write"] and in_fmap_set(offset)) else 0
        if access["wait"] > limit:
            self.fail(f"0x{offset:04x}: {access['wait']} wait states, limit {limit}")
        return access

    async def write(self, offset, value, error=False):
        await self.apb.write(offset, value)
        access = await self._last(offset)
        if bool(access["slverr"]) != error:
            self.fail(f"write 0x{offset:04x} = 0x{value:08x}: PSLVERR {access['slverr']}, expected {int(error)}")
        return access

    async def read(self, offset, error=False):
        await self.apb.read(offset)
        access = await self._last(offset)
        if bool(access["slverr"]) != error:
            self.fail(f"read 0x{offset:04x}: PSLVERR {access['slverr']}, expected {int(error)}")
        return access["rdata"]

    async def expect(self, offset, expected, mask=0xFFFFFFFF, what=""):
        value = await self.read(offset)
        if value is None or (value & mask) != (expected & mask):
            shown = "X" if value is None else f"0x{value:08x}"
            self.fail(f"{what or 'read'} 0x{offset:04x}: {shown}, expected 0x{expected & mask:08x}")
        return value

    async def status(self):
        return await self.read(STATUS) or 0

    async def wait_state(self, states, limit=2000):
        for _ in range(limit):
            value = await self.status()
            if value & 0xF in states:
                return value
        self.fail(f"STATUS.STATE never reached {states}, last 0x{value:08x}")
        return value

    async def load_program(self, words):
        for index, word in enumerate(words):
            await self.write(PROG_BASE + 8 * index, word & 0xFFFFFFFF)
            await self.write(PROG_BASE + 8 * index + 4, word >> 32)

    def check_irq(self, irq_status, irq_enable, what):
        expected = 1 if (irq_status & irq_enable) else 0
        seen = sample(self.dut.irq)
        if seen != expected:
            self.fail(f"{what}: irq {seen} with IRQ_STATUS 0x{irq_status:02x} IRQ_ENABLE 0x{irq_enable:02x}")


# -----------------------------------------------------------------------------
# Bring-up
# -----------------------------------------------------------------------------
async def bring_up(dut, seed=1):
    env = TopEnv(dut, seed=seed)
    await env.reset()
    await ClockCycles(dut.clk, 2)
    return Registers(dut, env.apb), env.ctrl


def finish(regs):
    assert not regs.failures, f"{len(regs.failures)} register checks failed, first: {regs.failures[0]}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_values(dut):
    regs, _ = await bring_up(dut)
    for offset, _, reset, _ in RW_REGISTERS:
        await regs.expect(offset, reset, what="reset value")
    for offset, reset in RO_REGISTERS:
        await regs.expect(offset, reset, what="reset value")
    await regs.expect(IRQ_STATUS, 0, what="reset value")
    await regs.read(PROG_BASE)
    await regs.read(0x1000)
    await regs.read(0x4000)
    await regs.read(CTRL)
    await regs.read(WINDOW_COMMIT)
    if sample(dut.irq) != 0:
        regs.fail("irq high after reset")
    finish(regs)


@cocotb.test()
async def read_write_fields(dut):
    regs, _ = await bring_up(dut)
    rng = random.Random(11)

    # Field masks, reserved bits zero
    for offset, mask, reset, _ in RW_REGISTERS:
        if offset == MODE:
            for value in (0, 2, 1):
                await regs.write(MODE, value | 0xFFFFFFFC)
                await regs.expect(MODE, value, what="MODE")
            continue
        if offset == PORT_WEIGHT:
            for tm, cpu in ((1, 4), (4, 1), (2, 3), (3, 2), (1, 1)):
                await regs.write(PORT_WEIGHT, 0xFFFFF8F8 | tm | (cpu << 8))
                await regs.expect(PORT_WEIGHT, tm | (cpu << 8), what="PORT_WEIGHT")
            continue
        for value in (0xFFFFFFFF, 0, rng.getrandbits(32)):
            await regs.write(offset, value)
            await regs.expect(offset, value & mask, what="read back")
        await regs.write(offset, reset)

    # Read-only registers refuse writes and keep their value
    for offset, reset in [(ID, BLOCK_ID), (STATUS, 0), (0x0C0, 0), (0x0E0, 0), (0x0F8, 0), (WINDOW_STATUS, 0),
                          (0x200, 0), (0x400, 0), (0x600, 0), (0x604, 0), (0x1000, 0), (0x4000, 0)]:
        await regs.write(offset, 0xFFFFFFFF, error=True)
        if offset < 0x1000:
            await regs.expect(offset, reset, what="after refused write")

    # Unmapped addresses
    for offset in UNMAPPED:
        await regs.write(offset, 0x5A5A5A5A, error=True)
        await regs.read(offset, error=True)

    # MODE 3 and port weights out of range
    await regs.write(MODE, 3, error=True)
    await regs.expect(MODE, 1, what="MODE after refused write")
    for tm, cpu in ((0, 1), (1, 0), (5, 1), (1, 5), (7, 7), (0, 0)):
        await regs.write(PORT_WEIGHT, tm | (cpu << 8), error=True)
        await regs.expect(PORT_WEIGHT, 0x101, what="PORT_WEIGHT after refused write")
    finish(regs)


@cocotb.test()
async def unmapped_in_fmap_set(dut):
    regs, _ = await bring_up(dut)
    for offset in UNMAPPED_IN_FMAP_SET:
        await regs.write(offset, 0x5A5A5A5A, error=True)
        await regs.read(offset, error=True)
    finish(regs)


@cocotb.test()
async def program_store(dut):
    regs, _ = await bring_up(dut)
    rng = random.Random(5)
    words = [rng.getrandbits(64) for _ in range(64)]
    await regs.load_program(words)
    for index in reversed(range(64)):
        await regs.expect(PROG_BASE + 8 * index, words[index] & 0xFFFFFFFF, what=f"PROG{index}_LO")
        await regs.expect(PROG_BASE + 8 * index + 4, words[index] >> 32, what=f"PROG{index}_HI")
    finish(regs)


@cocotb.test()
async def map_check(dut):
    regs, _ = await bring_up(dut)
    await regs.write(MODE, MODE_OFFLINE)
    await regs.load_program([END, END])
    await regs.write(IRQ_ENABLE, IRQ_MAP_ERROR)

    def moved(changes):
        select = list(RESET_SELECT)
        for bit, value in changes.items():
            select[bit] = value
        return select

    # Column bit 5 moves to AXI bit 36 so that bit 11 is free for one rule at a time
    cases = {
        "column select below 6": moved({0: 5}),
        "column select above 39": moved({0: 40}),
        "rank select above 39": moved({29: 63}),
        "two equal selects": moved({1: 6}),
        "rank select below 12": moved({5: 36, 28: 11}),
        "row select below 12": moved({5: 36, 7: 11}),
        "row select 6": moved({0: 36, 7: 6}),
    }
    for name, select in cases.items():
        for n, word in enumerate(map_words(select)):
            await regs.write(0x080 + 4 * n, word)
        await regs.write(CTRL, START)
        await ClockCycles(dut.clk, 4)
        status = await regs.status()
        if (status >> 8) & 0xF != ERROR_MAP or status & 0x10:
            regs.fail(f"map check, {name}: STATUS 0x{status:08x}, expected ERROR 6 and not busy")
        irq_status = await regs.read(IRQ_STATUS) or 0
        if not irq_status & IRQ_MAP_ERROR:
            regs.fail(f"map check, {name}: IRQ_STATUS 0x{irq_status:02x} without MAP_ERROR")
        regs.check_irq(irq_status, IRQ_MAP_ERROR, f"map check, {name}")
        await regs.write(IRQ_STATUS, IRQ_MAP_ERROR)
        await regs.expect(IRQ_STATUS, 0, mask=IRQ_MAP_ERROR, what="MAP_ERROR after W1C")
        regs.check_irq(0, IRQ_MAP_ERROR, f"map check, {name}, after clear")

    # A legal map other than the reset one is accepted
    for n, word in enumerate(map_words(moved({0: 7, 1: 6}))):
        await regs.write(0x080 + 4 * n, word)
    await regs.write(CTRL, START)
    status = await regs.wait_state({STATE_DONE})
    if (status >> 8) & 0xF != 0:
        regs.fail(f"legal map: STATUS 0x{status:08x}, ERROR not cleared")
    irq_status = await regs.read(IRQ_STATUS) or 0
    if irq_status & IRQ_MAP_ERROR:
        regs.fail(f"legal map: IRQ_STATUS 0x{irq_status:02x} has MAP_ERROR")
    finish(regs)


@cocotb.test()
async def irq_level(dut):
    regs, _ = await bring_up(dut)
    await regs.write(MODE, MODE_OFFLINE)
    await regs.load_program([END])
    for n, word in enumerate(map_words([5] + RESET_SELECT[1:])):
        await regs.write(0x080 + 4 * n, word)
    await regs.write(CTRL, START)
    await ClockCycles(dut.clk, 4)
    irq_status = await regs.expect(IRQ_STATUS, IRQ_MAP_ERROR, what="IRQ_STATUS after map error") or 0

    # Enable patterns
    for enable in (0x00, IRQ_MAP_ERROR, 0xFF, 0xFF & ~IRQ_MAP_ERROR, IRQ_DONE):
        await regs.write(IRQ_ENABLE, enable)
        await RisingEdge(dut.clk)
        regs.check_irq(irq_status, enable, f"IRQ_ENABLE 0x{enable:02x}")

    # W1C: zeros have no effect, ones clear
    await regs.write(IRQ_ENABLE, 0xFF)
    await regs.write(IRQ_STATUS, 0)
    await regs.expect(IRQ_STATUS, IRQ_MAP_ERROR, what="IRQ_STATUS after writing 0")
    await regs.write(IRQ_STATUS, 0xFF & ~IRQ_MAP_ERROR)
    await regs.expect(IRQ_STATUS, IRQ_MAP_ERROR, what="IRQ_STATUS after clearing other bits")
    regs.check_irq(IRQ_MAP_ERROR, 0xFF, "before clear")
    await regs.write(IRQ_STATUS, IRQ_MAP_ERROR)
    await RisingEdge(dut.clk)
    await regs.expect(IRQ_STATUS, 0, what="IRQ_STATUS after W1C")
    regs.check_irq(0, 0xFF, "after W1C")

    # DONE on a good run
    for n, word in enumerate(map_words(RESET_SELECT)):
        await regs.write(0x080 + 4 * n, word)
    await regs.write(IRQ_ENABLE, IRQ_DONE)
    await regs.write(CTRL, START)
    await regs.wait_state({STATE_DONE})
    irq_status = await regs.expect(IRQ_STATUS, IRQ_DONE, what="IRQ_STATUS after END") or 0
    regs.check_irq(irq_status, IRQ_DONE, "DONE enabled")
    finish(regs)


@cocotb.test()
async def locked_while_busy(dut):
    regs, _ = await bring_up(dut)
    rng = random.Random(3)
    await regs.load_program([pause(40000), END] + [rng.getrandbits(64) for _ in range(62)])
    await regs.write(MODE, 0)

    # ABORT while idle has no effect
    await regs.write(CTRL, ABORT)
    await ClockCycles(dut.clk, 4)
    await regs.expect(STATUS, STATE_IDLE, what="STATUS after ABORT while idle")
    await regs.expect(IRQ_STATUS, 0, what="IRQ_STATUS after ABORT while idle")

    await regs.write(CTRL, START)
    status = await regs.wait_state({STATE_RUNNING})
    if not status & 0x10:
        regs.fail(f"running without BUSY: STATUS 0x{status:08x}")

    # Locked registers refuse writes and keep their value
    for offset, mask, reset, locked in RW_REGISTERS:
        before = await regs.read(offset) or 0
        value = (before ^ rng.getrandbits(32)) & mask
        if offset == MODE:
            value = 1
        if offset == PORT_WEIGHT:
            value = 0x203
        await regs.write(offset, value, error=locked)
        expected = before if locked else value
        await regs.expect(offset, expected, mask=mask, what="locked" if locked else "unlocked while busy")
        if not locked:
            await regs.write(offset, before)
    for index in (0, 1, 31, 63):
        before_lo = await regs.read(PROG_BASE + 8 * index) or 0
        await regs.write(PROG_BASE + 8 * index, before_lo ^ 0xFFFF, error=True)
        await regs.write(PROG_BASE + 8 * index + 4, 0x12345678, error=True)
        await regs.expect(PROG_BASE + 8 * index, before_lo, what=f"PROG{index}_LO while busy")

    # START while busy
    await regs.write(CTRL, START, error=True)
    status = await regs.status()
    if status & 0xF != STATE_RUNNING:
        regs.fail(f"refused START changed STATE: STATUS 0x{status:08x}")

    # ABORT ends the run
    await regs.write(CTRL, ABORT)
    status = await regs.wait_state({STATE_ABORTED})
    if status & 0x10:
        regs.fail(f"aborted but BUSY: STATUS 0x{status:08x}")
    await regs.expect(IRQ_STATUS, IRQ_DONE, mask=IRQ_DONE, what="DONE after abort")
    await regs.write(MODE, 1)
    await regs.expect(MODE, 1, what="MODE after the run")
    finish(regs)


@cocotb.test()
async def status_right_after_commands(dut):
    regs, controller = await bring_up(dut)
    await regs.load_program([element_read(0), pause(4000), END])
    await regs.write(MODE, 0)
    controller.hold_on["r"] = True

    # The first read after START already shows BUSY. The master is used
    # directly, so the read follows the write with no idle cycle.
    await regs.apb.write(CTRL, START)
    status = int(await regs.apb.read(STATUS))
    if not status & 0x10:
        regs.fail(f"first STATUS after START without BUSY: 0x{status:08x}")
    await regs.read(ID)
    status = await regs.status()
    if status & 0xF not in (STATE_WAIT_DRAIN, STATE_RUNNING):
        regs.fail(f"STATUS two accesses after START: 0x{status:08x}, expected waiting or running")

    # The first read after SOFT_RESET already shows SRST_BUSY or the idle state
    await ClockCycles(dut.clk, 100)
    await regs.apb.write(CTRL, SOFT_RESET)
    status = int(await regs.apb.read(STATUS))
    if not status & 0x20:
        regs.fail(f"first STATUS after SOFT_RESET with a read held: 0x{status:08x}, expected SRST_BUSY")
    controller.hold_on["r"] = False
    await regs.wait_state({STATE_IDLE})
    finish(regs)


@cocotb.test()
async def start_refused_during_soft_reset(dut):
    regs, controller = await bring_up(dut)
    await regs.load_program([element_read(0), END])
    await regs.write(MODE, 0)
    controller.hold_on["r"] = True
    await regs.write(CTRL, START)
    for _ in range(200):
        if controller.outstanding_reads():
            break
        await RisingEdge(dut.clk)
    if not controller.outstanding_reads():
        regs.fail("no BIST read reached the controller")

    # Soft reset with a BIST read outstanding
    await regs.write(CTRL, SOFT_RESET)
    status = await regs.status()
    if status & 0xF != STATE_IDLE or not status & 0x20:
        regs.fail(f"soft reset with a read outstanding: STATUS 0x{status:08x}, expected idle and SRST_BUSY")
    await regs.write(CTRL, START, error=True)
    status = await regs.status()
    if status & 0xF != STATE_IDLE:
        regs.fail(f"START during SRST_BUSY changed STATE: STATUS 0x{status:08x}")
    await regs.write(MODE, MODE_ONLINE, error=True)
    await regs.expect(MODE, MODE_OFFLINE, what="MODE after a write during SRST_BUSY")

    # The late response is dropped without a stray count
    controller.hold_on["r"] = False
    for _ in range(200):
        status = await regs.status()
        if not status & 0x20:
            break
    if status & 0x20:
        regs.fail("SRST_BUSY stays set after the response returned")
    await regs.expect(0x0E0, 0, what="STRAY_COUNT after soft reset")
    await regs.expect(0x0F4, 0, what="READ_COUNT after soft reset")

    # START is accepted again
    await regs.write(CTRL, START)
    await regs.wait_state({STATE_DONE})
    finish(regs)


@cocotb.test()
async def start_and_map_refusals(dut):
    regs, _ = await bring_up(dut)
    await regs.load_program([END, END])
    await regs.write(IRQ_ENABLE, 0xFF)

    # START runs in online and diagnostic mode once SHARE is set. The program
    # is END only, so the online run ends in done and the diagnostic run stops
    # with ERROR 1 at DIAG, which holds no element. An illegal map refuses
    # START in both.
    outcomes = {MODE_ONLINE: (STATE_DONE, 0, IRQ_DONE),
                MODE_DIAGNOSTIC: (STATE_PROG_ERROR, ERROR_OPCODE, IRQ_PROG_ERROR)}
    for mode, (state, error, irq_bit) in outcomes.items():
        await regs.write(MODE, mode)
        await regs.write(SHARE, 0)
        before = await regs.status()
        await regs.write(CTRL, START, error=True)
        await ClockCycles(dut.clk, 4)
        await regs.expect(STATUS, before, what=f"STATUS after START with SHARE 0 in mode {mode}")
        await regs.write(SHARE, 32)
        await regs.write(CTRL, START)
        status = await regs.wait_state({state})
        if (status >> 8) & 0xF != error or (status >> 16) & 0x3F != 0:
            regs.fail(f"START in mode {mode}: STATUS 0x{status:08x}, expected ERROR {error} at 0")
        await regs.expect(IRQ_STATUS, irq_bit, what=f"IRQ_STATUS after the run in mode {mode}")
        await regs.write(IRQ_STATUS, 0xFF)

        for n, word in enumerate(map_words([5] + RESET_SELECT[1:])):
            await regs.write(0x080 + 4 * n, word)
        await regs.write(CTRL, START)
        await ClockCycles(dut.clk, 8)
        await regs.expect(STATUS, state | ERROR_MAP << 8,
                          what=f"STATUS after START in mode {mode} with column select 5")
        await regs.expect(IRQ_STATUS, IRQ_MAP_ERROR,
                          what=f"IRQ_STATUS after START in mode {mode} with column select 5")
        await regs.write(IRQ_STATUS, 0xFF)
        for n, word in enumerate(map_words(RESET_SELECT)):
            await regs.write(0x080 + 4 * n, word)
    await regs.write(SHARE, 0)

    # Offline START runs to done
    await regs.write(MODE, MODE_OFFLINE)
    await regs.write(CTRL, START)
    await regs.wait_state({STATE_DONE})
    await regs.expect(IRQ_STATUS, IRQ_DONE, what="IRQ_STATUS after the offline run")
    await regs.write(IRQ_STATUS, 0xFF)

    # A valid shadow window alone leaves MAP writable
    fields = (slice(0, 7), slice(7, 24), slice(24, 26), slice(26, 28), slice(28, 30))
    reversed_select = list(RESET_SELECT)
    for bits in fields:
        reversed_select[bits] = reversed(RESET_SELECT[bits])
    legal = map_words(reversed_select)
    reset_words = map_words(RESET_SELECT)
    await regs.write(0x100, 1)
    await regs.write(0x104, 0)
    await regs.write(0x108, 7)
    await regs.write(0x080 + 4 * 1, legal[1])
    await regs.expect(0x080 + 4 * 1, legal[1], what="MAP1 with window 0 valid in the shadow only")
    await regs.write(0x080 + 4 * 1, reset_words[1])

    # MAP refused while window 0 is active
    await regs.write(WINDOW_COMMIT, 1)
    for _ in range(50):
        value = await regs.read(WINDOW_STATUS) or 0
        if value & 0x10F == 1:
            break
    else:
        regs.fail(f"WINDOW_STATUS 0x{value:03x} after committing window 0")
    for n, word in enumerate(legal):
        await regs.write(0x080 + 4 * n, word, error=True)
        await regs.expect(0x080 + 4 * n, reset_words[n], what=f"MAP{n} after a refused write")
    await regs.write(0x020, 0x12345678)
    await regs.expect(0x020, 0x12345678, what="SEED_LO with window 0 active")

    # Still refused while the removal waits for its commit
    await regs.write(0x100, 0)
    await regs.write(0x080, legal[0], error=True)
    await regs.expect(0x080, reset_words[0], what="MAP0 before the removal is committed")

    # Writable again once no window is active, pending or held
    await regs.write(WINDOW_COMMIT, 1)
    for _ in range(50):
        value = await regs.read(WINDOW_STATUS) or 0
        if not value & 0x3FF:
            break
    else:
        regs.fail(f"WINDOW_STATUS 0x{value:03x} after removing window 0")
    for n, word in enumerate(legal):
        await regs.write(0x080 + 4 * n, word)
        await regs.expect(0x080 + 4 * n, word, what=f"MAP{n} with no window active")

    # A commit of a valid window under an illegal map is refused
    for n, word in enumerate(map_words([5] + RESET_SELECT[1:])):
        await regs.write(0x080 + 4 * n, word)
    await regs.write(0x100, 1)
    await regs.write(WINDOW_COMMIT, 1, error=True)
    await ClockCycles(dut.clk, 4)
    await regs.expect(WINDOW_STATUS, 0, what="WINDOW_STATUS after a commit refused by the map check")
    await regs.expect(IRQ_STATUS, IRQ_MAP_ERROR, what="IRQ_STATUS after a commit refused by the map check")
    await regs.expect(STATUS, STATE_DONE, mask=0xF0F, what="STATUS after a commit refused by the map check")
    finish(regs)


@cocotb.test()
async def window_registers(dut):
    regs, _ = await bring_up(dut)

    # Shadow copies read back and stay inactive until the commit
    windows = [(1, 0, 100, 199), (0, 1, 5, 6), (1, 3, 0x1FF00, 0x1FFFF), (0, 2, 7, 7)]
    for w, (valid, rank, first, last) in enumerate(windows):
        await regs.write(0x100 + 16 * w, valid | (rank << 4))
        await regs.write(0x104 + 16 * w, first)
        await regs.write(0x108 + 16 * w, last)
    for w, (valid, rank, first, last) in enumerate(windows):
        await regs.expect(0x100 + 16 * w, valid | (rank << 4), what=f"WINDOW{w}_CTRL")
        await regs.expect(0x104 + 16 * w, first, what=f"WINDOW{w}_FIRST")
        await regs.expect(0x108 + 16 * w, last, what=f"WINDOW{w}_LAST")
    await regs.expect(WINDOW_STATUS, 0, mask=0xF, what="WINDOW_STATUS before commit")

    # Commit
    await regs.write(WINDOW_COMMIT, 0)
    for _ in range(50):
        value = await regs.read(WINDOW_STATUS) or 0
        if not value & 0x100:
            break
    if value & 0xF != 0b0101 or value & 0x100:
        regs.fail(f"WINDOW_STATUS 0x{value:03x} after commit, expected active 0101 and no drain")

    # Remove every window
    for w in range(4):
        await regs.write(0x100 + 16 * w, 0)
    await regs.expect(WINDOW_STATUS, 0b0101, mask=0xF, what="WINDOW_STATUS before second commit")
    await regs.write(WINDOW_COMMIT, 1)
    for _ in range(50):
        value = await regs.read(WINDOW_STATUS) or 0
        if not value & 0x100:
            break
    if value & 0x10F:
        regs.fail(f"WINDOW_STATUS 0x{value:03x} after removing every window")
    finish(regs)
