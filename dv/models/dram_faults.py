# ============================================================================
# dram_faults.py : cell, row, column, lane and alias faults
# ============================================================================

from ow_ref import Phys, bus_bit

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
    print("dram_faults self-check passed")


if __name__ == "__main__":
    self_check()
