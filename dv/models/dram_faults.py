# ============================================================================
# dram_faults.py : cell, row, column, lane and alias faults
# ============================================================================

from ow_ref import (BG_SOLID, CLASS_CELL, CLASS_COLUMN, CLASS_DQ, CLASS_NAMES, CLASS_ROW,
                    Config, MODE_OFFLINE, Phys, Range, bus_bit, end, march_c_minus)

FULL_WORD = (1 << 576) - 1


class Cell:
    """One DRAM cell: rank, bank group, bank, row, DRAM column (8c+b) and lane."""
    __slots__ = ("rank", "bg", "ba", "row", "column", "lane")

    def __init__(self, rank, bg, ba, row, column, lane):
        self.rank, self.bg, self.ba, self.row = rank, bg, ba, row
        self.column, self.lane = column, lane

    def phys(self):
        return Phys(self.rank, self.bg, self.ba, self.row, self.column >> 3)

    def row_key(self):
        return self.phys().row_key()

    def bit(self):
        return 1 << bus_bit(self.column & 7, self.lane)

    def __repr__(self):
        return (f"Cell(rank={self.rank}, bg={self.bg}, ba={self.ba}, row={self.row}, "
                f"column={self.column}, lane={self.lane})")


def _beat_mask(beat):
    return (((1 << 64) - 1) << (64 * beat)) | (0xFF << (512 + 8 * beat))


def _lane_mask(lane):
    mask = 0
    for beat in range(8):
        mask |= 1 << bus_bit(beat, lane)
    return mask


# ============================================================================
# Fault classes
# ============================================================================
class StuckAt:
    kind = "stuck"

    def __init__(self, cell, value):
        self.cell, self.value = cell, value

    def victims(self):
        return [self.cell]


class Transition:
    """rising: a 0 to 1 write leaves 0. Otherwise a 1 to 0 write leaves 1."""
    kind = "transition"

    def __init__(self, cell, rising=True):
        self.cell, self.rising = cell, rising

    def victims(self):
        return [self.cell]


class Coupling:
    """A write transition of the aggressor forces (0 or 1) or inverts the victim.

    trigger is "rise", "fall" or "any". The victim must be in the aggressor's
    row. The victim is changed after the write lands, so a victim inside the
    written burst ends up with the forced value.
    """
    kind = "coupling"

    def __init__(self, aggressor, victim, trigger="rise", effect=1):
        if aggressor.row_key() != victim.row_key():
            raise ValueError("intra-row coupling needs both cells in one row")
        self.aggressor, self.victim = aggressor, victim
        self.trigger, self.effect = trigger, effect

    def victims(self):
        return [self.victim]


class RowFault:
    """Every cell of one row reads as value (0, 1) or inverted ("invert")."""
    kind = "row"

    def __init__(self, rank, bg, ba, row, value=0):
        self.key = Phys(rank, bg, ba, row, 0).row_key()
        self.rank, self.bg, self.ba, self.row, self.value = rank, bg, ba, row, value

    def victims(self):
        return []


class ColumnFault:
    """One DRAM column of one bank reads as value in every row, on the given lanes."""
    kind = "column"

    def __init__(self, rank, bg, ba, column, value=0, lanes=None):
        self.rank, self.bg, self.ba, self.column, self.value = rank, bg, ba, column, value
        lanes = range(72) if lanes is None else lanes
        self.mask = 0
        for lane in lanes:
            self.mask |= 1 << bus_bit(column & 7, lane)

    def victims(self):
        return []


class DeadLane:
    """A DQ lane reads as value on every beat of every address (of one rank if given)."""
    kind = "lane"

    def __init__(self, lane, value=0, rank=None):
        self.lane, self.value, self.rank = lane, value, rank
        self.mask = _lane_mask(lane)

    def victims(self):
        return []


class Alias:
    """Address b shares the storage of address a."""
    kind = "alias"

    def __init__(self, phys_a, phys_b):
        self.phys_a, self.phys_b = phys_a, phys_b

    def victims(self):
        return []


