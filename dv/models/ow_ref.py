# ============================================================================
# ow_ref.py : transaction-level reference model of the BIST engine
# ============================================================================

import sys
from collections import defaultdict

M64  = (1 << 64) - 1
M72  = (1 << 72) - 1
M576 = (1 << 576) - 1

# ============================================================================
# Opcodes, codes and register offsets
# ============================================================================
OP_END, OP_ELEMENT, OP_LOOP, OP_HAMMER, OP_PAUSE = 0, 1, 2, 3, 4

BG_SOLID, BG_CHECKER, BG_ROWSTRIPE, BG_COLSTRIPE, BG_KEYED = 0, 1, 2, 3, 4
FAST_COL, FAST_ROW, FAST_BG = 0, 1, 2

ERR_NONE        = 0
ERR_OPCODE      = 1
ERR_EMPTY       = 2
ERR_LOOP        = 3
ERR_RANGE       = 4
ERR_WINDOW      = 5
ERR_MAP         = 6
ERR_STRAY       = 7
ERR_OUTSIDE     = 8
ERR_WINDOW_CHG  = 9

STATE_IDLE, STATE_DRAIN, STATE_RUNNING, STATE_ABORTING = 0, 1, 2, 3
STATE_DONE, STATE_ABORTED, STATE_PROG_ERROR, STATE_FATAL = 4, 5, 6, 7
STATE_STOPPING = 8

MODE_OFFLINE, MODE_ONLINE, MODE_DIAG = 0, 1, 2

LOG_DEPTH   = 256
ROW_ENTRIES = 16
BITMAP_ROWS = 4096
BITMAP_BITS = 65536
BITMAP_REGS = 2048
BANKS       = 16
BANK_ROWS   = 16
ROW_MAX     = 0x1FFFF
COUNT_SAT   = 0xFFFF
WORD_SAT    = 0xFFFFFFFF
ITER_MOD    = 2048
PROG_DEPTH  = 64
RUN_AHEAD   = 64

REG = {
    "ID": 0x000, "CTRL": 0x004, "MODE": 0x008, "STATUS": 0x00C,
    "IRQ_STATUS": 0x010, "IRQ_ENABLE": 0x014, "DIAG": 0x018,
    "SEED_LO": 0x020, "SEED_HI": 0x024,
    "BG_WORD0": 0x028, "BG_WORD1": 0x02C, "BG_WORD2": 0x030,
    "GEOM_ROW": 0x034, "GEOM_BANK": 0x038,
    "RANGE": 0x040, "MAP": 0x080,
    "PORT_WEIGHT": 0x0A0, "SHARE": 0x0A4, "STORM": 0x0A8, "BITMAP_BASE": 0x0AC,
    "LOG_COUNT": 0x0C0, "LOG_DROPPED": 0x0C4, "SUPPRESSED": 0x0C8,
    "READ_ERR_COUNT": 0x0CC, "WRITE_ERR_COUNT": 0x0D0,
    "WERR_ADDR_LO": 0x0D4, "WERR_ADDR_HI": 0x0D8, "WERR_INFO": 0x0DC,
    "STRAY_COUNT": 0x0E0, "VIOL_COUNT": 0x0E4,
    "BITMAP_OVF": 0x0F0, "READ_COUNT": 0x0F4, "FAIL_COUNT": 0x0F8,
    "DQ_COUNT": 0x200, "COL_COUNT": 0x400, "ROW_KEY": 0x600, "ROW_FAILS": 0x604,
    "PROG": 0x800, "LOG": 0x1000, "BITMAP": 0x4000,
}

CTRL_START, CTRL_ABORT, CTRL_SOFT_RESET, CTRL_CLASSIFY = 1, 2, 4, 8

CLASS_NONE, CLASS_CELL, CLASS_ROW, CLASS_COLUMN, CLASS_DQ, CLASS_BANK = 0, 1, 2, 3, 4, 5
CLASS_NAMES = ("none", "cell", "row", "column", "DQ", "bank", "code 6", "code 7")

IRQ_BITMAP_OVF         = 1 << 6
STATUS_BITMAP_OVERFLOW = 1 << 7
STATUS_CLASSIFY_BUSY   = 1 << 23


# ============================================================================
# Physical address
# ============================================================================
class Phys:
    __slots__ = ("rank", "bg", "ba", "row", "col")

    def __init__(self, rank=0, bg=0, ba=0, row=0, col=0):
        self.rank, self.bg, self.ba, self.row, self.col = rank, bg, ba, row, col

    def pack(self):
        return (self.col | (self.row << 7) | (self.ba << 24) | (self.bg << 26)
                | (self.rank << 28))

    @classmethod
    def unpack(cls, value):
        return cls(rank=(value >> 28) & 3, bg=(value >> 26) & 3, ba=(value >> 24) & 3,
                   row=(value >> 7) & 0x1FFFF, col=value & 0x7F)

    def row_key(self):
        return self.pack() >> 7

    def __eq__(self, other):
        return isinstance(other, Phys) and self.pack() == other.pack()

    def __hash__(self):
        return self.pack()

    def __repr__(self):
        return (f"Phys(rank={self.rank}, bg={self.bg}, ba={self.ba}, "
                f"row={self.row}, col={self.col})")


PHYS_BITS = 30
DEFAULT_SELECT = (
    list(range(6, 13))          # column
    + list(range(17, 34))       # row
    + [15, 16]                  # bank
    + [13, 14]                  # bank group
    + [34, 35]                  # rank
)


class AddressMap:
    """Bit-select map between the packed physical address and the AXI address.

    Encode and decode go through byte tables built once, so an access costs a
    few lookups rather than a loop over the 30 selects.
    """

    def __init__(self, select=None):
        self.select = list(select or DEFAULT_SELECT)
        self._encode = [[0] * 256 for _ in range(4)]
        self._decode = [[0] * 256 for _ in range(5)]
        for byte in range(256):
            for index in range(8):
                if not (byte >> index) & 1:
                    continue
                for table in range(4):
                    bit = 8 * table + index
                    if bit < PHYS_BITS:
                        self._encode[table][byte] |= 1 << self.select[bit]
                for table in range(5):
                    axi_bit = 8 * table + index
                    for bit, sel in enumerate(self.select):
                        if sel == axi_bit:
                            self._decode[table][byte] |= 1 << bit

    def encode(self, phys):
        value = phys.pack() if isinstance(phys, Phys) else phys
        table = self._encode
        return (table[0][value & 0xFF] | table[1][(value >> 8) & 0xFF]
                | table[2][(value >> 16) & 0xFF] | table[3][(value >> 24) & 0xFF])

    def decode(self, addr):
        table = self._decode
        value = (table[0][addr & 0xFF] | table[1][(addr >> 8) & 0xFF]
                 | table[2][(addr >> 16) & 0xFF] | table[3][(addr >> 24) & 0xFF]
                 | table[4][(addr >> 32) & 0xFF])
        return Phys.unpack(value)

    def registers(self):
        """MAP0..MAP7 register values."""
        words = []
        for n in range(8):
            word = 0
            for k in range(4):
                bit = 4 * n + k
                sel = self.select[bit] if bit < PHYS_BITS else 0
                word |= (sel & 0x3F) << (8 * k)
            words.append(word)
        return words

    def check(self):
        """True when START would accept the map."""
        if len(set(self.select)) != PHYS_BITS:
            return False
        for bit, sel in enumerate(self.select):
            if sel < 6 or sel > 39:
                return False
            if bit >= 7 and not 24 <= bit < 28 and sel < 12:
                return False
        return True


