# ============================================================================
# walk_model.py : element walk and program reference model
# ============================================================================
"""Step stream of a program as the interface specification defines it.

Sections used: 5.1 (physical address), 6.1 (instructions), 6.2 (element
walk), 6.3 (loops), 6.4 (hammer and pause), 6.5 (program errors), 6.6
(diagnostic mode), 4.4 (error codes) and 10.1 (pass boundaries). The fence
after a PAUSE and the empty HAMMER are design rules, marked where they are
applied.
"""

import itertools

# ============================================================================
# Constants
# ============================================================================
FIELDS = ("col", "row", "ba", "bg", "rank")
WIDTHS = {"col": 7, "row": 17, "ba": 2, "bg": 2, "rank": 2}
LSB = {"col": 0, "row": 7, "ba": 24, "bg": 26, "rank": 28}

NESTING = {
    0: ("col", "bg", "ba", "row", "rank"),
    1: ("row", "col", "bg", "ba", "rank"),
    2: ("bg", "ba", "col", "row", "rank"),
}
NESTING[3] = NESTING[0]

OPC_END, OPC_ELEMENT, OPC_LOOP, OPC_HAMMER, OPC_PAUSE = range(5)
MODE_OFFLINE, MODE_ONLINE, MODE_DIAG = range(3)

ERR_NONE = 0
ERR_OPCODE = 1
ERR_EMPTY_ELEMENT = 2
ERR_LOOP = 3
ERR_RANGE = 4
ERR_WINDOW = 5

BG_NONE = 7
PROG_DEPTH = 64
LOOP_DEPTH = 4
ITER_MOD = 2048


# ============================================================================
# Physical addresses
# ============================================================================
def pack_phys(fields):
    value = 0
    for name in FIELDS:
        value |= (fields[name] & ((1 << WIDTHS[name]) - 1)) << LSB[name]
    return value


def unpack_phys(value):
    return {name: (value >> LSB[name]) & ((1 << WIDTHS[name]) - 1)
            for name in FIELDS}


def walk(first, last, fast, down):
    """Physical addresses of one element pass, in visiting order.

    first and last are dicts of field values. The product runs slowest field
    first, so the fastest field varies fastest. The down order is the up
    order reversed.
    """
    nesting = NESTING[fast]
    slow_to_fast = list(reversed(nesting))
    spans = [range(first[name], last[name] + 1) for name in slow_to_fast]
    visits = [pack_phys(dict(zip(slow_to_fast, combo)))
              for combo in itertools.product(*spans)]
    if down:
        visits.reverse()
    return visits


# ============================================================================
# Instruction encoding
# ============================================================================
def element(range_sel, ops, down=0, fast=0, background=0, op_count=None):
    """ops: list of (write, invert)."""
    count = len(ops) if op_count is None else op_count
    word = (OPC_ELEMENT << 60) | (range_sel & 3) | ((down & 1) << 2)
    word |= (fast & 3) << 3 | (background & 7) << 5 | (count & 7) << 8
    for k, (write, invert) in enumerate(ops[:6]):
        word |= (write & 1) << (11 + 2 * k) | (invert & 1) << (12 + 2 * k)
    return word


def loop(last, count):
    return (OPC_LOOP << 60) | (last & 0x3F) | (count & 0xFFFF) << 16


def hammer(row_a, row_b, ba, bg, rank, pairs):
    return ((OPC_HAMMER << 60) | (row_a & 0x1FFFF) | (row_b & 0x1FFFF) << 17 |
            (ba & 3) << 34 | (bg & 3) << 36 | (rank & 3) << 38 |
            (pairs & 0xFFFFF) << 40)


def pause(cycles):
    return (OPC_PAUSE << 60) | (cycles & 0xFFFFFFFF)


def end():
    return OPC_END << 60


# ============================================================================
# Program model
# ============================================================================
class Config:
    """Registers that the sequencer reads.

    ranges: four (first, last) pairs of field dicts. geometry: dict of last
    values. windows: four (valid, rank, row_first, row_last).
    """

    def __init__(self, ranges, geometry, mode=MODE_OFFLINE, windows=None,
                 diag_index=0):
        self.ranges = ranges
        self.geometry = geometry
        self.mode = mode
        self.windows = windows or [(0, 0, 0, 0)] * 4
        self.diag_index = diag_index


class Outcome:
    def __init__(self, steps, error=ERR_NONE, index=0):
        self.steps = steps
        self.error = error
        self.index = index


def _decode_element(word):
    count = (word >> 8) & 7
    ops = [((word >> (11 + 2 * k)) & 1, (word >> (12 + 2 * k)) & 1)
           for k in range(6)]
    return {
        "range": word & 3,
        "down": (word >> 2) & 1,
        "fast": (word >> 3) & 3,
        "background": (word >> 5) & 7,
        "count": count,
        "ops": ops[:count] if 1 <= count <= 6 else [],
    }


def _element_error(cfg, fields):
    if fields["count"] == 0 or fields["count"] > 6:
        return ERR_EMPTY_ELEMENT
    first, last = cfg.ranges[fields["range"]]
    for name in FIELDS:
        if first[name] > last[name] or last[name] > cfg.geometry[name]:
            return ERR_RANGE
    if cfg.mode in (MODE_ONLINE, MODE_DIAG):
        inside = any(
            valid and first["rank"] == rank and last["rank"] == rank and
            row_first <= first["row"] and last["row"] <= row_last
            for valid, rank, row_first, row_last in cfg.windows)
        if not inside:
            return ERR_WINDOW
    return ERR_NONE