# ============================================================================
# Fault set
# ============================================================================
class DramFaults:
    """Fault set applied by BurstMemory on every write and read."""

    def __init__(self, address_map, faults=()):
        self.map = address_map
        self.faults = []
        self.active = False
        self._stuck = {}
        self._transition = {}
        self._coupling = {}
        self._rows = {}
        self._columns = {}
        self._lanes = []
        self._alias = {}
        for fault in faults:
            self.add(fault)

    def add(self, fault):
        self.faults.append(fault)
        self.active = True
        if fault.kind == "stuck":
            self._stuck.setdefault(fault.cell.phys().pack(), []).append(fault)
        elif fault.kind == "transition":
            self._transition.setdefault(fault.cell.phys().pack(), []).append(fault)
        elif fault.kind == "coupling":
            self._coupling.setdefault(fault.aggressor.phys().pack(), []).append(fault)
        elif fault.kind == "row":
            self._rows[fault.key] = fault
        elif fault.kind == "column":
            key = (fault.rank, fault.bg, fault.ba, fault.column >> 3)
            self._columns.setdefault(key, []).append(fault)
        elif fault.kind == "lane":
            self._lanes.append(fault)
        elif fault.kind == "alias":
            self._alias[self.map.encode(fault.phys_b)] = self.map.encode(fault.phys_a)

    def storage_key(self, memory, key, phys):
        return self._alias.get(key, key)

    def on_write(self, memory, phys, old, new):
        packed = phys.pack()
        word = new
        for fault in self._transition.get(packed, ()):
            bit = fault.cell.bit()
            if fault.rising and not old & bit and new & bit:
                word &= ~bit
            elif not fault.rising and old & bit and not new & bit:
                word |= bit
        for fault in self._stuck.get(packed, ()):
            bit = fault.cell.bit()
            word = word | bit if fault.value else word & ~bit
        changed = old ^ word
        couplings = self._coupling.get(packed, ())
        if not couplings or not changed:
            return word
        for fault in couplings:
            bit = fault.aggressor.bit()
            if not changed & bit:
                continue
            rose = bool(word & bit)
            if fault.trigger == "rise" and not rose or fault.trigger == "fall" and rose:
                continue
            victim_phys = fault.victim.phys()
            victim_bit = fault.victim.bit()
            if victim_phys.pack() == packed:
                word = self._couple(word, victim_bit, fault.effect)
            else:
                key = self.map.encode(victim_phys)
                key = self._alias.get(key, key)
                memory.store[key] = self._couple(memory.store.get(key, 0), victim_bit,
                                                 fault.effect)
        return word

    @staticmethod
    def _couple(word, bit, effect):
        if effect == "invert":
            return word ^ bit
        return word | bit if effect else word & ~bit

    def on_read(self, phys, word):
        packed = phys.pack()
        for fault in self._stuck.get(packed, ()):
            bit = fault.cell.bit()
            word = word | bit if fault.value else word & ~bit
        row = self._rows.get(packed >> 7)
        if row is not None:
            if row.value == "invert":
                word ^= FULL_WORD
            else:
                word = FULL_WORD if row.value else 0
        for fault in self._columns.get((phys.rank, phys.bg, phys.ba, phys.col), ()):
            word = word | fault.mask if fault.value else word & ~fault.mask
        for fault in self._lanes:
            if fault.rank is None or fault.rank == phys.rank:
                word = word | fault.mask if fault.value else word & ~fault.mask
        return word


# ============================================================================
# Diagnosis fault sets
# ============================================================================
EXPECTED_CLASS = {"stuck": CLASS_CELL, "transition": CLASS_CELL, "coupling": CLASS_CELL,
                  "row": CLASS_ROW, "column": CLASS_COLUMN, "lane": CLASS_DQ}
DIAG_KINDS  = ("stuck", "transition", "coupling", "row", "column", "lane")
DIAG_ROWS   = 4
DIAG_COLS   = 4
READ_PASSES = 5