# ============================================================================
# Burst word layouts
# ============================================================================
def bus_to_burst(word):
    """Bus word (rdata | ruser << 512) to burst word (bit 72*b + d)."""
    burst = 0
    user = word >> 512
    for beat in range(8):
        lanes = ((word >> (64 * beat)) & M64) | (((user >> (8 * beat)) & 0xFF) << 64)
        burst |= lanes << (72 * beat)
    return burst


def burst_to_bus(burst):
    data = 0
    user = 0
    for beat in range(8):
        lanes = (burst >> (72 * beat)) & M72
        data |= (lanes & M64) << (64 * beat)
        user |= (lanes >> 64) << (8 * beat)
    return data | (user << 512)


def bus_bit(beat, lane):
    """Position of cell (beat, lane) in a bus word."""
    return 64 * beat + lane if lane < 64 else 512 + 8 * beat + lane - 64


# ============================================================================
# Data generator
# ============================================================================
GOLDEN = 0x9E3779B97F4A7C15


def _rotl(value, amount):
    return ((value << amount) | (value >> (64 - amount))) & M64


def keyed_lane(seed, phys_value, lane):
    x = (seed ^ phys_value) & M64
    swapped = ((seed & 0xFFFFFFFF) << 32) | (seed >> 32)
    y = swapped ^ GOLDEN ^ ((lane & 0xFF) * 0x0101010101010101)
    for amount in (13, 29, 41, 7):
        x = (x + y) & M64
        y = _rotl(y, amount) ^ x
    return x ^ y


def keyed_word(seed, phys_value):
    word = 0
    for lane in range(9):
        word |= keyed_lane(seed, phys_value, lane) << (64 * lane)
    return word


def expected_burst(seed, bg_word, phys, background, invert):
    """Burst word (bit 72*b + d) that a write stores and a read expects."""
    phys_value = phys.pack() if isinstance(phys, Phys) else phys
    row0 = (phys_value >> 7) & 1
    if background == BG_KEYED:
        word = keyed_word(seed, phys_value)
    else:
        q = bg_word & M72
        nq = q ^ M72
        word = 0
        for beat in range(8):
            flip = 0
            if background == BG_CHECKER:
                flip = row0 ^ (beat & 1)
            elif background == BG_ROWSTRIPE:
                flip = row0
            elif background == BG_COLSTRIPE:
                flip = beat & 1
            word |= (nq if flip else q) << (72 * beat)
    return word ^ M576 if invert else word


# ============================================================================
# Compare
# ============================================================================
def compare(expected, returned):
    """DQ mask, beat mask and lane qualifier of two burst words."""
    fail = expected ^ returned
    dq = 0
    beats = 0
    qual = 0
    if fail:
        for beat in range(8):
            lanes = (fail >> (72 * beat)) & M72
            if lanes:
                dq |= lanes
                beats |= 1 << beat
                if lanes.bit_count() <= 2:
                    qual |= lanes
    return dq, beats, qual


# ============================================================================
# Configuration and instructions
# ============================================================================
class Range:
    __slots__ = ("first", "last")

    def __init__(self, first=None, last=None):
        self.first = first or Phys()
        self.last = last or Phys()

    def registers(self):
        f, l = self.first, self.last
        return [f.row, l.row, f.col | (l.col << 16),
                f.rank | (f.bg << 4) | (f.ba << 8) | (l.rank << 16) | (l.bg << 20)
                | (l.ba << 24)]


class Config:
    def __init__(self):
        self.mode = MODE_OFFLINE
        self.seed = 0
        self.bg_word = 0
        self.geometry = Phys(rank=3, bg=3, ba=3, row=0x1FFFF, col=0x7F)
        self.ranges = [Range() for _ in range(4)]
        self.map = AddressMap()
        self.storm_lane = 0
        self.storm_row = 0
        self.storm_col = 0
        self.bitmap_rank = 0
        self.bitmap_first = 0
        self.diag = 0
        self.windows = None
        self.diag_repeats = 64

    def registers(self):
        """(offset, value) pairs that program this configuration."""
        geo = self.geometry
        regs = [
            (REG["MODE"], self.mode),
            (REG["SEED_LO"], self.seed & 0xFFFFFFFF),
            (REG["SEED_HI"], (self.seed >> 32) & 0xFFFFFFFF),
            (REG["BG_WORD0"], self.bg_word & 0xFFFFFFFF),
            (REG["BG_WORD1"], (self.bg_word >> 32) & 0xFFFFFFFF),
            (REG["BG_WORD2"], (self.bg_word >> 64) & 0xFF),
            (REG["GEOM_ROW"], geo.row),
            (REG["GEOM_BANK"], geo.col | (geo.ba << 8) | (geo.bg << 12) | (geo.rank << 16)),
            (REG["STORM"], self.storm_lane | (self.storm_row << 8) | (self.storm_col << 16)),
            (REG["BITMAP_BASE"], self.bitmap_first | (self.bitmap_rank << 24)),
            (REG["DIAG"], self.diag),
        ]
        for index, rng in enumerate(self.ranges):
            for word, value in enumerate(rng.registers()):
                regs.append((REG["RANGE"] + 16 * index + 4 * word, value))
        for index, value in enumerate(self.map.registers()):
            regs.append((REG["MAP"] + 4 * index, value))
        return regs


def parse_ops(text):
    """'r0,w1' to [(write, invert), ...]."""
    ops = []
    for item in text.replace(" ", "").split(","):
        ops.append((item[0] == "w", item[1] == "1"))
    return ops


def element(range_sel=0, down=False, fast=FAST_COL, background=BG_SOLID, ops="r0",
            count=None):
    op_list = parse_ops(ops) if isinstance(ops, str) else ops
    value = (OP_ELEMENT << 60) | range_sel | (int(down) << 2) | (fast << 3) \
        | (background << 5)
    value |= ((len(op_list) if count is None else count) & 7) << 8
    for k, (write, invert) in enumerate(op_list):
        value |= int(write) << (11 + 2 * k)
        value |= int(invert) << (12 + 2 * k)
    return value


def loop(last, count):
    return (OP_LOOP << 60) | (last & 0x3F) | ((count & 0xFFFF) << 16)


