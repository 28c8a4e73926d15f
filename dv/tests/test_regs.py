# =============================================================================
# test_regs.py : register block tests against the register map
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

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
SEED_LO = 0x020
SEED_HI = 0x024
BG_WORD0 = 0x028
BG_WORD1 = 0x02C
BG_WORD2 = 0x030
GEOM_ROW = 0x034
GEOM_BANK = 0x038
RANGE_BASE = 0x040
MAP_BASE = 0x080
PORT_WEIGHT = 0x0A0
SHARE = 0x0A4
STORM = 0x0A8
BITMAP_BASE = 0x0AC
STRAY_COUNT = 0x0E0
VIOL_COUNT = 0x0E4
VIOL_ADDR_LO = 0x0E8
VIOL_ADDR_HI = 0x0EC
WINDOW_BASE = 0x100
WINDOW_COMMIT = 0x140
WINDOW_STATUS = 0x144
PROG_BASE = 0x800

START, ABORT, SOFT_RESET, CLASSIFY = 1, 2, 4, 8

IRQ_DONE, IRQ_PROG_ERROR, IRQ_FATAL, IRQ_LOG_FULL = 0, 1, 2, 3
IRQ_VIOLATION, IRQ_MAP_ERROR, IRQ_BITMAP_OVF, IRQ_WRITE_ERROR = 4, 5, 6, 7

ERROR_MAP = 6
ERROR_STRAY = 7

MODE_OFFLINE, MODE_ONLINE, MODE_DIAG = 0, 1, 2
STATE_FATAL = 7

BLOCK_ID = 0x4F574D42

# Writable registers: offset, writable mask, reset value, locked
RW_REGISTERS = [
    (MODE, 0x3, 0x1, True),
    (IRQ_ENABLE, 0xFF, 0x0, False),
    (DIAG, 0x3F, 0x0, True),
    (SEED_LO, 0xFFFFFFFF, 0x0, True),
    (SEED_HI, 0xFFFFFFFF, 0x0, True),
    (BG_WORD0, 0xFFFFFFFF, 0x0, True),
    (BG_WORD1, 0xFFFFFFFF, 0x0, True),
    (BG_WORD2, 0xFF, 0x0, True),
    (GEOM_ROW, 0x1FFFF, 0x1FFFF, True),
    (GEOM_BANK, 0x3337F, 0x3337F, True),
    (PORT_WEIGHT, 0x707, 0x101, False),
    (SHARE, 0xFF, 0x0, True),
    (STORM, 0xFFFFFF, 0x0, True),
    (BITMAP_BASE, 0x301FFFF, 0x0, True),
]
for r in range(4):
    base = RANGE_BASE + 16 * r
    RW_REGISTERS += [
        (base + 0x0, 0x1FFFF, 0, True),
        (base + 0x4, 0x1FFFF, 0, True),
        (base + 0x8, 0x7F007F, 0, True),
        (base + 0xC, 0x3330333, 0, True),
    ]
for w in range(4):
    base = WINDOW_BASE + 16 * w
    RW_REGISTERS += [
        (base + 0x0, 0x31, 0, False),
        (base + 0x4, 0x1FFFF, 0, False),
        (base + 0x8, 0x1FFFF, 0, False),
    ]

# Reset map of the address map section: physical bit -> AXI bit
RESET_SELECTS = (
    [6 + c for c in range(7)]          # column
    + [17 + r for r in range(17)]      # row
    + [15, 16]                         # bank
    + [13, 14]                         # bank group
    + [34, 35]                         # rank
)
PHYS_BITS = 30
ROW_BITS = range(7, 24)
RANK_BITS = range(28, 30)


def map_words(selects):
    words = []
    for n in range(8):
        value = 0
        for k in range(4):
            bit = 4 * n + k
            if bit < PHYS_BITS:
                value |= selects[bit] << (8 * k)
        words.append(value)
    return words


RW_REGISTERS += [(MAP_BASE + 4 * n, 0x3F3F3F3F if n < 7 else 0x3F3F, w, True)
                 for n, w in enumerate(map_words(RESET_SELECTS))]

# Read-only registers served by the register block
RO_LOCAL = [ID, STATUS, STRAY_COUNT, VIOL_COUNT, VIOL_ADDR_LO, VIOL_ADDR_HI,
            WINDOW_STATUS]

# Failure map address set
FMAP_RANGES = [(0x0C0, 0x0DC), (0x0F0, 0x0F8), (0x200, 0x31C), (0x400, 0x5FC),
               (0x600, 0x67C), (0x1000, 0x2FFC), (0x4000, 0x5FFC)]

UNMAPPED = [0x01C, 0x03C, 0x0B0, 0x0BC, 0x0FC, 0x10C, 0x11C, 0x13C, 0x148,
            0x1FC, 0x320, 0x3FC, 0x680, 0x6FC, 0x700, 0x7FC, 0xA00, 0xFFC, 0x3000, 0x3FFC, 0x6000, 0xFFFC,
            0x002, 0x801, 0x0C3]