def diagnosis_config(rng):
    """One bank of DIAG_ROWS rows and DIAG_COLS burst columns, thresholds that part the classes.

    A whole row fails all 5 reads of each of its columns and a whole column all 5
    reads of each row, so TR and TC sit at exactly those counts. Anything else
    stays below them with at most three faults, because faults are placed apart
    (see random_fault_set). TL sits above what three cells can reach on one lane
    and below the qualified fails of a dead lane.
    """
    cfg = Config()
    cfg.mode = MODE_OFFLINE
    cfg.seed = rng.getrandbits(64)
    while True:
        cfg.bg_word = rng.getrandbits(72)
        if 8 <= cfg.bg_word.bit_count() <= 64:
            break
    cfg.geometry = Phys(rank=1, bg=3, ba=3, row=0x3F, col=0x1F)
    first = Phys(rng.randrange(2), rng.randrange(4), rng.randrange(4),
                 rng.randrange(0x40 - DIAG_ROWS + 1), rng.randrange(0x20 - DIAG_COLS + 1))
    last = Phys(first.rank, first.bg, first.ba, first.row + DIAG_ROWS - 1,
                first.col + DIAG_COLS - 1)
    cfg.ranges[0] = Range(first, last)
    cfg.storm_lane = 12
    cfg.storm_row = READ_PASSES * DIAG_COLS
    cfg.storm_col = READ_PASSES * DIAG_ROWS
    return cfg


def diagnosis_program():
    return march_c_minus(0, BG_SOLID) + [end()]


def random_fault_set(rng, cfg):
    """One to three faults of the six diagnosed classes, placed apart.

    Row, column and lane faults are drawn first, on distinct rows, burst
    columns and lanes. Cells are then kept off those rows, burst columns and
    lanes, because a cell under a larger fault fails in the same reads and
    cannot be told from it. A coupled pair lies in two bursts of one row. In
    one burst the pair is written together, and a solid background can hide
    the coupling from March C-.
    """
    region = cfg.ranges[0]
    rank, bg, ba = region.first.rank, region.first.bg, region.first.ba
    rows = list(range(region.first.row, region.last.row + 1))
    cols = list(range(region.first.col, region.last.col + 1))
    kinds = [rng.choice(DIAG_KINDS) for _ in range(rng.randint(1, 3))]
    kinds.sort(key=lambda kind: EXPECTED_CLASS[kind] == CLASS_CELL)
    used_rows, used_cols, used_lanes = set(), set(), set()
    faults = []

    def free_cell(row=None, other_than=None):
        while True:
            cell_row = rng.choice(rows) if row is None else row
            col = rng.choice(cols)
            lane = rng.randrange(72)
            if (cell_row in used_rows or col in used_cols or lane in used_lanes
                    or col == other_than):
                continue
            return Cell(rank, bg, ba, cell_row, 8 * col + rng.randrange(8), lane)

    for kind in kinds:
        if kind == "row":
            free = [row for row in rows if row not in used_rows]
            if len(free) <= 1:
                kind = "stuck"
            else:
                row = rng.choice(free)
                used_rows.add(row)
                faults.append(RowFault(rank, bg, ba, row, rng.choice((0, 1, "invert"))))
                continue
        if kind == "column":
            free = [col for col in cols if col not in used_cols]
            if len(free) <= 1:
                kind = "stuck"
            else:
                col = rng.choice(free)
                used_cols.add(col)
                faults.append(ColumnFault(rank, bg, ba, 8 * col + rng.randrange(8),
                                          rng.randrange(2)))
                continue
        if kind == "lane":
            lane = rng.choice([lane for lane in range(72) if lane not in used_lanes])
            used_lanes.add(lane)
            faults.append(DeadLane(lane, rng.randrange(2)))
            continue
        cell = free_cell()
        if kind == "stuck":
            faults.append(StuckAt(cell, rng.randrange(2)))
        elif kind == "transition":
            faults.append(Transition(cell, rising=bool(rng.randrange(2))))
        else:
            other = free_cell(cell.row, other_than=cell.column >> 3)
            faults.append(Coupling(cell, other, rng.choice(("rise", "fall", "any")),
                                   rng.choice((0, 1, "invert"))))
    return faults