def end():
    return OP_END << 60


def pause(cycles):
    return (OP_PAUSE << 60) | (cycles & 0xFFFFFFFF)


def hammer(row_a, row_b, ba=0, bg=0, rank=0, pairs=1):
    return ((OP_HAMMER << 60) | row_a | (row_b << 17) | (ba << 34) | (bg << 36)
            | (rank << 38) | (pairs << 40))


def march_c_minus(range_sel=0, background=BG_SOLID, fast=FAST_COL):
    """March C-: up(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0)."""
    body = [
        (False, "w0"), (False, "r0,w1"), (False, "r1,w0"),
        (True, "r0,w1"), (True, "r1,w0"), (False, "r0"),
    ]
    return [element(range_sel, down, fast, background, ops) for down, ops in body]


# ============================================================================
# Program interpretation
# ============================================================================
WALK_ORDER = {
    FAST_COL: ("col", "bg", "ba", "row", "rank"),
    FAST_ROW: ("row", "col", "bg", "ba", "rank"),
    FAST_BG:  ("bg", "ba", "col", "row", "rank"),
}


def walk(rng, fast, down):
    """Physical addresses of one element pass in walk order."""
    order = WALK_ORDER.get(fast, WALK_ORDER[FAST_COL])
    spans = [range(getattr(rng.first, name), getattr(rng.last, name) + 1) for name in order]
    addresses = []

    def nest(level, fields):
        if level < 0:
            addresses.append(Phys(**fields))
            return
        for value in spans[level]:
            fields[order[level]] = value
            nest(level - 1, fields)

    nest(len(order) - 1, {})
    if down:
        addresses.reverse()
    return addresses


class Step:
    __slots__ = ("phys", "ops", "background", "element", "iteration", "pass_index",
                 "index_in_pass", "pass_size", "chain")

    def __init__(self, phys, ops, background, element_index, iteration, pass_index):
        self.phys = phys
        self.ops = ops
        self.background = background
        self.element = element_index
        self.iteration = iteration
        self.pass_index = pass_index
        self.index_in_pass = 0
        self.pass_size = 0
        self.chain = pass_index


class ProgramRun:
    """Program order of one run: passes of steps, and the error that ends it."""

    def __init__(self):
        self.passes = []
        self.fences = []
        self.error = ERR_NONE
        self.error_index = 0
        self.ended = False
        self.diagnostic = False
        self.read_only_chains = set()

    def steps(self):
        for steps in self.passes:
            yield from steps

    def add_pass(self, steps, fence=False):
        """Append a pass. fence marks a pass that waits for every earlier op (PAUSE)."""
        self.passes.append(steps)
        self.fences.append(fence)

    def link_chains(self):
        """Number the chains of passes that the ordering rules leave unfenced.

        A pass boundary is fenced when either pass writes, and a PAUSE waits
        for every earlier op. Consecutive read-only passes are not fenced, so
        the reads of one address in them may reach the controller in either
        order, and they form one chain.
        """
        chain = -1
        previous_writes = True
        self.read_only_chains = set()
        for index, steps in enumerate(self.passes):
            writes = any(write for step in steps if step.background is not None
                         for write, _ in step.ops)
            if writes or previous_writes or self.fences[index]:
                chain += 1
            for step in steps:
                step.chain = chain
            if not writes and steps:
                self.read_only_chains.add(chain)
            previous_writes = writes or self.fences[index]
        for steps in self.passes:
            if any(write for step in steps if step.background is not None
                   for write, _ in step.ops):
                self.read_only_chains.discard(steps[0].chain)


def _range_ok(rng, geometry):
    for name in ("rank", "bg", "ba", "row", "col"):
        first = getattr(rng.first, name)
        last = getattr(rng.last, name)
        if first > last or last > getattr(geometry, name):
            return False
    return True


def _in_window(cfg, rank_first, rank_last, row_first, row_last):
    """True when the rows lie inside one valid window of the set the model was given."""
    if cfg.mode == MODE_OFFLINE or cfg.windows is None:
        return True
    for valid, rank, first, last in cfg.windows:
        if (valid and rank_first == rank_last == rank and first <= row_first
                and row_last <= last):
            return True
    return False


def _diagnostic(store, cfg, run):
    """Repeats of the ELEMENT at DIAG (section 6.6), as many as cfg.diag_repeats."""
    run.diagnostic = True
    pc = cfg.diag & 0x3F
    instr = store[pc]
    if (instr >> 60) & 0xF != OP_ELEMENT:
        run.error, run.error_index = ERR_OPCODE, pc
        return run
    count = (instr >> 8) & 7
    if count == 0 or count > 6:
        run.error, run.error_index = ERR_EMPTY, pc
        return run
    rng = cfg.ranges[instr & 3]
    if not _range_ok(rng, cfg.geometry):
        run.error, run.error_index = ERR_RANGE, pc
        return run
    if not _in_window(cfg, rng.first.rank, rng.last.rank, rng.first.row, rng.last.row):
        run.error, run.error_index = ERR_WINDOW, pc
        return run
    ops = [(bool((instr >> (11 + 2 * k)) & 1), bool((instr >> (12 + 2 * k)) & 1))
           for k in range(count)]
    background = (instr >> 5) & 7
    if background > BG_KEYED:
        background = BG_SOLID
    addresses = walk(rng, (instr >> 3) & 3, bool((instr >> 2) & 1))
    for repeat in range(cfg.diag_repeats):
        steps = [Step(phys, ops, background, pc, repeat % ITER_MOD, repeat)
                 for phys in addresses]
        for index, step in enumerate(steps):
            step.index_in_pass = index
            step.pass_size = len(steps)
        run.add_pass(steps)
    run.link_chains()
    return run


def interpret(program, cfg, max_steps=2_000_000):
    run = _interpret(program, cfg, max_steps)
    run.link_chains()
    return run