def in_fmap_set(offset):
    return offset % 4 == 0 and any(a <= offset <= b for a, b in FMAP_RANGES)


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
class RegsBench:
    def __init__(self, dut):
        self.dut = dut
        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        self.cycles = []
        self.fmap_delay = (0, 0)
        self.fmap_log = []
        self.fmap_memory = {}

    def idle_inputs(self):
        d = self.dut
        d.pstrb.value = 0
        d.pprot.value = 0
        d.prog_rd_addr.value = 0
        for name in ["seq_state", "seq_error", "seq_error_index", "seq_busy",
                     "seq_ev_done", "seq_ev_prog_error", "seq_ev_fatal",
                     "share_soft_reset_busy", "share_stray_count",
                     "share_ev_stray", "share_ev_outside",
                     "share_violation_count", "share_violation_addr",
                     "share_ev_violation", "share_drain_busy",
                     "share_windows_closed", "share_bist_outstanding",
                     "fmap_rd_ack", "fmap_rd_data",
                     "fmap_log_full", "fmap_bitmap_overflow",
                     "fmap_classify_busy", "fmap_ev_log_full",
                     "fmap_ev_write_error", "fmap_ev_bitmap_overflow"]:
            getattr(d, name).value = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 3200, unit="ps").start())
        self.idle_inputs()
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.fmap_responder())
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def monitor(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk)
            self.cycles.append(dict(
                rst_n=int(d.rst_n.value),
                start=int(d.seq_start.value),
                abort=int(d.seq_abort.value),
                soft_reset=int(d.share_soft_reset.value),
                bist_rst_n=int(d.bist_rst_n.value),
                classify=int(d.fmap_classify.value),
                commit=int(d.cfg_window_commit.value),
                changed=int(d.cfg_window_changed.value),
                new=int(d.cfg_window_new.value),
                windows=int(d.cfg_windows.value),
                pready=int(d.pready.value),
                access=int(d.psel.value) & int(d.penable.value),
                irq=int(d.irq.value),
            ))

    async def fmap_responder(self):
        # Acknowledges a held request after a random delay with a known word.
        # Inputs change 100 ps after the rising edge, once the flops settled.
        d = self.dut
        pending = None
        acked = False
        while True:
            await RisingEdge(d.clk)
            await Timer(100, unit="ps")
            if acked:
                d.fmap_rd_ack.value = 0
                d.fmap_rd_data.value = 0
                acked = False
                assert int(d.fmap_rd_req.value) == 0, "rd_req held after rd_ack"
                continue
            if int(d.rst_n.value) == 0 or int(d.fmap_rd_req.value) == 0:
                assert pending is None or int(d.rst_n.value) == 0, \
                    "rd_req dropped before rd_ack"
                pending = None
                continue
            address = int(d.fmap_rd_addr.value)
            if pending is None:
                pending = [address, random.randint(*self.fmap_delay), 0]
            assert address == pending[0], "rd_addr moved"
            if pending[2] < pending[1]:
                pending[2] += 1
                continue
            word = self.fmap_memory.setdefault(address, random.getrandbits(32))
            d.fmap_rd_data.value = word
            d.fmap_rd_ack.value = 1
            self.fmap_log.append((address, pending[1]))
            pending = None
            acked = True

    async def read(self, offset, error=False):
        return await self.apb.read(offset, error_expected=error)

    async def write(self, offset, value, error=False):
        await self.apb.write(offset, value, error_expected=error)

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def settle(self):
        # Past the edge that completes the last access
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    def mark(self):
        return len(self.cycles)

    def since(self, mark, key):
        return [c[key] for c in self.cycles[mark:]]


def unpack_windows(value):
    # window_t: valid, rank[1:0], row_first[16:0], row_last[16:0]; window 0 low
    windows = []
    for w in range(4):
        field = (value >> (37 * w)) & ((1 << 37) - 1)
        windows.append(dict(valid=field >> 36, rank=(field >> 34) & 3,
                            first=(field >> 17) & 0x1FFFF, last=field & 0x1FFFF))
    return windows


async def new_bench(dut):
    bench = RegsBench(dut)
    await bench.start()
    return bench


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_values(dut):
    """Every local register reads its reset value and reset holds the port"""
    bench = await new_bench(dut)

    assert await bench.read(ID) == BLOCK_ID
    for offset, mask, reset, _ in RW_REGISTERS:
        value = await bench.read(offset)
        assert value == reset, f"0x{offset:03x}: 0x{value:08x}, expected 0x{reset:08x}"
    for offset in [CTRL, WINDOW_COMMIT, STATUS, IRQ_STATUS, STRAY_COUNT,
                   VIOL_COUNT, VIOL_ADDR_LO, VIOL_ADDR_HI, WINDOW_STATUS]:
        assert await bench.read(offset) == 0, f"0x{offset:03x} not zero"

    assert int(dut.cfg_mode.value) == 1
    assert int(dut.cfg_weight_tm.value) == 1
    assert int(dut.cfg_weight_cpu.value) == 1
    assert int(dut.cfg_map.value) == sum(s << (6 * i) for i, s in enumerate(RESET_SELECTS))
    assert int(dut.cfg_windows.value) == 0

    # APB held off, irq and bist_rst_n low while rst_n is low
    await bench.write(IRQ_ENABLE, 0xFF)
    dut.fmap_ev_log_full.value = 1
    await bench.wait(1)
    dut.fmap_ev_log_full.value = 0
    await bench.wait(1)
    assert int(dut.irq.value) == 1
    dut.rst_n.value = 0
    dut.psel.value = 1
    dut.penable.value = 0
    dut.paddr.value = ID
    dut.pwrite.value = 0
    for cycle in range(4):
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 0, "pready high in reset"
        assert int(dut.irq.value) == 0, "irq high in reset"
        assert int(dut.bist_rst_n.value) == 0, "bist_rst_n high in reset"
        dut.penable.value = 1
    # Access phase runs into the first cycle after reset
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    waited = 0
    while True:
        await FallingEdge(dut.clk)
        if int(dut.pready.value):
            break
        waited += 1
        assert waited < 4, "access after reset never completed"
    assert int(dut.prdata.value) == BLOCK_ID
    assert int(dut.pslverr.value) == 0
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    await bench.wait(1)
    assert await bench.read(IRQ_STATUS) == 0
    assert await bench.read(IRQ_ENABLE) == 0


@cocotb.test()
async def test_first_transfer_after_reset(dut):
    """A transfer whose setup phase is the first cycle after reset has no wait state"""
    bench = await new_bench(dut)
    await bench.write(SHARE, 0x55)
    dut.rst_n.value = 0
    mark = bench.mark()
    task = cocotb.start_soon(bench.read(SHARE))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    assert await task == 0
    assert bench.since(mark, "access").count(1) == 1, "wait state after reset"
    await bench.write(SHARE, 0x66)
    assert await bench.read(SHARE) == 0x66