def fault_records(fault, log):
    """Indices of the data-fail records that show this fault."""
    hits = []
    for index, record in enumerate(log):
        if record.kind != 0:
            continue
        phys = record.phys
        if fault.kind == "row":
            match = phys.row_key() == fault.key
        elif fault.kind == "column":
            match = ((phys.rank, phys.bg, phys.ba, phys.col)
                     == (fault.rank, fault.bg, fault.ba, fault.column >> 3)
                     and (record.beat_mask >> (fault.column & 7)) & 1)
        elif fault.kind == "lane":
            match = ((record.dq_mask >> fault.lane) & 1
                     and (fault.rank is None or fault.rank == phys.rank))
        else:
            victim = fault.victims()[0]
            match = (phys == victim.phys() and (record.dq_mask >> victim.lane) & 1
                     and (record.beat_mask >> (victim.column & 7)) & 1)
        if match:
            hits.append(index)
    return hits


def score_fault_set(faults, log, classes):
    """Per fault (expected class, classes seen, correct) against the injected list.

    The records that show this fault and no fault of another class decide. A
    fault with no such record is judged on every record that shows it. A
    fault is correct when it has records and each of them carries its
    expected class.
    """
    shown = [set(fault_records(fault, log)) for fault in faults]
    verdicts = []
    for index, fault in enumerate(faults):
        others = set().union(*(shown[k] for k in range(len(faults))
                               if EXPECTED_CLASS[faults[k].kind] != EXPECTED_CLASS[fault.kind]))
        basis = sorted(shown[index] - others) or sorted(shown[index])
        seen = [classes[record] for record in basis]
        expected = EXPECTED_CLASS[fault.kind]
        verdicts.append((expected, seen, bool(seen) and all(c == expected for c in seen)))
    return verdicts


def describe(fault):
    if fault.kind in ("stuck",):
        return f"stuck-at {fault.value} {fault.cell}"
    if fault.kind == "transition":
        return f"transition {'up' if fault.rising else 'down'} {fault.cell}"
    if fault.kind == "coupling":
        return (f"coupling {fault.trigger}/{fault.effect} {fault.aggressor} -> "
                f"{fault.victim}")
    if fault.kind == "row":
        return (f"row {fault.value} rank {fault.rank} bg {fault.bg} ba {fault.ba} "
                f"row {fault.row}")
    if fault.kind == "column":
        return (f"column {fault.value} rank {fault.rank} bg {fault.bg} ba {fault.ba} "
                f"column {fault.column}")
    return f"dead DQ {fault.lane} at {fault.value}"


def verdict_text(faults, verdicts):
    parts = []
    for fault, (expected, seen, ok) in zip(faults, verdicts):
        histogram = {}
        for value in seen:
            histogram[CLASS_NAMES[value]] = histogram.get(CLASS_NAMES[value], 0) + 1
        parts.append(f"{describe(fault)}: expected {CLASS_NAMES[expected]}, seen "
                     f"{histogram or 'no record'}{'' if ok else ' MISS'}")
    return "; ".join(parts)


# ============================================================================
# Self-check: March C- in program order against each fault class
# ============================================================================
def software_run(cfg, program, faults):
    from ddr_ctrl import BurstMemory
    from ow_ref import ReferenceModel, burst_to_bus, expected_burst

    memory = BurstMemory(cfg.map, DramFaults(cfg.map, faults))
    reference = ReferenceModel(cfg, program)
    read_id = 0
    for step in reference.run.steps():
        addr = cfg.map.encode(step.phys)
        for write, invert in step.ops:
            if write:
                memory.write(addr, burst_to_bus(expected_burst(
                    cfg.seed, cfg.bg_word, step.phys, step.background, invert)))
            else:
                reference.on_ar(read_id, addr)
                reference.on_r(read_id, memory.read(addr)[0], 0)
                read_id = (read_id + 1) & 0x7F
    return reference