def _interpret(program, cfg, max_steps):
    """Run the program store in program order (sections 6.1 to 6.5)."""
    store = list(program) + [end()] * (PROG_DEPTH - len(program))
    run = ProgramRun()
    if cfg.mode == MODE_DIAG:
        return _diagnostic(store, cfg, run)
    stack = []
    pc = 0
    total = 0
    while True:
        if pc >= PROG_DEPTH:
            run.error, run.error_index = ERR_OPCODE, PROG_DEPTH - 1
            return run
        instr = store[pc]
        opcode = (instr >> 60) & 0xF
        iteration = stack[-1][3] % ITER_MOD if stack else 0

        if opcode == OP_END:
            run.ended = True
            return run

        if opcode == OP_ELEMENT:
            count = (instr >> 8) & 7
            if count == 0 or count > 6:
                run.error, run.error_index = ERR_EMPTY, pc
                return run
            rng = cfg.ranges[instr & 3]
            if not _range_ok(rng, cfg.geometry):
                run.error, run.error_index = ERR_RANGE, pc
                return run
            if not _in_window(cfg, rng.first.rank, rng.last.rank, rng.first.row, rng.last.row):
                run.error, run.error_index = ERR_WINDOW, pc
                return run
            ops = [(bool((instr >> (11 + 2 * k)) & 1), bool((instr >> (12 + 2 * k)) & 1))
                   for k in range(count)]
            background = (instr >> 5) & 7
            if background > BG_KEYED:
                background = BG_SOLID
            addresses = walk(rng, (instr >> 3) & 3, bool((instr >> 2) & 1))
            pass_index = len(run.passes)
            steps = [Step(phys, ops, background, pc, iteration, pass_index)
                     for phys in addresses]
            for index, step in enumerate(steps):
                step.index_in_pass = index
                step.pass_size = len(steps)
            run.add_pass(steps)
            total += len(steps)
            if total > max_steps:
                raise RuntimeError("program too long for the reference model")

        elif opcode == OP_LOOP:
            last = instr & 0x3F
            count = (instr >> 16) & 0xFFFF
            if (count == 0 or last <= pc or len(stack) >= 4
                    or (stack and last > stack[-1][1])):
                run.error, run.error_index = ERR_LOOP, pc
                return run
            stack.append([pc, last, count, 0])
            pc += 1
            continue

        elif opcode == OP_HAMMER:
            pairs = (instr >> 40) & 0xFFFFF
            rank, bg, ba = (instr >> 38) & 3, (instr >> 36) & 3, (instr >> 34) & 3
            rows = (instr & 0x1FFFF, (instr >> 17) & 0x1FFFF)
            geo = cfg.geometry
            if rank > geo.rank or bg > geo.bg or ba > geo.ba or max(rows) > geo.row:
                run.error, run.error_index = ERR_RANGE, pc
                return run
            if not _in_window(cfg, rank, rank, min(rows), max(rows)):
                run.error, run.error_index = ERR_WINDOW, pc
                return run
            steps = []
            for _ in range(pairs):
                for row in rows:
                    steps.append(Step(Phys(rank, bg, ba, row, 0), [(False, False)], None,
                                      pc, iteration, len(run.passes)))
            run.add_pass(steps)

        elif opcode == OP_PAUSE:
            run.add_pass([], fence=True)

        else:
            run.error, run.error_index = ERR_OPCODE, pc
            return run

        # loop ends
        next_pc = pc + 1
        while stack and stack[-1][1] == pc:
            stack[-1][3] += 1
            if stack[-1][3] < stack[-1][2]:
                next_pc = stack[-1][0] + 1
                break
            stack.pop()
        pc = next_pc


# ============================================================================
# Program-order reads per address
# ============================================================================
class ReadOp:
    __slots__ = ("step", "op", "background", "invert", "expected_bus", "last_write_bus",
                 "position")

    def __init__(self, step, op, background, invert):
        self.step = step
        self.op = op
        self.background = background
        self.invert = invert
        self.expected_bus = None
        self.last_write_bus = None
        self.position = 0

    @property
    def chain(self):
        return self.step.chain

    @property
    def label(self):
        """ELEMENT, OP and ITERATION of the read's log record."""
        return (self.step.element, self.op, self.step.iteration)


class ProgramOrder:
    """Reads of every AXI address in program order, with the last earlier write."""

    def __init__(self, run, cfg):
        self.cfg = cfg
        self.read_only_chains = run.read_only_chains
        self.reads = defaultdict(list)
        self.writes = defaultdict(list)
        self.write_count = 0
        self.read_total = 0
        last_write = {}
        for step in run.steps():
            addr = cfg.map.encode(step.phys)
            for index, (write, invert) in enumerate(step.ops):
                if step.background is None:
                    read = ReadOp(step, index, None, False)
                    read.last_write_bus = last_write.get(addr)
                    read.position = len(self.reads[addr])
                    self.reads[addr].append(read)
                    self.read_total += 1
                    continue
                if write:
                    last_write[addr] = (step.background, invert, step.phys)
                    self.writes[addr].append((step, index))
                    self.write_count += 1
                else:
                    read = ReadOp(step, index, step.background, invert)
                    read.last_write_bus = last_write.get(addr)
                    read.position = len(self.reads[addr])
                    self.reads[addr].append(read)
                    self.read_total += 1

    def chain_reads(self, addr, read):
        """Reads of an address in the chain of a read, in program order."""
        reads = self.reads[addr]
        first = last = read.position
        while first > 0 and reads[first - 1].chain == read.chain:
            first -= 1
        while last + 1 < len(reads) and reads[last + 1].chain == read.chain:
            last += 1
        return reads[first:last + 1]

    def expected_bus(self, read):
        if read.expected_bus is None and read.background is not None:
            read.expected_bus = burst_to_bus(expected_burst(
                self.cfg.seed, self.cfg.bg_word, read.step.phys, read.background,
                read.invert))
        return read.expected_bus

    def last_write_data(self, read):
        """Bus word of the last write before this read in program order, or None."""
        if read.last_write_bus is None:
            return None
        if isinstance(read.last_write_bus, tuple):
            background, invert, phys = read.last_write_bus
            read.last_write_bus = burst_to_bus(expected_burst(
                self.cfg.seed, self.cfg.bg_word, phys, background, invert))
        return read.last_write_bus


# ============================================================================
# Failure map
# ============================================================================
class LogRecord:
    __slots__ = ("kind", "resp", "row_storm", "col_storm", "element", "op", "iteration",
                 "fault_class", "phys", "beat_mask", "dq_mask", "storm_lanes")

    def __init__(self, **fields):
        for name in self.__slots__:
            setattr(self, name, fields.get(name, 0))

    def pack(self):
        phys = self.phys.pack() if isinstance(self.phys, Phys) else self.phys
        return (self.kind | (self.resp << 2) | (int(self.row_storm) << 4)
                | (int(self.col_storm) << 5) | (self.element << 6) | (self.op << 12)
                | (self.iteration << 15) | (self.fault_class << 26) | (phys << 32)
                | (self.beat_mask << 64) | (self.dq_mask << 72) | (self.storm_lanes << 144))

    @classmethod
    def unpack(cls, value):
        return cls(kind=value & 3, resp=(value >> 2) & 3, row_storm=(value >> 4) & 1,
                   col_storm=(value >> 5) & 1, element=(value >> 6) & 0x3F,
                   op=(value >> 12) & 7, iteration=(value >> 15) & 0x7FF,
                   fault_class=(value >> 26) & 7,
                   phys=Phys.unpack((value >> 32) & 0x3FFFFFFF),
                   beat_mask=(value >> 64) & 0xFF, dq_mask=(value >> 72) & M72,
                   storm_lanes=(value >> 144) & M72)

    def __repr__(self):
        return (f"LogRecord(kind={self.kind}, resp={self.resp}, rs={int(self.row_storm)}, "
                f"cs={int(self.col_storm)}, el={self.element}, op={self.op}, "
                f"it={self.iteration}, {self.phys}, beats={self.beat_mask:#04x}, "
                f"dq={self.dq_mask:#020x}, storm={self.storm_lanes:#x})")