def _hammer_error(cfg, word):
    fields = _decode_hammer(word)
    for name in ("rank", "bg", "ba"):
        if fields[name] > cfg.geometry[name]:
            return ERR_RANGE
    rows = (fields["row_a"], fields["row_b"])
    if any(row > cfg.geometry["row"] for row in rows):
        return ERR_RANGE
    if cfg.mode in (MODE_ONLINE, MODE_DIAG):
        inside = any(
            valid and rank == fields["rank"] and
            all(row_first <= row <= row_last for row in rows)
            for valid, rank, row_first, row_last in cfg.windows)
        if not inside:
            return ERR_WINDOW
    return ERR_NONE


def _decode_hammer(word):
    return {
        "row_a": word & 0x1FFFF,
        "row_b": (word >> 17) & 0x1FFFF,
        "ba": (word >> 34) & 3,
        "bg": (word >> 36) & 3,
        "rank": (word >> 38) & 3,
        "pairs": (word >> 40) & 0xFFFFF,
    }


class _Passes:
    """Fence state across pass boundaries (section 10.1).

    Two rules here are design rules of the sequencer, not of the
    specification: the first step after a PAUSE carries fence, and a HAMMER
    with pair count 0 leaves the fence state as it was.
    """

    def __init__(self):
        self.steps = []
        self.previous_write = False
        self.after_pause = False

    def element(self, cfg, index, iteration, fields):
        first, last = cfg.ranges[fields["range"]]
        writes = any(write for write, _ in fields["ops"])
        reads = any(not write for write, _ in fields["ops"])
        background = fields["background"]
        if background > 4:
            background = 0
        addresses = walk(first, last, fields["fast"], fields["down"])
        for number, phys in enumerate(addresses):
            fence = number == 0 and (writes or self.previous_write or
                                     self.after_pause)
            self.steps.append({
                "phys": phys,
                "ops": list(fields["ops"]),
                "background": background,
                "element": index,
                "iteration": iteration % ITER_MOD,
                "fence": int(fence),
                "row_order": int(writes and reads),
            })
        self.previous_write = writes
        self.after_pause = False

    def hammer(self, index, iteration, word):
        fields = _decode_hammer(word)
        row_a, row_b = fields["row_a"], fields["row_b"]
        ba, bg, rank = fields["ba"], fields["bg"], fields["rank"]
        pairs = fields["pairs"]
        for _ in range(pairs):
            for row in (row_a, row_b):
                self.steps.append({
                    "phys": pack_phys({"col": 0, "row": row, "ba": ba,
                                       "bg": bg, "rank": rank}),
                    "ops": [(0, 0)],
                    "background": BG_NONE,
                    "element": index,
                    "iteration": iteration % ITER_MOD,
                    "fence": 1,
                    "row_order": 0,
                })
        # Design rule: an empty hammer is not a pass for the fence state
        if pairs:
            self.previous_write = False
            self.after_pause = False

    def pause(self):
        # Design rule: the next step after a pause carries fence
        self.previous_write = False
        self.after_pause = True


def run_program(program, cfg, diag_repeats=4, max_instructions=100000):
    """Steps and final error of a program, or of diag_repeats repeats in
    diagnostic mode (which in hardware runs until aborted)."""
    passes = _Passes()
    program = list(program) + [0] * (PROG_DEPTH - len(program))

    if cfg.mode == MODE_DIAG:
        index = cfg.diag_index
        word = program[index]
        if word >> 60 != OPC_ELEMENT:
            return Outcome(passes.steps, ERR_OPCODE, index)
        fields = _decode_element(word)
        error = _element_error(cfg, fields)
        if error:
            return Outcome(passes.steps, error, index)
        for repeat in range(diag_repeats):
            passes.element(cfg, index, repeat, fields)
        return Outcome(passes.steps)

    loops = []  # [first, last, count, iteration]
    pc = 0
    for _ in range(max_instructions):
        if pc >= PROG_DEPTH:
            return Outcome(passes.steps, ERR_OPCODE, PROG_DEPTH - 1)
        word = program[pc]
        opcode = word >> 60
        iteration = loops[-1][3] if loops else 0

        if opcode == OPC_END:
            return Outcome(passes.steps)
        if opcode == OPC_LOOP:
            last = word & 0x3F
            count = (word >> 16) & 0xFFFF
            if (count == 0 or last <= pc or len(loops) == LOOP_DEPTH or
                    (loops and last > loops[-1][1])):
                return Outcome(passes.steps, ERR_LOOP, pc)
            loops.append([pc + 1, last, count, 0])
            pc += 1
            continue
        if opcode == OPC_ELEMENT:
            fields = _decode_element(word)
            error = _element_error(cfg, fields)
            if error:
                return Outcome(passes.steps, error, pc)
            passes.element(cfg, pc, iteration, fields)
        elif opcode == OPC_HAMMER:
            error = _hammer_error(cfg, word)
            if error:
                return Outcome(passes.steps, error, pc)
            passes.hammer(pc, iteration, word)
        elif opcode == OPC_PAUSE:
            passes.pause()
        else:
            return Outcome(passes.steps, ERR_OPCODE, pc)

        # Loop ends, innermost first
        while loops and loops[-1][1] == pc:
            if loops[-1][3] + 1 < loops[-1][2]:
                loops[-1][3] += 1
                pc = loops[-1][0]
                break
            loops.pop()
        else:
            pc += 1
    raise RuntimeError("program did not end")