def self_check():
    from ow_ref import BG_KEYED, BG_SOLID, Config, Phys, Range, end, march_c_minus

    cfg = Config()
    cfg.seed = 0x0123456789ABCDEF
    cfg.bg_word = 0x5A_F0F0_0FF0_3C3C_A5A5
    cfg.geometry = Phys(rank=0, bg=1, ba=1, row=3, col=3)
    cfg.ranges[0] = Range(Phys(0, 0, 0, 0, 0), Phys(0, 1, 1, 3, 3))
    for background in (BG_SOLID, BG_KEYED):
        program = march_c_minus(0, background) + [end()]
        clean = software_run(cfg, program, [])
        assert not clean.fmap.log and not clean.errors, "fault-free run logged"
        assert clean.fmap.read_count == 5 * 64

    program = march_c_minus(0, BG_SOLID) + [end()]
    cases = [
        StuckAt(Cell(0, 1, 0, 2, 13, 70), 1),
        StuckAt(Cell(0, 0, 1, 1, 0, 5), 0),
        Transition(Cell(0, 1, 1, 3, 31, 40), rising=True),
        Transition(Cell(0, 0, 0, 0, 9, 66), rising=False),
        Coupling(Cell(0, 0, 0, 1, 8, 3), Cell(0, 0, 0, 1, 17, 3), "rise", 0),
        Coupling(Cell(0, 1, 0, 2, 20, 12), Cell(0, 1, 0, 2, 19, 12), "fall", "invert"),
        Coupling(Cell(0, 0, 1, 0, 2, 7), Cell(0, 0, 1, 0, 2, 8), "any", 1),
        RowFault(0, 1, 1, 2, 0),
        ColumnFault(0, 0, 1, 13, 1),
        DeadLane(35, 0),
    ]
    for fault in cases:
        run = software_run(cfg, program, [fault])
        assert run.fmap.fail_count, f"{fault.kind} not caught"
        for victim in fault.victims():
            hit = [r for r in run.fmap.log
                   if r.phys == victim.phys() and (r.dq_mask >> victim.lane) & 1
                   and (r.beat_mask >> (victim.column & 7)) & 1]
            assert hit, f"{fault.kind} victim {victim} not in the log"

    alias = software_run(cfg, program, [Alias(Phys(0, 0, 0, 0, 1), Phys(0, 0, 0, 3, 1))])
    assert alias.fmap.fail_count, "alias not caught"

    # diagnosis scoring on sets with one fault of each class
    import random
    cfg = diagnosis_config(random.Random(3))
    first = cfg.ranges[0].first
    rank, bg, ba, row, col = first.rank, first.bg, first.ba, first.row, first.col
    sets = [
        [DeadLane(9, 1), RowFault(rank, bg, ba, row + 1, "invert"),
         ColumnFault(rank, bg, ba, 8 * (col + 2) + 4, 0)],
        [StuckAt(Cell(rank, bg, ba, row + 3, 8 * col + 1, 70), 0),
         Transition(Cell(rank, bg, ba, row, 8 * (col + 1) + 7, 33), rising=True),
         Coupling(Cell(rank, bg, ba, row + 2, 8 * col, 5),
                  Cell(rank, bg, ba, row + 2, 8 * (col + 3) + 2, 61), "rise", "invert")],
    ]
    for faults in sets:
        run = software_run(cfg, diagnosis_program(), faults)
        verdicts = score_fault_set(faults, run.fmap.log, run.fmap.classify())
        assert all(ok for _, _, ok in verdicts), verdict_text(faults, verdicts)
    print("dram_faults self-check passed")


if __name__ == "__main__":
    self_check()