def _lanes(mask):
    """Indices of the set bits of a mask, lowest first."""
    while mask:
        low = mask & -mask
        yield low.bit_length() - 1
        mask ^= low


def bank_index(phys):
    return (phys.bg << 2) | phys.ba


class FailureMap:
    """Counters, storm state, row table, log, bitmap and classifier of section 9."""

    def __init__(self, storm_lane=0, storm_row=0, storm_col=0, bitmap_rank=0,
                 bitmap_first=0):
        self.tl, self.tr, self.tc = storm_lane, storm_row, storm_col
        self.bitmap_rank = bitmap_rank
        self.bitmap_first = bitmap_first
        self.bitmap = 0
        self.bitmap_ovf = 0
        self.bank_rows = [0] * BANKS
        self.log = []
        self.log_dropped = 0
        self.suppressed = 0
        self.read_count = 0
        self.read_err_count = 0
        self.fail_count = 0
        self.dq_count = [0] * 72
        self.col_count = [0] * 128
        self.lane_storm = [0] * 72
        self.masked = 0
        self.row_keys = [None] * ROW_ENTRIES
        self.row_fails = [0] * ROW_ENTRIES
        self.write_err_count = 0
        self.werr_first = None

    def clone(self):
        other = FailureMap.__new__(FailureMap)
        for name, value in self.__dict__.items():
            setattr(other, name, list(value) if isinstance(value, list) else value)
        return other

    def write_error(self, local_id, addr, resp):
        self.write_err_count = min(self.write_err_count + 1, WORD_SAT)
        if self.werr_first is None:
            self.werr_first = (addr, local_id, resp)

    def werr_registers(self):
        """WERR_ADDR_LO, WERR_ADDR_HI and WERR_INFO."""
        if self.werr_first is None:
            return 0, 0, 0
        addr, local_id, resp = self.werr_first
        return (addr & 0xFFFFFFFF, (addr >> 32) & 0xFF,
                (local_id & 0x7F) | (resp << 8) | (1 << 31))

    def _write_log(self, record):
        if len(self.log) < LOG_DEPTH:
            self.log.append(record)
        else:
            self.log_dropped = min(self.log_dropped + 1, WORD_SAT)

    def log_full(self):
        return len(self.log) >= LOG_DEPTH

    # ------------------------------------------------------------------------
    # Row bitmap
    # ------------------------------------------------------------------------
    def bitmap_bit(self, phys):
        """Bit index of a failing read in the window, or None outside it."""
        offset = phys.row - self.bitmap_first
        if phys.rank != self.bitmap_rank or not 0 <= offset < BITMAP_ROWS:
            return None
        return offset * BANKS + bank_index(phys)

    def _mark_bitmap(self, phys):
        bit = self.bitmap_bit(phys)
        if bit is None:
            self.bitmap_ovf = min(self.bitmap_ovf + 1, WORD_SAT)
            return
        if not (self.bitmap >> bit) & 1:
            self.bitmap |= 1 << bit
            self.bank_rows[bank_index(phys)] += 1

    def bitmap_registers(self):
        """BITMAP0 to BITMAP2047."""
        return [(self.bitmap >> (32 * j)) & 0xFFFFFFFF for j in range(BITMAP_REGS)]

    def bitmap_overflow(self):
        return self.bitmap_ovf > 0

    # ------------------------------------------------------------------------
    # Classifier
    # ------------------------------------------------------------------------
    def row_count(self, key):
        if key in self.row_keys:
            return self.row_fails[self.row_keys.index(key)]
        return None

    def class_of(self, record):
        if record.kind != 0:
            return CLASS_NONE
        phys = record.phys
        if self.tl and record.dq_mask & ~self.masked == 0:
            return CLASS_DQ
        if self.tc and self.col_count[phys.col] >= self.tc:
            return CLASS_COLUMN
        count = self.row_count(phys.row_key())
        if self.tr and count is not None and count >= self.tr:
            return CLASS_ROW
        if phys.rank == self.bitmap_rank and self.bank_rows[bank_index(phys)] >= BANK_ROWS:
            return CLASS_BANK
        return CLASS_CELL

    def classify(self):
        """CLASS of every record, written into the log as CLASSIFY does."""
        for record in self.log:
            record.fault_class = self.class_of(record)
        return [record.fault_class for record in self.log]

    def process(self, phys, resp, element_index, op, iteration, dq, beats, qual,
                compared=True):
        self.read_count = min(self.read_count + 1, WORD_SAT)
        if resp != 0:
            self.read_err_count = min(self.read_err_count + 1, WORD_SAT)
            self._write_log(LogRecord(kind=1, resp=resp, element=element_index, op=op,
                                      iteration=iteration, phys=phys))
            return
        if not compared or dq == 0:
            return

        # counters and bitmap
        self.fail_count = min(self.fail_count + 1, WORD_SAT)
        self._mark_bitmap(phys)
        for lane in _lanes(dq):
            self.dq_count[lane] = min(self.dq_count[lane] + 1, COUNT_SAT)
        col_before = self.col_count[phys.col]
        self.col_count[phys.col] = min(col_before + 1, COUNT_SAT)

        # lane storms
        masked_before = self.masked
        new_lanes = 0
        if self.tl:
            for lane in _lanes(qual & ~masked_before):
                self.lane_storm[lane] += 1
                if self.lane_storm[lane] == self.tl:
                    new_lanes |= 1 << lane
        self.masked |= new_lanes

        # row table
        key = phys.row_key()
        row_before_storm = False
        new_row = False
        if key in self.row_keys:
            entry = self.row_keys.index(key)
            before = self.row_fails[entry]
            self.row_fails[entry] = min(before + 1, COUNT_SAT)
            row_before_storm = bool(self.tr) and before >= self.tr
            new_row = bool(self.tr) and self.row_fails[entry] == self.tr and before != self.tr
        elif None in self.row_keys:
            entry = self.row_keys.index(None)
            self.row_keys[entry] = key
            self.row_fails[entry] = 1
            new_row = self.tr == 1

        # column
        col_before_storm = bool(self.tc) and col_before >= self.tc
        new_col = bool(self.tc) and self.col_count[phys.col] == self.tc and col_before != self.tc

        fresh_lane = bool(dq & ~masked_before)
        logged = (new_lanes or new_row or new_col
                  or (fresh_lane and not row_before_storm and not col_before_storm))
        if logged:
            self._write_log(LogRecord(kind=0, resp=0, row_storm=new_row, col_storm=new_col,
                                      element=element_index, op=op, iteration=iteration,
                                      phys=phys, beat_mask=beats, dq_mask=dq,
                                      storm_lanes=new_lanes))
        else:
            self.suppressed = min(self.suppressed + 1, WORD_SAT)