@cocotb.test()
async def test_read_write(dut):
    """Writable fields store exactly their bits and drive the configuration"""
    bench = await new_bench(dut)
    random.seed(11)

    expected = {}
    for offset, mask, reset, _ in RW_REGISTERS:
        value = random.getrandbits(32)
        if offset == MODE:
            value = (value & ~3) | random.choice([0, 1, 2])
        if offset == PORT_WEIGHT:
            value = (value & ~0x707) | random.randint(1, 4) | (random.randint(1, 4) << 8)
        if MAP_BASE <= offset < MAP_BASE + 32:
            continue
        await bench.write(offset, value)
        expected[offset] = value & mask
    for offset, value in expected.items():
        got = await bench.read(offset)
        assert got == value, f"0x{offset:03x}: 0x{got:08x}, expected 0x{value:08x}"

    # Configuration outputs
    assert int(dut.cfg_mode.value) == expected[MODE]
    assert int(dut.cfg_seed.value) == expected[SEED_LO] | (expected[SEED_HI] << 32)
    bg = expected[BG_WORD0] | (expected[BG_WORD1] << 32) | (expected[BG_WORD2] << 64)
    assert int(dut.cfg_bg_word.value) == bg
    assert int(dut.cfg_diag_index.value) == expected[DIAG]
    assert int(dut.cfg_share.value) == expected[SHARE]
    assert int(dut.cfg_weight_tm.value) == expected[PORT_WEIGHT] & 7
    assert int(dut.cfg_weight_cpu.value) == (expected[PORT_WEIGHT] >> 8) & 7
    storm = expected[STORM]
    assert int(dut.cfg_lane_threshold.value) == storm & 0xFF
    assert int(dut.cfg_row_threshold.value) == (storm >> 8) & 0xFF
    assert int(dut.cfg_col_threshold.value) == (storm >> 16) & 0xFF
    assert int(dut.cfg_bitmap_row_first.value) == expected[BITMAP_BASE] & 0x1FFFF
    assert int(dut.cfg_bitmap_rank.value) == (expected[BITMAP_BASE] >> 24) & 3

    # geometry_t: rank, bg, ba, row, col from the top
    g = expected[GEOM_BANK]
    geometry = (((g >> 16) & 3) << 28 | ((g >> 12) & 3) << 26 | ((g >> 8) & 3) << 24
                | expected[GEOM_ROW] << 7 | (g & 0x7F))
    assert int(dut.cfg_geometry.value) == geometry

    # range_t: first phys above last phys, range 0 low
    ranges = int(dut.cfg_ranges.value)
    for r in range(4):
        base = RANGE_BASE + 16 * r
        bank = expected[base + 0xC]
        col = expected[base + 0x8]
        first = ((bank & 3) << 28 | ((bank >> 4) & 3) << 26 | ((bank >> 8) & 3) << 24
                 | expected[base] << 7 | (col & 0x7F))
        last = (((bank >> 16) & 3) << 28 | ((bank >> 20) & 3) << 26
                | ((bank >> 24) & 3) << 24 | expected[base + 4] << 7 | ((col >> 16) & 0x7F))
        field = (ranges >> (60 * r)) & ((1 << 60) - 1)
        assert field == (first << 30) | last, f"range {r}"

    # Map selects
    selects = list(RESET_SELECTS)
    random.shuffle(selects)
    for n, word in enumerate(map_words(selects)):
        await bench.write(MAP_BASE + 4 * n, word | 0xC0C0C0C0)
    for n, word in enumerate(map_words(selects)):
        assert await bench.read(MAP_BASE + 4 * n) == word
    assert int(dut.cfg_map.value) == sum(s << (6 * i) for i, s in enumerate(selects))

    # Read-only registers keep their values
    for offset in RO_LOCAL:
        before = await bench.read(offset)
        await bench.write(offset, 0xFFFFFFFF, error=True)
        assert await bench.read(offset) == before


@cocotb.test()
async def test_status_sources(dut):
    """STATUS, WINDOW_STATUS and the share counters come from the unit ports"""
    bench = await new_bench(dut)
    random.seed(12)
    for _ in range(20):
        state = random.randint(0, 8)
        busy = int(state in (1, 2, 3, 8))
        error = random.randint(0, 9)
        index = random.randint(0, 63)
        bits = {name: random.randint(0, 1) for name in
                ["share_soft_reset_busy", "fmap_log_full", "fmap_bitmap_overflow",
                 "share_drain_busy", "fmap_classify_busy"]}
        dut.seq_state.value = state
        dut.seq_busy.value = busy
        dut.seq_error.value = error
        dut.seq_error_index.value = index
        for name, value in bits.items():
            getattr(dut, name).value = value
        closed = random.getrandbits(4)
        dut.share_windows_closed.value = closed
        stray = random.getrandbits(32)
        viol = random.getrandbits(32)
        viol_addr = random.getrandbits(40)
        dut.share_stray_count.value = stray
        dut.share_violation_count.value = viol
        dut.share_violation_addr.value = viol_addr
        await bench.wait(1)
        expected = (state | busy << 4 | bits["share_soft_reset_busy"] << 5
                    | bits["fmap_log_full"] << 6 | bits["fmap_bitmap_overflow"] << 7
                    | error << 8 | index << 16 | bits["share_drain_busy"] << 22
                    | bits["fmap_classify_busy"] << 23)
        assert await bench.read(STATUS) == expected
        assert await bench.read(STRAY_COUNT) == stray
        assert await bench.read(VIOL_COUNT) == viol
        # VIOL_ADDR is captured at a violation event only
        assert await bench.read(VIOL_ADDR_LO) == 0
        assert await bench.read(VIOL_ADDR_HI) == 0
        assert await bench.read(WINDOW_STATUS) == closed << 4 | bits["share_drain_busy"] << 8