# ============================================================================
# Reference model
# ============================================================================
class ReferenceModel:
    """Follows the AR stream and the R returns of BIST IDs (source 0).

    on_ar(axi_id, addr) at every BIST AR accept labels the read with its place
    in program order. on_r(axi_id, data_bus, resp) at every BIST R beat runs the
    compare and the failure map in return order. Mismatches between the
    stream and the program (a read the program does not have) are collected
    in errors.

    Reads of one address in a chain of unfenced read-only passes may reach
    the controller in either order, so such a read is given every read of the
    chain that it can be. The failure map is then run with the read in program
    order, and resolve() later searches for an assignment of reads to returns
    that gives the design's registers.
    """

    def __init__(self, cfg, program):
        self.cfg = cfg
        self.program = list(program)
        self.run = interpret(self.program, cfg)
        self.order = ProgramOrder(self.run, cfg)
        self.fmap = FailureMap(cfg.storm_lane, cfg.storm_row, cfg.storm_col,
                               cfg.bitmap_rank, cfg.bitmap_first)
        self.issued = defaultdict(int)
        self.issued_writes = defaultdict(int)
        self.in_flight = {}
        self.errors = []
        self.returns = []
        self.events = []
        self.ambiguous = False
        self.search_nodes = 0

    def on_ar(self, axi_id, addr):
        index = self.issued[addr]
        reads = self.order.reads.get(addr, [])
        candidates = []
        if index >= len(reads):
            self.errors.append(f"AR id {axi_id:#x} to {addr:#x}: read {index} not in program")
            read = None
        else:
            read = reads[index]
            chain = ([] if read.chain not in self.order.read_only_chains
                     else self.order.chain_reads(addr, read))
            if len(chain) > 1:
                # Any earlier read of the chain that no return has taken, and later ones as
                # far as the reads in flight and the engine's buffers let the walk run ahead
                reach = index + 1 + len(self.in_flight) + RUN_AHEAD
                candidates = [other for other in chain if other.position <= reach]
            else:
                candidates = [read]
        self.issued[addr] += 1
        if axi_id in self.in_flight:
            self.errors.append(f"AR id {axi_id:#x} issued while outstanding")
        self.in_flight[axi_id] = (addr, read, candidates)
        return read

    def on_aw(self, addr):
        """Step and op of a BIST write, from the writes of its address in program order."""
        index = self.issued_writes[addr]
        self.issued_writes[addr] += 1
        writes = self.order.writes.get(addr, [])
        if index >= len(writes):
            self.errors.append(f"AW to {addr:#x}: write {index} not in program")
            return None
        return writes[index]

    def _effects(self, phys, data_bus, resp, candidates):
        """(read, (dq, beats, qual, compared)) for each read that a return can be."""
        cache = {}
        choices = []
        for read in candidates:
            compared = read.background is not None
            key = (read.background, read.invert) if compared and resp == 0 else None
            if key not in cache:
                if key is None:
                    cache[key] = (0, 0, 0)
                else:
                    expected = expected_burst(self.cfg.seed, self.cfg.bg_word, phys,
                                              read.background, read.invert)
                    cache[key] = compare(expected, bus_to_burst(data_bus))
            choices.append((read, cache[key] + (compared,)))
        return choices

    def on_r(self, axi_id, data_bus, resp):
        entry = self.in_flight.pop(axi_id, None)
        if entry is None:
            self.errors.append(f"R id {axi_id:#x} not outstanding")
            return None
        addr, read, candidates = entry
        if read is None:
            return None
        step = read.step
        phys = self.cfg.map.decode(addr)
        choices = self._effects(phys, data_bus, resp, candidates)
        if len(candidates) > 1:
            self.ambiguous = True
        self.events.append((addr, phys, resp, choices))
        dq, beats, qual, compared = next(effect for other, effect in choices if other is read)
        self.fmap.process(phys, resp, step.element, read.op, step.iteration, dq, beats,
                          qual, compared)
        self.returns.append((axi_id, addr, dq))
        return dq

    def on_b(self, axi_id, addr, resp):
        if resp != 0:
            self.fmap.write_error(axi_id & 0x7F, addr, resp)

    # ------------------------------------------------------------------------
    # Read order in unfenced read-only chains
    # ------------------------------------------------------------------------
    def resolve(self, seen, problems_of, budget=400_000):
        """Search the reads of the ambiguous returns for the design's registers.

        seen holds the design's registers as TopEnv.results() reads them, and
        problems_of(fmap) lists the mismatches of a finished failure map. A
        return may be any read of its chain that no other return took. A
        logged record must name one of these reads, and a read whose record
        is not seen is matched to a free read of its chain at the end. The
        matching failure map replaces fmap and [] is returned. Otherwise the
        mismatches of the program-order run are returned, with a note when
        the search ran out of budget.
        """
        if not self.ambiguous:
            return problems_of(self.fmap)
        eager = self.fmap
        log_words = seen.get("LOG", [])
        want_fails = seen.get("FAIL_COUNT")
        events = self.events
        count = len(events)

        # fails still possible and still certain from each event on
        most = [0] * (count + 1)
        least = [0] * (count + 1)
        for index in range(count - 1, -1, -1):
            _, _, resp, choices = events[index]
            fails = [resp == 0 and effect[3] and effect[0] != 0 for _, effect in choices]
            most[index] = most[index + 1] + int(any(fails))
            least[index] = least[index + 1] + int(all(fails))

        def groups(choices, named):
            found = {}
            for read, effect in choices:
                if id(read) in named:
                    continue
                found.setdefault(effect, []).append(read)
            return list(found.items())

        def apply(fmap, event, reads, effect, named, free):
            addr, phys, resp, choices = event
            dq, beats, qual, compared = effect
            logged = len(fmap.log)
            first = reads[0]
            fmap.process(phys, resp, *first.label, dq, beats, qual, compared)
            if len(choices) == 1:
                if len(fmap.log) > logged and (logged >= len(log_words)
                                               or fmap.log[-1].pack() != log_words[logged]):
                    return False
                return True
            if len(fmap.log) > logged:
                if logged >= len(log_words):
                    return False
                wanted = LogRecord.unpack(log_words[logged])
                label = (wanted.element, wanted.op, wanted.iteration)
                match = next((read for read in reads if read.label == label), None)
                if match is None:
                    return False
                record = fmap.log[-1]
                record.element, record.op, record.iteration = label
                if record.pack() != log_words[logged]:
                    return False
                named.add(id(match))
            else:
                key = (addr, first.chain)
                free.append((key, frozenset(id(read) for read in reads)))
            return True

        def matchable(named, free):
            by_chain = defaultdict(list)
            for key, allowed in free:
                by_chain[key].append(allowed - named)
            for sets in by_chain.values():
                owner = {}

                def augment(index, visited):
                    for read in sets[index]:
                        if read in visited:
                            continue
                        visited.add(read)
                        if read not in owner or augment(owner[read], visited):
                            owner[read] = index
                            return True
                    return False

                for index in range(len(sets)):
                    if not augment(index, set()):
                        return False
            return True

        self.search_nodes = 0
        result = {"fmap": None, "exhausted": False}

        def search(index, fmap, named, free):
            while index < count:
                self.search_nodes += 1
                if self.search_nodes > budget:
                    result["exhausted"] = True
                    return False
                if want_fails is not None and not (fmap.fail_count + least[index] <= want_fails
                                                   <= fmap.fail_count + most[index]):
                    return False
                if len(fmap.log) > len(log_words):
                    return False
                options = groups(events[index][3], named)
                if not options:
                    return False
                if len(options) == 1:
                    effect, reads = options[0]
                    if not apply(fmap, events[index], reads, effect, named, free):
                        return False
                    index += 1
                    continue
                for effect, reads in options:
                    branch = fmap.clone()
                    branch_named = set(named)
                    branch_free = list(free)
                    if (apply(branch, events[index], reads, effect, branch_named, branch_free)
                            and search(index + 1, branch, branch_named, branch_free)):
                        return True
                    if result["exhausted"]:
                        return False
                return False
            if not matchable(named, free):
                return False
            fmap.write_err_count = eager.write_err_count
            fmap.werr_first = eager.werr_first
            if problems_of(fmap):
                return False
            result["fmap"] = fmap
            return True

        sys.setrecursionlimit(max(sys.getrecursionlimit(), 20_000))
        start = FailureMap(self.cfg.storm_lane, self.cfg.storm_row, self.cfg.storm_col,
                           self.cfg.bitmap_rank, self.cfg.bitmap_first)
        if search(0, start, set(), []):
            self.fmap = result["fmap"]
            return []
        problems = problems_of(eager)
        if result["exhausted"]:
            problems.append(f"reference model: no read order found within {budget} search steps "
                            f"over {count} returns, so the log could not be checked")
        elif not problems:
            problems.append("reference model: no read order of the unfenced read-only passes "
                            "gives the design's log")
        return problems

    def expected_status(self):
        if self.run.error:
            return STATE_PROG_ERROR, self.run.error, self.run.error_index
        return STATE_DONE, ERR_NONE, 0

    def total_reads(self):
        return self.order.read_total

    def total_writes(self):
        return self.order.write_count


# ============================================================================
# Self-check
# ============================================================================
def self_check():
    cfg = Config()
    cfg.geometry = Phys(rank=1, bg=1, ba=1, row=3, col=3)
    cfg.ranges[0] = Range(Phys(0, 0, 0, 1, 0), Phys(1, 1, 0, 2, 1))

    # walk order
    up = walk(cfg.ranges[0], FAST_COL, False)
    assert [(p.col, p.bg, p.row, p.rank) for p in up[:5]] == [
        (0, 0, 1, 0), (1, 0, 1, 0), (0, 1, 1, 0), (1, 1, 1, 0), (0, 0, 2, 0)]
    assert walk(cfg.ranges[0], FAST_COL, True) == up[::-1]
    rows = walk(cfg.ranges[0], FAST_ROW, False)
    assert [(p.row, p.col) for p in rows[:4]] == [(1, 0), (2, 0), (1, 1), (2, 1)]
    bgs = walk(cfg.ranges[0], FAST_BG, False)
    assert [(p.bg, p.col, p.row) for p in bgs[:4]] == [(0, 0, 1), (1, 0, 1), (0, 1, 1), (1, 1, 1)]
    assert len(up) == 16 and len(set(up)) == 16

    # loops and iteration numbers
    program = [element(0, ops="w0"), loop(4, 3), element(0, ops="r0,w1"), loop(4, 2),
               element(0, ops="r1,w0"), element(0, ops="r0"), end()]
    run = interpret(program, cfg)
    assert run.ended and not run.error
    seen = [(steps[0].element, steps[0].iteration) for steps in run.passes]
    assert seen == [(0, 0), (2, 0), (4, 0), (4, 1), (2, 1), (4, 0), (4, 1), (2, 2),
                    (4, 0), (4, 1), (5, 0)], seen

    # program errors
    assert interpret([element(0, ops="r0", count=0)], cfg).error == ERR_EMPTY
    assert interpret([element(0, ops="r0", count=7)], cfg).error == ERR_EMPTY
    assert (interpret([element(0, ops="w0"), loop(1, 2), end()], cfg).error,
            interpret([element(0, ops="w0"), loop(1, 2), end()], cfg).error_index) == (ERR_LOOP, 1)
    assert interpret([loop(2, 0), element(0), end()], cfg).error == ERR_LOOP
    assert interpret([loop(3, 2), loop(4, 2), element(0), element(0), end()], cfg).error == ERR_LOOP
    nested = [loop(6, 2)] * 5 + [element(0), element(0), end()]
    assert (interpret(nested, cfg).error, interpret(nested, cfg).error_index) == (ERR_LOOP, 4)
    assert interpret([5 << 60], cfg).error == ERR_OPCODE
    bad = Config()
    bad.geometry = cfg.geometry
    bad.ranges[1] = Range(Phys(0, 0, 0, 2, 0), Phys(0, 0, 0, 1, 0))
    bad.ranges[2] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 0, 0, 4, 0))
    assert (interpret([element(0), element(1), end()], bad).error_index) == 1
    assert interpret([element(2), end()], bad).error == ERR_RANGE

    # map and layouts
    amap = AddressMap()
    phys = Phys(2, 1, 3, 0x1ABCD, 0x55)
    addr = amap.encode(phys)
    assert addr == (0x55 << 6) | (1 << 13) | (3 << 15) | (0x1ABCD << 17) | (2 << 34)
    assert amap.decode(addr) == phys and amap.check()
    assert amap.registers()[0] == 0x09080706
    word = keyed_word(0x0123456789ABCDEF, phys.pack())
    assert bus_to_burst(burst_to_bus(word)) == word
    assert bus_to_burst(1 << 512) == 1 << 64 and bus_to_burst(1 << 64) == 1 << 72

    # compare masks
    expected = expected_burst(0, 0xFF, phys, BG_CHECKER, False)
    returned = expected ^ (1 << (72 * 3 + 5)) ^ (1 << (72 * 3 + 70)) ^ (0b111 << (72 * 6))
    dq, beats, qual = compare(expected, returned)
    assert (dq, beats, qual) == ((1 << 5) | (1 << 70) | 7, 0b1001000, (1 << 5) | (1 << 70))

    # storms and the row table
    fmap = FailureMap(storm_lane=2, storm_row=3, storm_col=0)
    cell = Phys(0, 0, 0, 5, 1)
    for _ in range(4):
        fmap.process(cell, 0, 1, 0, 0, 1 << 9, 1, 1 << 9)
    assert [r.storm_lanes for r in fmap.log] == [0, 1 << 9, 0]
    assert [bool(r.row_storm) for r in fmap.log] == [False, False, True]
    assert fmap.suppressed == 1 and fmap.row_fails[0] == 4
    fmap = FailureMap(storm_row=2)
    for _ in range(3):
        fmap.process(cell, 0, 1, 0, 0, 1 << 9, 1, 1 << 9)
    assert [bool(r.row_storm) for r in fmap.log] == [False, True] and fmap.suppressed == 1
    record = LogRecord(kind=0, resp=0, row_storm=1, element=5, op=2, iteration=7,
                       phys=phys, beat_mask=0x81, dq_mask=1 << 71, storm_lanes=1 << 3)
    assert LogRecord.unpack(record.pack()).pack() == record.pack()
    assert (record.pack() >> 215) & 1 == 0 and (record.pack() >> 147) & 1 == 1

    # bitmap window, overflow and bank row counts
    fmap = FailureMap(bitmap_rank=1, bitmap_first=100)
    fmap.process(Phys(1, 1, 2, 100, 0), 0, 1, 0, 0, 1, 1, 1)
    fmap.process(Phys(1, 3, 3, 100 + 4095, 9), 0, 1, 0, 0, 1, 1, 1)
    fmap.process(Phys(1, 1, 2, 100, 5), 0, 1, 0, 0, 1, 1, 1)
    for outside in (Phys(1, 0, 0, 99, 0), Phys(1, 0, 0, 100 + 4096, 0), Phys(0, 0, 0, 100, 0)):
        fmap.process(outside, 0, 1, 0, 0, 1, 1, 1)
    fmap.process(Phys(1, 0, 0, 101, 0), 2, 1, 0, 0, 0, 0, 0)
    words = fmap.bitmap_registers()
    assert words[0] == 1 << 6 and words[2047] == 1 << 31 and sum(map(bool, words)) == 2
    assert fmap.bitmap_ovf == 3 and fmap.bank_rows[6] == 1 and fmap.bank_rows[15] == 1
    top = FailureMap(bitmap_first=0x1F800)
    top.process(Phys(0, 0, 1, 0x1FFFF, 0), 0, 1, 0, 0, 1, 1, 1)
    top.process(Phys(0, 0, 1, 0x1F7FF, 0), 0, 1, 0, 0, 1, 1, 1)
    assert top.bitmap == 1 << (2047 * 16 + 1) and top.bitmap_ovf == 1

    # classifier order: DQ, column, row, bank, cell
    fmap = FailureMap(storm_lane=2, storm_row=3, storm_col=4)
    lane_read = Phys(0, 0, 0, 0, 0)
    for row in range(3):
        fmap.process(Phys(0, 0, 0, row, 0), 0, 1, 0, 0, 1 << 7, 1, 1 << 7)
    for row in range(4):
        fmap.process(Phys(0, 0, 1, row, 9), 0, 1, 0, 0, 0xF0F0, 1, 0)
    for col in range(10, 13):
        fmap.process(Phys(0, 1, 0, 5, col), 0, 1, 0, 0, 0xF00, 1, 0)
    fmap.process(Phys(0, 1, 1, 6, 20), 0, 1, 0, 0, 1 << 40, 1, 1 << 40)
    fmap.process(lane_read, 3, 1, 0, 0, 0, 0, 0)
    classes = fmap.classify()
    assert classes == [CLASS_DQ, CLASS_DQ, CLASS_COLUMN, CLASS_COLUMN, CLASS_COLUMN,
                       CLASS_COLUMN, CLASS_ROW, CLASS_ROW, CLASS_ROW, CLASS_CELL,
                       CLASS_NONE], classes
    banked = FailureMap(bitmap_rank=0)
    for row in range(16):
        banked.process(Phys(0, 2, 1, row, 3), 0, 1, 0, 0, 1 << row, 1, 1 << row)
    banked.process(Phys(0, 2, 0, 0, 3), 0, 1, 0, 0, 1, 1, 1)
    banked.process(Phys(1, 2, 1, 0, 3), 0, 1, 0, 0, 1, 1, 1)
    assert banked.bank_rows[9] == 16
    assert banked.classify() == [CLASS_BANK] * 16 + [CLASS_CELL, CLASS_CELL]

    # reads of back-to-back read-only passes returned out of program order
    chained = Config()
    chained.seed = 0x1234
    chained.bg_word = 0x5A5A
    chained.ranges[0] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 0, 0, 0, 1))
    program = [element(0, ops="w0"), element(0, ops="r0"), element(0, ops="r1"),
               element(0, ops="w0"), end()]
    run = interpret(program, chained)
    assert [steps[0].chain for steps in run.passes] == [0, 1, 1, 2]
    model = ReferenceModel(chained, program)
    first, second = (chained.map.encode(Phys(0, 0, 0, 0, col)) for col in (0, 1))
    stored = {addr: burst_to_bus(expected_burst(chained.seed, chained.bg_word,
                                                chained.map.decode(addr), BG_SOLID, False))
              for addr in (first, second)}
    design = FailureMap()
    order = [(first, 1), (second, 0), (second, 1), (first, 0)]
    for number, (addr, element_index) in enumerate(order):
        model.on_ar(number, addr)
        model.on_r(number, stored[addr], 0)
        invert = element_index == 1
        expected = expected_burst(chained.seed, chained.bg_word, chained.map.decode(addr),
                                  BG_SOLID, invert)
        design.process(chained.map.decode(addr), 0, 1 + element_index, 0, 0,
                       *compare(expected, bus_to_burst(stored[addr])))
    seen = {"LOG": [record.pack() for record in design.log], "FAIL_COUNT": design.fail_count}

    def mismatches(fmap):
        return [] if [record.pack() for record in fmap.log] == seen["LOG"] else ["log"]

    assert model.ambiguous and mismatches(model.fmap)
    assert model.resolve(seen, mismatches) == [] and mismatches(model.fmap) == []
    wrong = dict(seen, LOG=[seen["LOG"][0]] * 2)
    assert model.resolve(wrong, lambda fmap: ["log"] if [r.pack() for r in fmap.log]
                         != wrong["LOG"] else []) != []

    # diagnostic repeats of a read-only element form one chain
    chained.mode = MODE_DIAG
    chained.diag = 1
    chained.diag_repeats = 4
    run = interpret(program, chained)
    assert run.diagnostic and len(run.passes) == 4
    assert {steps[0].chain for steps in run.passes} == {0}
    assert [steps[0].iteration for steps in run.passes] == [0, 1, 2, 3]
    chained.diag = 3
    assert len({steps[0].chain for steps in interpret(program, chained).passes}) == 4
    chained.diag = 4
    assert interpret(program, chained).error == ERR_OPCODE
    print("ow_ref self-check passed")


if __name__ == "__main__":
    self_check()