@cocotb.test()
async def test_pslverr(dut):
    """Every PSLVERR case of the access rules, and no effect on error"""
    bench = await new_bench(dut)

    # Address not in the register map
    for offset in UNMAPPED:
        await bench.read(offset, error=True)
        await bench.write(offset, 0xFFFFFFFF, error=True)

    # Read-only registers, local and in the failure map set
    for offset in RO_LOCAL + [0x0C0, 0x0DC, 0x0F4, 0x200, 0x600, 0x1000, 0x4000, 0x5FFC]:
        await bench.write(offset, 0, error=True)
    assert not bench.fmap_log, "a write reached the failure map"

    # MODE 3 refused, others accepted
    await bench.write(MODE, 3, error=True)
    assert await bench.read(MODE) == 1
    await bench.write(MODE, 0xFFFFFFF2)
    assert await bench.read(MODE) == 2

    # Port weights 0 and above 4
    for tm, cpu in [(0, 1), (1, 0), (5, 1), (1, 5), (7, 7), (0, 0)]:
        await bench.write(PORT_WEIGHT, tm | cpu << 8, error=True)
        assert await bench.read(PORT_WEIGHT) == 0x101
    await bench.write(PORT_WEIGHT, 4 | 3 << 8)
    assert await bench.read(PORT_WEIGHT) == 0x304

    # START while busy or while a soft reset waits
    dut.seq_busy.value = 1
    dut.seq_state.value = 2
    mark = bench.mark()
    await bench.write(CTRL, START, error=True)
    await bench.write(CTRL, START | ABORT, error=True)
    dut.seq_busy.value = 0
    dut.seq_state.value = 4
    dut.share_soft_reset_busy.value = 1
    await bench.write(CTRL, START, error=True)
    await bench.write(CTRL, START | CLASSIFY, error=True)
    await bench.wait(2)
    assert sum(bench.since(mark, "start")) == 0
    assert sum(bench.since(mark, "abort")) == 0
    assert sum(bench.since(mark, "classify")) == 0
    dut.share_soft_reset_busy.value = 0

    # CLASSIFY while busy or while the classifier runs, then once when free
    dut.seq_busy.value = 1
    dut.seq_state.value = 2
    mark = bench.mark()
    await bench.write(CTRL, CLASSIFY, error=True)
    dut.seq_busy.value = 0
    dut.seq_state.value = 4
    dut.fmap_classify_busy.value = 1
    await bench.write(CTRL, CLASSIFY, error=True)
    await bench.write(CTRL, CLASSIFY | ABORT, error=True)
    await bench.wait(2)
    assert sum(bench.since(mark, "classify")) == 0, "CLASSIFY passed while busy"
    dut.fmap_classify_busy.value = 0
    await bench.write(CTRL, CLASSIFY)
    await bench.wait(2)
    assert bench.since(mark, "classify").count(1) == 1, "CLASSIFY refused while free"

    # START in online and diagnostic mode is refused with SHARE 0 and
    # accepted otherwise
    for mode in (MODE_ONLINE, MODE_DIAG):
        await bench.write(MODE, mode)
        await bench.write(SHARE, 0)
        mark = bench.mark()
        await bench.write(CTRL, START, error=True)
        await bench.wait(2)
        assert sum(bench.since(mark, "start")) == 0, f"START with SHARE 0 in mode {mode}"
        await bench.write(SHARE, 1)
        await bench.write(CTRL, START)
        await bench.wait(2)
        assert bench.since(mark, "start").count(1) == 1, f"START refused in mode {mode}"
    await bench.write(SHARE, 0)

    # START while STATE is fatal, also when offline and not busy
    await bench.write(MODE, MODE_OFFLINE)
    dut.seq_state.value = STATE_FATAL
    mark = bench.mark()
    await bench.write(CTRL, START, error=True)
    await bench.wait(2)
    assert sum(bench.since(mark, "start")) == 0, "START passed while fatal"
    await bench.write(CTRL, ABORT)
    dut.seq_state.value = 4

    # MAP while a window of the active set is valid, shadow windows do not
    # count. Pending and held windows are covered by test_map_mode_locks.
    words = map_words(RESET_SELECTS)
    await bench.write(WINDOW_BASE + 16 * 2, 1 | 2 << 4)
    await bench.write(MAP_BASE + 4, words[1] ^ 0x01)
    assert await bench.read(MAP_BASE + 4) == words[1] ^ 0x01
    await bench.write(MAP_BASE + 4, words[1])
    await bench.write(WINDOW_COMMIT, 0)
    for n in range(8):
        await bench.write(MAP_BASE + 4 * n, words[n] ^ 0x01, error=True)
        assert await bench.read(MAP_BASE + 4 * n) == words[n], f"MAP{n} written"
    await bench.write(WINDOW_BASE + 16 * 2, 0)
    await bench.write(WINDOW_COMMIT, 0)
    await bench.write(MAP_BASE + 4, words[1] ^ 0x01)
    assert await bench.read(MAP_BASE + 4) == words[1] ^ 0x01
    await bench.write(MAP_BASE + 4, words[1])

    # The same commands pass once idle and offline
    mark = bench.mark()
    await bench.write(CTRL, START)
    await bench.wait(2)
    assert sum(bench.since(mark, "start")) == 1


@cocotb.test()
async def test_locked_while_busy(dut):
    """Locked registers refuse writes while STATUS.BUSY is set"""
    bench = await new_bench(dut)
    random.seed(13)
    for i in range(64):
        await bench.write(PROG_BASE + 8 * i, random.getrandbits(32))
    for state in (1, 2, 3, 8):
        dut.seq_state.value = state
        dut.seq_busy.value = 1
        await bench.wait(1)
        for offset, mask, reset, locked in RW_REGISTERS:
            before = await bench.read(offset)
            value = random.getrandbits(32)
            if offset == PORT_WEIGHT:
                value = random.randint(1, 4) | random.randint(1, 4) << 8
            if locked:
                await bench.write(offset, value, error=True)
                assert await bench.read(offset) == before, f"0x{offset:03x} changed"
            else:
                await bench.write(offset, value)
                assert await bench.read(offset) == value & mask
        for i in (0, 17, 63):
            before = await bench.read(PROG_BASE + 8 * i)
            await bench.write(PROG_BASE + 8 * i, ~before & 0xFFFFFFFF, error=True)
            assert await bench.read(PROG_BASE + 8 * i) == before
    dut.seq_busy.value = 0
    dut.seq_state.value = 4
    await bench.wait(1)
    await bench.write(SEED_LO, 0x1234)
    assert await bench.read(SEED_LO) == 0x1234


@cocotb.test()
async def test_map_check(dut):
    """START is refused with ERROR=MAP and IRQ MAP_ERROR for each rule"""
    bench = await new_bench(dut)
    await bench.write(MODE, MODE_OFFLINE)
    await bench.write(IRQ_ENABLE, 1 << IRQ_MAP_ERROR)

    def broken(kind):
        selects = list(RESET_SELECTS)
        if kind == "below 6":
            selects[0] = 5
        elif kind == "above 39":
            selects[3] = 40
        elif kind == "zero":
            selects[6] = 0
        elif kind == "equal":
            selects[1] = selects[20]
        elif kind == "equal bank":
            selects[24] = selects[26]
        elif kind == "row below 12":
            selects[2], selects[7] = selects[7], selects[2]
        elif kind == "rank below 12":
            selects[4], selects[29] = selects[29], selects[4]
        elif kind == "top row below 12":
            selects[0], selects[23] = selects[23], selects[0]
        return selects

    async def load(selects):
        for n, word in enumerate(map_words(selects)):
            await bench.write(MAP_BASE + 4 * n, word)

    for kind in ["below 6", "above 39", "zero", "equal", "equal bank",
                 "row below 12", "rank below 12", "top row below 12"]:
        await load(broken(kind))
        mark = bench.mark()
        await bench.write(CTRL, START)
        await bench.wait(3)
        assert sum(bench.since(mark, "start")) == 0, f"{kind}: START passed"
        status = await bench.read(STATUS)
        assert (status >> 8) & 0xF == ERROR_MAP, f"{kind}: ERROR {status >> 8 & 0xF}"
        assert (await bench.read(IRQ_STATUS)) >> IRQ_MAP_ERROR & 1, f"{kind}: no IRQ"
        assert int(dut.irq.value) == 1
        await bench.write(IRQ_STATUS, 1 << IRQ_MAP_ERROR)
        assert await bench.read(IRQ_STATUS) == 0
        assert int(dut.irq.value) == 0

    # Legal maps at the limits pass and clear the error
    legal = list(RESET_SELECTS)
    legal[0], legal[24] = legal[24], legal[0]          # bank bit at AXI 6
    legal[29] = 39                                     # rank bit at the top
    legal[6], legal[7] = 17, 12                        # row bit at AXI 12
    assert len(set(legal)) == PHYS_BITS
    await load(legal)
    mark = bench.mark()
    await bench.write(CTRL, START)
    await bench.wait(3)
    assert bench.since(mark, "start").count(1) == 1
    assert (await bench.read(STATUS) >> 8) & 0xF == 0
    assert await bench.read(IRQ_STATUS) == 0

    # A soft reset also clears a map error
    await load(broken("equal"))
    await bench.write(CTRL, START)
    assert (await bench.read(STATUS) >> 8) & 0xF == ERROR_MAP
    await bench.write(CTRL, SOFT_RESET)
    assert (await bench.read(STATUS) >> 8) & 0xF == 0


@cocotb.test()
async def test_error_latest(dut):
    """STATUS.ERROR shows a fatal error that follows a refused START"""
    bench = await new_bench(dut)
    await bench.write(MODE, MODE_OFFLINE)
    selects = list(RESET_SELECTS)
    selects[1] = selects[20]
    for n, word in enumerate(map_words(selects)):
        await bench.write(MAP_BASE + 4 * n, word)
    await bench.write(CTRL, START)
    assert await bench.read(STATUS) == ERROR_MAP << 8

    # A stray response makes the sequencer fatal
    await FallingEdge(dut.clk)
    dut.seq_state.value = STATE_FATAL
    dut.seq_error.value = ERROR_STRAY
    dut.seq_ev_fatal.value = 1
    statuses = []
    task = cocotb.start_soon(bench.read(STATUS))
    await FallingEdge(dut.clk)
    dut.seq_ev_fatal.value = 0
    statuses.append(await task)
    statuses.append(await bench.read(STATUS))
    assert all(status == STATE_FATAL | ERROR_STRAY << 8 for status in statuses), \
        " ".join(f"0x{status:x}" for status in statuses)


@cocotb.test()
async def test_registered_response(dut):
    """prdata and pslverr hold while paddr moves in the access phase"""
    bench = await new_bench(dut)
    await bench.write(SEED_LO, 0x600DF00D)
    for first, second in [(ID, 0x01C), (0x01C, ID), (SEED_LO, SEED_HI), (ID, 0x0C0)]:
        await FallingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = first
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        await Timer(100, unit="ps")
        assert int(dut.pready.value) == 1
        data, error = int(dut.prdata.value), int(dut.pslverr.value)
        dut.paddr.value = second
        await Timer(200, unit="ps")
        assert int(dut.prdata.value) == data, f"0x{first:03x}: prdata follows paddr"
        assert int(dut.pslverr.value) == error, f"0x{first:03x}: pslverr follows paddr"
        dut.paddr.value = first
        await FallingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
    assert await bench.read(SEED_LO) == 0x600DF00D


@cocotb.test()
async def test_program_store(dut):
    """Program words written over APB read back over APB and the program port"""
    bench = await new_bench(dut)
    random.seed(14)
    program = [random.getrandbits(64) for _ in range(64)]
    order = list(range(64))
    random.shuffle(order)
    for i in order:
        await bench.write(PROG_BASE + 8 * i + 4, program[i] >> 32)
        await bench.write(PROG_BASE + 8 * i, program[i] & 0xFFFFFFFF)
    for i in range(64):
        assert await bench.read(PROG_BASE + 8 * i) == program[i] & 0xFFFFFFFF
        assert await bench.read(PROG_BASE + 8 * i + 4) == program[i] >> 32

    # Port: data for the address of one edge appears after that edge
    addresses = [random.randint(0, 63) for _ in range(200)]
    previous = None
    for address in addresses:
        await FallingEdge(dut.clk)
        if previous is not None:
            assert int(dut.prog_rd_data.value) == program[previous], f"word {previous}"
        dut.prog_rd_addr.value = address
        previous = address
    await FallingEdge(dut.clk)
    assert int(dut.prog_rd_data.value) == program[previous]


@cocotb.test()
async def test_window_commit(dut):
    """Shadow windows become active together, with one commit pulse"""
    bench = await new_bench(dut)
    random.seed(15)
    dut.seq_busy.value = 1
    dut.seq_state.value = 2
    active = [dict(valid=0, rank=0, first=0, last=0) for _ in range(4)]
    for round_index in range(6):
        shadow = [dict(valid=random.randint(0, 1), rank=random.randint(0, 3),
                       first=random.getrandbits(17), last=random.getrandbits(17))
                  for _ in range(4)]
        mark = bench.mark()
        for w, window in enumerate(shadow):
            base = WINDOW_BASE + 16 * w
            await bench.write(base, window["valid"] | window["rank"] << 4 | 0xFFFFFFC0)
            await bench.write(base + 4, window["first"])
            await bench.write(base + 8, window["last"])
        for w, window in enumerate(shadow):
            base = WINDOW_BASE + 16 * w
            assert await bench.read(base) == window["valid"] | window["rank"] << 4
            assert await bench.read(base + 4) == window["first"]
            assert await bench.read(base + 8) == window["last"]
        assert unpack_windows(int(dut.cfg_windows.value)) == active, "shadow leaked"
        assert sum(bench.since(mark, "commit")) == 0

        await bench.write(WINDOW_COMMIT, random.getrandbits(32))
        await bench.wait(2)
        seen = [unpack_windows(c["windows"]) for c in bench.cycles[mark:]]
        commits = bench.since(mark, "commit")
        assert commits.count(1) == 1, "commit pulse count"
        edge = commits.index(1)
        assert all(s == active for s in seen[:edge + 1]), "windows moved before the pulse ended"
        assert all(s == shadow for s in seen[edge + 1:]), "windows not all new after the pulse"
        active = shadow
        valid_bits = sum(w["valid"] << i for i, w in enumerate(active))
        assert await bench.read(WINDOW_STATUS) & 0xF == valid_bits
        assert await bench.read(WINDOW_COMMIT) == 0


@cocotb.test()
async def test_fmap_forwarding(dut):
    """Reads in the failure map set wait for rd_ack and return rd_data"""
    bench = await new_bench(dut)
    random.seed(16)
    bench.fmap_delay = (0, 7)
    addresses = []
    for low, high in FMAP_RANGES:
        addresses += [low, high]
        addresses += [random.randrange(low, high + 4, 4) for _ in range(6)]
    random.shuffle(addresses)
    for address in addresses:
        mark = bench.mark()
        bench.fmap_log.clear()
        value = await bench.read(address)
        assert bench.fmap_log and bench.fmap_log[-1][0] == address
        delay = bench.fmap_log[-1][1]
        assert value == bench.fmap_memory[address]
        # setup, access cycles waiting for the ack, then the ack cycle
        assert bench.since(mark, "pready").count(1) == 1
        assert len(bench.fmap_log) == 1

    # Local reads never reach the failure map
    bench.fmap_log.clear()
    for offset in [ID, STATUS, STRAY_COUNT, VIOL_ADDR_HI, WINDOW_STATUS, PROG_BASE]:
        await bench.read(offset)
    assert not bench.fmap_log


@cocotb.test()
async def test_commands(dut):
    """CTRL pulses, soft reset timing and ABORT only while busy"""
    bench = await new_bench(dut)

    mark = bench.mark()
    await bench.write(CTRL, SOFT_RESET)
    await bench.wait(3)
    soft = bench.since(mark, "soft_reset")
    rst = bench.since(mark, "bist_rst_n")
    assert soft.count(1) == 1
    assert rst.count(0) == 1
    assert soft.index(1) == rst.index(0), "bist_rst_n and soft_reset not together"

    mark = bench.mark()
    await bench.write(CTRL, CLASSIFY)
    await bench.wait(2)
    assert bench.since(mark, "classify").count(1) == 1

    # ABORT while not busy has no effect
    mark = bench.mark()
    await bench.write(CTRL, ABORT)
    await bench.wait(2)
    assert sum(bench.since(mark, "abort")) == 0

    dut.seq_busy.value = 1
    dut.seq_state.value = 2
    mark = bench.mark()
    await bench.write(CTRL, ABORT)
    await bench.wait(2)
    assert bench.since(mark, "abort").count(1) == 1

    # SOFT_RESET while busy resets, the START of the same write is refused
    mark = bench.mark()
    await bench.write(CTRL, SOFT_RESET | START, error=True)
    await bench.wait(2)
    assert sum(bench.since(mark, "soft_reset")) == 0
    await bench.write(CTRL, SOFT_RESET)
    await bench.wait(2)
    assert bench.since(mark, "soft_reset").count(1) == 1
    dut.seq_busy.value = 0
    dut.seq_state.value = 0

    # START pulse
    await bench.write(MODE, MODE_OFFLINE)
    mark = bench.mark()
    await bench.write(CTRL, START)
    await bench.wait(2)
    assert bench.since(mark, "start").count(1) == 1

    # SOFT_RESET with START when idle resets and drops the START
    mark = bench.mark()
    await bench.write(CTRL, SOFT_RESET | START)
    await bench.wait(2)
    assert sum(bench.since(mark, "start")) == 0
    assert bench.since(mark, "soft_reset").count(1) == 1


@cocotb.test()
async def test_irq(dut):
    """IRQ_STATUS bits set by events, cleared by W1C, irq is the masked OR"""
    bench = await new_bench(dut)
    random.seed(17)
    sources = {
        IRQ_DONE: "seq_ev_done",
        IRQ_PROG_ERROR: "seq_ev_prog_error",
        IRQ_FATAL: "seq_ev_fatal",
        IRQ_LOG_FULL: "fmap_ev_log_full",
        IRQ_VIOLATION: "share_ev_violation",
        IRQ_BITMAP_OVF: "fmap_ev_bitmap_overflow",
        IRQ_WRITE_ERROR: "fmap_ev_write_error",
    }

    async def pulse(name):
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0

    for bit, name in sources.items():
        await pulse(name)
        assert await bench.read(IRQ_STATUS) == 1 << bit, name
        assert int(dut.irq.value) == 0, "irq without enable"
        await bench.write(IRQ_ENABLE, 1 << bit)
        await bench.settle()
        assert int(dut.irq.value) == 1
        await bench.write(IRQ_ENABLE, 0xFF & ~(1 << bit))
        await bench.settle()
        assert int(dut.irq.value) == 0
        await bench.write(IRQ_STATUS, 0xFF & ~(1 << bit))
        assert await bench.read(IRQ_STATUS) == 1 << bit, "W1C cleared a zero bit"
        await bench.write(IRQ_STATUS, 1 << bit)
        assert await bench.read(IRQ_STATUS) == 0
        await bench.write(IRQ_ENABLE, 0)

    # Random events against a model of the level
    enable = random.getrandbits(8)
    await bench.write(IRQ_ENABLE, enable)
    status = 0
    for _ in range(40):
        bit = random.choice(list(sources))
        await pulse(sources[bit])
        status |= 1 << bit
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == int(bool(status & enable))
        if random.random() < 0.4:
            clear = random.getrandbits(8)
            await bench.write(IRQ_STATUS, clear)
            status &= ~clear
            assert await bench.read(IRQ_STATUS) == status
            assert int(dut.irq.value) == int(bool(status & enable))

    # An event in the cycle of its clear keeps the bit
    await bench.write(IRQ_STATUS, 0xFF)
    await bench.settle()
    task = cocotb.start_soon(bench.write(IRQ_STATUS, 1 << IRQ_DONE))
    while not (int(dut.psel.value) and int(dut.penable.value)):
        await FallingEdge(dut.clk)
    dut.seq_ev_done.value = 1
    await FallingEdge(dut.clk)
    dut.seq_ev_done.value = 0
    await task
    assert await bench.read(IRQ_STATUS) == 1 << IRQ_DONE


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A block reset during a held failure map read drops the request"""
    bench = await new_bench(dut)
    bench.fmap_delay = (50, 50)
    await bench.write(SEED_LO, 0xABCD)
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.paddr.value = 0x0C0
    dut.pwrite.value = 0
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 0
        assert int(dut.fmap_rd_req.value) == 1
    dut.rst_n.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.fmap_rd_req.value) == 0
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert await bench.read(SEED_LO) == 0
    assert await bench.read(MODE) == 1


# -----------------------------------------------------------------------------
# Window sets, locks and violation address
# -----------------------------------------------------------------------------
NO_WINDOW = dict(valid=0, rank=0, first=0, last=0)


def window(rank, first, last, valid=1):
    return dict(valid=valid, rank=rank, first=first, last=last)


def changed_mask(old, new):
    # A window changes when it was valid and any field differs
    return sum(1 << w for w in range(4) if old[w]["valid"] and old[w] != new[w])


def new_mask(old, new):
    changed = changed_mask(old, new)
    return sum(1 << w for w in range(4)
               if new[w]["valid"] and (not old[w]["valid"] or changed >> w & 1))


async def write_shadow(bench, windows):
    for w, item in enumerate(windows):
        base = WINDOW_BASE + 16 * w
        await bench.write(base, item["valid"] | item["rank"] << 4)
        await bench.write(base + 4, item["first"])
        await bench.write(base + 8, item["last"])


def active(dut):
    return unpack_windows(int(dut.cfg_windows.value))


async def release_and_expect(bench, name, value, old, new):
    """Drives a blocking input to its free value at a falling edge. The
    pending set is taken in that cycle, announced by the pulse and both masks
    in the next, and active in the one after."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    getattr(dut, name).value = value
    await RisingEdge(dut.clk)
    await Timer(1, unit="ps")
    assert int(dut.cfg_window_commit.value) == 1, "no pulse after the release"
    assert active(dut) == old, "set active with its pulse"
    assert int(dut.cfg_window_changed.value) == changed_mask(old, new)
    assert int(dut.cfg_window_new.value) == new_mask(old, new)
    await RisingEdge(dut.clk)
    await Timer(1, unit="ps")
    assert active(dut) == new, "pending set not active after its pulse"
    assert int(dut.cfg_window_commit.value) == 0, "pulse longer than a cycle"
    assert int(dut.cfg_window_changed.value) == 0 and int(dut.cfg_window_new.value) == 0


async def commit_now(bench, old, new):
    """A commit with nothing blocking: announced in the cycle after the write
    and active in the second cycle after it."""
    mark = bench.mark()
    await bench.write(WINDOW_COMMIT, 0)
    await bench.wait(3)
    pulses = bench.since(mark, "commit")
    assert pulses.count(1) == 1, "commit pulse count"
    edge = pulses.index(1)
    completed = [n for n, c in enumerate(bench.cycles[mark:]) if c["access"] and c["pready"]]
    assert edge == completed[-1] + 1, "pulse not in the cycle after the access phase"
    cycle = bench.cycles[mark + edge]
    assert unpack_windows(cycle["windows"]) == old
    assert unpack_windows(bench.cycles[mark + edge + 1]["windows"]) == new
    assert cycle["changed"] == changed_mask(old, new)
    assert cycle["new"] == new_mask(old, new)


@cocotb.test()
async def test_window_pending(dut):
    """A commit waits as the pending set while a drain runs or a window it
    changes is held, takes the shadow at its write and is replaced by a later
    commit"""
    bench = await new_bench(dut)
    set_a = [window(0, 10, 20), window(1, 0, 5), NO_WINDOW, NO_WINDOW]
    await write_shadow(bench, set_a)
    await commit_now(bench, [NO_WINDOW] * 4, set_a)

    # Held by a drain, later shadow writes do not reach it
    dut.share_drain_busy.value = 1
    set_b = [window(0, 10, 30), window(1, 0, 5), window(2, 7, 7), NO_WINDOW]
    await write_shadow(bench, set_b)
    mark = bench.mark()
    await bench.write(WINDOW_COMMIT, 0)
    set_c = [window(3, 1, 2), NO_WINDOW, NO_WINDOW, window(1, 9, 9)]
    await write_shadow(bench, set_c)
    await bench.wait(5)
    assert sum(bench.since(mark, "commit")) == 0, "pulse during a drain"
    assert active(dut) == set_a
    assert await bench.read(WINDOW_STATUS) == 0b0011 | 1 << 8 | 1 << 9
    assert (await bench.read(STATUS)) >> 22 & 1 == 1
    await release_and_expect(bench, "share_drain_busy", 0, set_a, set_b)
    assert await bench.read(WINDOW_STATUS) == 0b0111
    assert await bench.read(WINDOW_BASE) == 1 | 3 << 4, "shadow lost its later writes"

    # Held by a held window that the set changes
    old = set_b
    dut.share_windows_closed.value = 0b0001
    await write_shadow(bench, [window(0, 10, 40)] + old[1:])
    mark = bench.mark()
    await bench.write(WINDOW_COMMIT, 0)
    await bench.wait(5)
    assert sum(bench.since(mark, "commit")) == 0, "pulse over a held window"
    assert await bench.read(WINDOW_STATUS) == 0b0111 | 0b0001 << 4 | 1 << 9
    await release_and_expect(bench, "share_windows_closed", 0, old,
                             [window(0, 10, 40)] + old[1:])
    old = [window(0, 10, 40)] + old[1:]

    # A hold on a window the set leaves alone does not block it
    dut.share_windows_closed.value = 0b0001
    new = old[:3] + [window(2, 50, 60)]
    await write_shadow(bench, new)
    await commit_now(bench, old, new)
    dut.share_windows_closed.value = 0
    old = new

    # A later commit replaces the pending set, one pulse for both
    dut.share_drain_busy.value = 1
    first = [NO_WINDOW] + old[1:]
    await write_shadow(bench, first)
    mark = bench.mark()
    await bench.write(WINDOW_COMMIT, 0)
    second = [window(1, 100, 200)] + old[1:3] + [NO_WINDOW]
    await write_shadow(bench, second)
    await bench.write(WINDOW_COMMIT, 0)
    await bench.wait(3)
    assert await bench.read(WINDOW_STATUS) >> 9 & 1 == 1
    await release_and_expect(bench, "share_drain_busy", 0, old, second)
    await bench.wait(3)
    assert bench.since(mark, "commit").count(1) == 1, "replaced set also activated"
    assert await bench.read(WINDOW_STATUS) >> 9 & 1 == 0

    # A block reset clears every set
    await bench.reset()
    assert active(dut) == [NO_WINDOW] * 4
    assert await bench.read(WINDOW_STATUS) == 0
    assert await bench.read(WINDOW_BASE) == 0


@cocotb.test()
async def test_commit_map_check(dut):
    """A commit with a valid shadow window under a failing map is refused with
    PSLVERR and IRQ MAP_ERROR and changes nothing"""
    bench = await new_bench(dut)
    words = map_words(RESET_SELECTS)
    set_a = [window(0, 0, 100)] + [NO_WINDOW] * 3

    # Column bit 0 on AXI bit 5, below the lowest legal select
    await bench.write(MAP_BASE, words[0] & ~0x3F | 5)
    await write_shadow(bench, set_a)
    mark = bench.mark()
    await bench.write(WINDOW_COMMIT, 0, error=True)
    await bench.wait(3)
    assert sum(bench.since(mark, "commit")) == 0
    assert active(dut) == [NO_WINDOW] * 4
    assert await bench.read(WINDOW_STATUS) == 0, "refused commit left a pending set"
    assert await bench.read(IRQ_STATUS) == 1 << IRQ_MAP_ERROR
    assert (await bench.read(STATUS)) >> 8 & 0xF == 0, "refused commit set STATUS.ERROR"

    # Refused while draining as well, and the pending set is not replaced
    await bench.write(IRQ_STATUS, 0xFF)
    dut.share_drain_busy.value = 1
    await bench.write(WINDOW_COMMIT, 0, error=True)
    await bench.wait(2)
    assert await bench.read(WINDOW_STATUS) == 1 << 8
    assert await bench.read(IRQ_STATUS) == 1 << IRQ_MAP_ERROR
    await bench.write(IRQ_STATUS, 0xFF)
    dut.share_drain_busy.value = 0

    # No valid shadow window: accepted under the same map
    await write_shadow(bench, [window(0, 0, 100, valid=0)] + [NO_WINDOW] * 3)
    await commit_now(bench, [NO_WINDOW] * 4, [window(0, 0, 100, valid=0)] + [NO_WINDOW] * 3)
    assert await bench.read(IRQ_STATUS) == 0

    # Legal map again: the valid set commits
    await bench.write(MAP_BASE, words[0])
    await write_shadow(bench, set_a)
    await commit_now(bench, [window(0, 0, 100, valid=0)] + [NO_WINDOW] * 3, set_a)
    assert await bench.read(IRQ_STATUS) == 0


@cocotb.test()
async def test_map_mode_locks(dut):
    """MAP is locked by valid active or pending windows and by held windows,
    MODE by a soft reset in progress and by outstanding BIST requests"""
    bench = await new_bench(dut)
    words = map_words(RESET_SELECTS)
    probe = words[2] ^ 0x01

    async def map_open(expected):
        await bench.write(MAP_BASE + 8, probe, error=not expected)
        value = await bench.read(MAP_BASE + 8)
        assert value == (probe if expected else words[2])
        if expected:
            await bench.write(MAP_BASE + 8, words[2])

    await map_open(True)

    # Pending set with a valid window
    dut.share_drain_busy.value = 1
    set_a = [NO_WINDOW, window(2, 3, 4), NO_WINDOW, NO_WINDOW]
    await write_shadow(bench, set_a)
    await bench.write(WINDOW_COMMIT, 0)
    assert await bench.read(WINDOW_STATUS) == 1 << 8 | 1 << 9
    await map_open(False)

    # A pending set without a valid window does not lock it
    await write_shadow(bench, [NO_WINDOW] * 4)
    await bench.write(WINDOW_COMMIT, 0)
    await map_open(True)

    # Active set with a valid window
    await write_shadow(bench, set_a)
    await bench.write(WINDOW_COMMIT, 0)
    await release_and_expect(bench, "share_drain_busy", 0, [NO_WINDOW] * 4, set_a)
    await map_open(False)

    # Held window only
    await write_shadow(bench, [NO_WINDOW] * 4)
    dut.share_windows_closed.value = 0b0100
    await commit_now(bench, set_a, [NO_WINDOW] * 4)
    await map_open(False)
    dut.share_windows_closed.value = 0
    await bench.wait(1)
    await map_open(True)

    # MODE
    for name in ("share_soft_reset_busy", "share_bist_outstanding"):
        getattr(dut, name).value = 1
        await bench.wait(1)
        await bench.write(MODE, MODE_DIAG, error=True)
        assert await bench.read(MODE) == MODE_ONLINE, name
        getattr(dut, name).value = 0
        await bench.wait(1)
    await bench.write(MODE, MODE_DIAG)
    assert await bench.read(MODE) == MODE_DIAG


@cocotb.test()
async def test_violation_address(dut):
    """VIOL_ADDR takes the refused address only when IRQ VIOLATION was clear"""
    bench = await new_bench(dut)
    addresses = [0x12_3456_7890, 0xAB_CDEF_0123, 0x00_0000_4040, 0xFF_FFFF_FFC0]

    async def violation(address):
        await FallingEdge(dut.clk)
        dut.share_violation_addr.value = address
        dut.share_ev_violation.value = 1
        await FallingEdge(dut.clk)
        dut.share_ev_violation.value = 0
        dut.share_violation_addr.value = address ^ 0xFF_FFFF_FFFF

    async def viol_addr():
        return await bench.read(VIOL_ADDR_HI) << 32 | await bench.read(VIOL_ADDR_LO)

    await violation(addresses[0])
    assert await viol_addr() == addresses[0]
    assert await bench.read(IRQ_STATUS) == 1 << IRQ_VIOLATION
    await violation(addresses[1])
    assert await viol_addr() == addresses[0], "taken while VIOLATION was set"
    await bench.write(IRQ_STATUS, 1 << IRQ_VIOLATION)
    await bench.wait(3)
    assert await viol_addr() == addresses[0], "taken without an event"
    await violation(addresses[2])
    assert await viol_addr() == addresses[2]
    await bench.write(IRQ_STATUS, 1 << IRQ_VIOLATION)
    await violation(addresses[3])
    assert await viol_addr() == addresses[3]
