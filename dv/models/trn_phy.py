# ============================================================================
# trn_phy.py : PHY and DDR4 DRAM model behind ow_trn_top
# ============================================================================

import random
from collections import deque

RANKS         = 4
BYTES         = 9
BITS          = 72
BEATS         = 8
PHASES        = 4
TAPS_PER_CK   = 128
TAPS_PER_UI   = 64
M72           = (1 << BITS) - 1
M576          = (1 << (BEATS * BITS)) - 1
PHASE_DATA_W  = 144
PHASE_MASK_W  = 18
ADDR_W        = 17
REPLICATE     = sum(1 << (BITS * beat) for beat in range(BEATS))

# code kinds and fields
CODE_WL, CODE_GATE, CODE_RD_DQS, CODE_WR_DQ = 0, 1, 2, 3
CODE_RD_VREF, CODE_RD_DESKEW, CODE_WR_DESKEW = 4, 5, 6
CODE_NAMES = ("WL", "GATE", "RD_DQS", "WR_DQ", "RD_VREF", "RD_DESKEW", "WR_DESKEW")
CODE_MAX   = (511, 2047, 127, 127, 63, 63, 63)
CODE_PER_BIT = (False, False, False, False, False, True, True)
CODE_APPLY_CYCLES = 4

# eye model
READ_HALF      = 20     # half width of a read eye at the byte's Vref optimum, taps
WRITE_HALF     = 20     # half width of a write eye at the rank's VrefDQ optimum
VREF_SLOPE_NUM = 3      # half width lost per Vref code of offset is 3/2 tap
VREF_SLOPE_DEN = 2
GATE_WINDOW    = 64     # data is lost when the gate is this far from the preamble middle
GATE_OUT_OF_REACH = 2048 + 128   # round trip past the gate field, no preamble seen
PHY_READ_VREF_DEFAULT = 32

# Early and late samplers sit half an eye width either side of the sample
# point, so each flag is set exactly when the point is off center on its side
# (plus the sampler's own +-1 tap jitter). The gate samplers sit 64 taps either
# side of the gate: the early one sees the level before the preamble when the
# gate is early of the preamble middle, the late one the first toggle when it
# is late.
GATE_FLAG_OFFSET = 64

# PHY latencies in DFI cycles
READ_LATENCY     = 8    # first rddata_en phase received to the whole burst on rddata
WL_PHY_DELAY     = 1    # added to ceil(tWLO / 4) for the write-leveling sample

# The refresh count runs on the model's own tREFI grid, whose phase differs
# from the block's interval timer and the controller's, so one refresh more
# than the eight allowed either way is taken as grid phase.
REFRESH_OWED_LIMIT   = 9
REFRESH_PULLED_LIMIT = 9

# MPR page 0 after power-up (JEDEC defaults)
MPR_DEFAULT = [0x55, 0x33, 0x0F, 0x00]

# DDR4 command decode with act_n high: (RAS_n, CAS_n, WE_n)
CMD_MRS, CMD_REF, CMD_PRE, CMD_WR, CMD_RD, CMD_NOP, CMD_ZQ, CMD_ACT, CMD_RFU = range(9)
CMD_NAMES = ("MRS", "REF", "PRE", "WR", "RD", "NOP", "ZQ", "ACT", "RFU")
DECODE = {0b000: CMD_MRS, 0b001: CMD_REF, 0b010: CMD_PRE, 0b100: CMD_WR,
          0b101: CMD_RD, 0b111: CMD_NOP, 0b110: CMD_ZQ, 0b011: CMD_RFU}


# ============================================================================
# Timing set, in CK
# ============================================================================
class Timing:
    FIELDS = ("t_mrd", "t_mod", "t_rcd", "t_rp", "t_ras", "t_ccd_s", "t_ccd_l", "t_wtr_s",
              "t_wtr_l", "t_rtp", "t_wr", "t_wlmrd", "t_rfc", "t_wlo", "t_mprr", "t_refi",
              "t_vrefdqe", "cl", "cwl", "t_phy_wrlat", "t_rddata_en")
    DEFAULTS = (8, 24, 16, 16, 39, 4, 6, 3, 9, 9, 18, 40, 420, 12, 1, 9360, 180, 16, 12, 10, 14)

    def __init__(self, **values):
        for name, default in zip(self.FIELDS, self.DEFAULTS):
            setattr(self, name, values.pop(name, default))
        if values:
            raise ValueError(f"unknown timing fields {sorted(values)}")

    def cycles(self, name):
        return -(-getattr(self, name) // PHASES)


# Mission mode-register values of the register reset (DDR4-2400, CL 16, CWL 12,
# MR6 VrefDQ range 1 value 24 with tCCD_L 6)
MR_MISSION = (0x0834, 0x0301, 0x0018, 0x0000, 0x0000, 0x0400, 0x0818)


# ============================================================================
# Drift ramps
# ============================================================================
class Ramp:
    """Triangle drift: rises one tap every `period` cycles up to +amplitude,
    turns, falls to -amplitude, and so on. Starts at zero at `start`."""

    __slots__ = ("period", "amplitude", "start", "sign")

    def __init__(self, period, amplitude, start=0, sign=1):
        self.period = max(1, period)
        self.amplitude = amplitude
        self.start = start
        self.sign = sign

    def value(self, cycle):
        if self.amplitude <= 0 or cycle <= self.start:
            return 0
        steps = (cycle - self.start) // self.period
        span = 4 * self.amplitude
        position = (steps + self.amplitude) % span
        if position < 2 * self.amplitude:
            level = position - self.amplitude
        else:
            level = 3 * self.amplitude - position
        return self.sign * level


# ============================================================================
# Skews of one channel and the codes they call for
# ============================================================================
class SkewSet:
    """Per-rank delays, eye centers and Vref optima of the modeled channel.

    Read eye centers are in read DQS taps with deskew 0, write eye centers in
    write DQ taps with deskew 0. A half width of None is a dead bit.
    """

    def __init__(self, seed=1, ranks=1, mission_mr6=MR_MISSION[6], far_read_vref=(),
                 fly_by_over_ck=(), fly_by_top=(), dead_read=(), dead_write=(),
                 narrow_read=(), narrow_write=(), read_vref_optimum=None, dead_wl=(),
                 dead_gate=(), narrow_read_bytes=(), narrow_write_bytes=()):
        rng = random.Random(seed)
        self.seed = seed
        self.ranks = ranks
        self.fly_by = [[0] * BYTES for _ in range(RANKS)]
        self.round_trip = [[0] * BYTES for _ in range(RANKS)]
        self.read_center = [[0] * BITS for _ in range(RANKS)]
        self.write_center = [[0] * BITS for _ in range(RANKS)]
        self.read_half = [[READ_HALF] * BITS for _ in range(RANKS)]
        self.write_half = [[WRITE_HALF] * BITS for _ in range(RANKS)]
        self.read_vref_optimum = [[0] * BYTES for _ in range(RANKS)]
        self.write_vref_optimum = [0] * RANKS
        mission_vref = mission_mr6 & 0x3F

        # read Vref optimum per byte, shared by the ranks
        for byte in range(BYTES):
            if read_vref_optimum is not None:
                optimum = read_vref_optimum[byte]
            elif byte in far_read_vref:
                optimum = rng.choice((20, 21, 43, 44))
            else:
                optimum = rng.randint(PHY_READ_VREF_DEFAULT - 8, PHY_READ_VREF_DEFAULT + 6)
            for rank in range(RANKS):
                self.read_vref_optimum[rank][byte] = optimum

        for rank in range(RANKS):
            self.write_vref_optimum[rank] = min(30, max(16, mission_vref + rng.randint(-6, 6)))
            write_half_now = self.half_width(WRITE_HALF, mission_vref, self.write_vref_optimum[rank])
            low = max(24, 32 - write_half_now + 2)
            high = 32 + write_half_now - 2
            for byte in range(BYTES):
                # fly-by phase kept off the CK edge so that leveling is unambiguous
                while True:
                    if (rank, byte) in fly_by_top or byte in fly_by_top:
                        fly = rng.randint(384 + 8, 500)
                    elif (rank, byte) in fly_by_over_ck or byte in fly_by_over_ck:
                        fly = rng.randint(132, 250)
                    else:
                        fly = rng.randint(8, 250)
                    if 6 <= fly % TAPS_PER_CK <= 122:
                        break
                self.fly_by[rank][byte] = fly
                self.round_trip[rank][byte] = rng.randint(200, 1700)

                # read eyes, the latest bit fixes the byte code
                latest = rng.randint(44, 100)
                latest_bit = rng.randrange(8)
                for bit in range(8):
                    index = byte * 8 + bit
                    self.read_center[rank][index] = latest if bit == latest_bit else \
                        latest - rng.randint(0, 16)

                # write eyes, inside the eye at the default write DQ delay of 32
                first = rng.randint(low, min(high, low + 8))
                first_bit = rng.randrange(8)
                for bit in range(8):
                    index = byte * 8 + bit
                    self.write_center[rank][index] = first if bit == first_bit else \
                        rng.randint(first, high)

        for rank, bit in dead_read:
            self.read_half[rank][bit] = None
        for rank, bit in dead_write:
            self.write_half[rank][bit] = None
        for rank, bit, half in narrow_read:
            self.read_half[rank][bit] = half
        for rank, bit, half in narrow_write:
            self.write_half[rank][bit] = half
        for rank, byte, half in narrow_read_bytes:
            for bit in range(byte * 8, byte * 8 + 8):
                self.read_half[rank][bit] = half

        # A byte in narrow_write_vref has its own write half width at every
        # VrefDQ value except one, where the eye is as the rank's.
        self.narrow_write_vref = {(rank, byte): (half, open_vref)
                                  for rank, byte, half, open_vref in narrow_write_bytes}

        # dead bytes: a leveling sample stuck at 0, a DQS that never shows a preamble
        self.dead_wl = set(dead_wl)
        self.dead_gate = set(dead_gate)

    def write_half_at(self, rank, bit, vref):
        narrow = self.narrow_write_vref.get((rank, bit // 8))
        if narrow is not None and vref != narrow[1]:
            return narrow[0]
        return self.half_width(self.write_half[rank][bit], vref, self.write_vref_optimum[rank])

    def gate_out_of_reach(self, rank, byte):
        """Moves the byte's read preamble past the end of the gate field."""
        self.round_trip[rank][byte] = GATE_OUT_OF_REACH

    @staticmethod
    def half_width(base, vref, optimum):
        if base is None:
            return -1
        return base - (VREF_SLOPE_NUM * abs(vref - optimum)) // VREF_SLOPE_DEN

    # ------------------------------------------------------------------------
    # Codes called for by the skews
    # ------------------------------------------------------------------------
    def expected_wl(self, rank, byte):
        return self.fly_by[rank][byte]

    def expected_gate(self, rank, byte):
        return self.round_trip[rank][byte] + TAPS_PER_CK // 2

    def live_read_bits(self, rank, byte):
        return [i for i in range(byte * 8, byte * 8 + 8) if self.read_half[rank][i] is not None]

    def live_write_bits(self, rank, byte):
        return [i for i in range(byte * 8, byte * 8 + 8) if self.write_half[rank][i] is not None]

    def expected_read(self, rank, byte):
        """Read DQS code and per-bit deskews that center every live bit."""
        bits = self.live_read_bits(rank, byte)
        code = max(self.read_center[rank][i] for i in bits) if bits else 0
        deskew = [code - self.read_center[rank][i] if i in bits else 0
                  for i in range(byte * 8, byte * 8 + 8)]
        return code, deskew

    def expected_write(self, rank, byte):
        bits = self.live_write_bits(rank, byte)
        code = min(self.write_center[rank][i] for i in bits) if bits else 32
        deskew = [self.write_center[rank][i] - code if i in bits else 0
                  for i in range(byte * 8, byte * 8 + 8)]
        return code, deskew

    def expected_read_vref(self, rank, byte):
        return self.read_vref_optimum[rank][byte]

    def expected_write_vref(self, rank):
        return self.write_vref_optimum[rank]

    def trained_codes(self, rank, mission_mr6=MR_MISSION[6]):
        """Code kind -> list of values that a perfect training leaves."""
        codes = {kind: [0] * (BITS if CODE_PER_BIT[kind] else BYTES) for kind in range(7)}
        for byte in range(BYTES):
            codes[CODE_WL][byte] = self.expected_wl(rank, byte)
            codes[CODE_GATE][byte] = self.expected_gate(rank, byte)
            code, deskew = self.expected_read(rank, byte)
            codes[CODE_RD_DQS][byte] = code
            codes[CODE_RD_DESKEW][byte * 8:byte * 8 + 8] = deskew
            codes[CODE_RD_VREF][byte] = self.expected_read_vref(rank, byte)
            code, deskew = self.expected_write(rank, byte)
            codes[CODE_WR_DQ][byte] = code
            codes[CODE_WR_DESKEW][byte * 8:byte * 8 + 8] = deskew
        return codes

    def describe(self, rank=0):
        lines = [f"skew set {self.seed}, rank {rank}: write Vref optimum "
                 f"{self.write_vref_optimum[rank]}"]
        for byte in range(BYTES):
            read_code, _ = self.expected_read(rank, byte)
            write_code, _ = self.expected_write(rank, byte)
            lines.append(f"  byte {byte}: fly-by {self.fly_by[rank][byte]:3} round trip "
                         f"{self.round_trip[rank][byte]:4} read {read_code:3} write "
                         f"{write_code:3} read Vref {self.read_vref_optimum[rank][byte]:2}")
        return "\n".join(lines)


# ============================================================================
# Burst layout helpers
# ============================================================================
def burst_from_phases(first, second, phase):
    """Burst (bit b*72+d) from the data words of the cycle of its first
    enable phase and of the next cycle."""
    if phase == 0:
        return first
    low = phase * PHASE_DATA_W
    return (first >> low) | ((second & ((1 << low) - 1)) << (PHASES * PHASE_DATA_W - low))


def mask_from_phases(first, second, phase):
    if phase == 0:
        return first
    low = phase * PHASE_MASK_W
    return (first >> low) | ((second & ((1 << low) - 1)) << (PHASES * PHASE_MASK_W - low))


def byte_mask_to_bits(mask):
    """DFI data mask (bit beat*9+byte) to a 576-bit mask of the masked DQ."""
    bits = 0
    for beat in range(BEATS):
        value = (mask >> (beat * BYTES)) & 0x1FF
        if value:
            for byte in range(BYTES):
                if value >> byte & 1:
                    bits |= 0xFF << (beat * BITS + byte * 8)
    return bits


def mpr_burst(page, location_offset=0, fmt=2):
    """MPR read data. Staggered format: DQ d returns location (d + BA) mod 4,
    most significant bit first. Serial: every DQ returns location BA."""
    word = 0
    for beat in range(BEATS):
        for dq in range(BITS):
            if fmt == 2:
                location = (dq + location_offset) % 4
            else:
                location = location_offset % 4
            if page[location] >> (7 - beat) & 1:
                word |= 1 << (beat * BITS + dq)
    return word


def trn_pattern(seed, key):
    """Keyed training pattern of one burst, bit b*72+d (package function)."""
    word = 0
    mask = (1 << 64) - 1
    for lane in range(9):
        value = ((seed & 0xFFFFFFFF) << 32) | (lane << 24) | (0xA5 << 16) | (key & 0xFFFF)
        value ^= 0x9E3779B97F4A7C15
        for _ in range(2):
            value ^= (value << 13) & mask
            value ^= value >> 7
            value ^= (value << 17) & mask
        word |= value << (64 * lane)
    return word


# ============================================================================
# DRAM rank state
# ============================================================================
NEVER = -(1 << 40)


class Bank:
    __slots__ = ("row", "act", "pre", "read", "write_end")

    def __init__(self):
        self.row = None
        self.act = NEVER
        self.pre = NEVER
        self.read = NEVER
        self.write_end = NEVER


class Rank:
    def __init__(self, index, mission, initial_debt):
        self.index = index
        self.mr = list(mission)
        self.banks = {(bg, ba): Bank() for bg in range(4) for ba in range(4)}
        self.last_mrs = NEVER
        self.last_ref = NEVER
        self.last_read = NEVER
        self.last_read_bg = None
        self.last_write = NEVER
        self.last_write_bg = None
        self.last_write_end = NEVER
        self.last_write_end_bg = None
        self.last_mpr_read = NEVER
        self.last_mpr_write = NEVER
        self.mpr_return = NEVER
        self.wl_enabled_at = NEVER
        self.vref_change = NEVER
        self.mpr_page = list(MPR_DEFAULT)
        self.refreshes = 0
        self.initial_debt = initial_debt
        self.worst_debt = initial_debt
        self.best_debt = initial_debt
        self.vref_training = False

    @property
    def wl_mode(self):
        return bool(self.mr[1] >> 7 & 1)

    @property
    def qoff(self):
        return bool(self.mr[1] >> 12 & 1)

    @property
    def mpr_mode(self):
        return bool(self.mr[3] >> 2 & 1)

    @property
    def preamble_training(self):
        return bool(self.mr[4] >> 10 & 1)

    @property
    def vref_dq(self):
        return self.mr[6] & 0x3F

    def open_banks(self):
        return [key for key, bank in self.banks.items() if bank.row is not None]


# ============================================================================
# The PHY and DRAM model
# ============================================================================
class PhyCore:
    """Cycle-level PHY and DRAM behaviour, independent of the simulator.

    The driver calls, for each DFI cycle n (edge count): code() with the code
    channel, command() for each phase with a rank selected, write_enable(),
    read_enable() and strobe(), then returns() for what goes back in that
    cycle. Violations are collected in `errors`.
    """

    def __init__(self, skews, timing=None, seed=1, mission=MR_MISSION, present=0x1,
                 initial_codes="trained", initial_debt=0, ready_probability=0.7,
                 pattern_seed=None):
        self.skews = skews
        self.timing = timing or Timing()
        self.rng = random.Random(seed * 7919 + 17)
        self.mission = list(mission)
        self.present = present
        self.ready_probability = ready_probability
        self.errors = []
        self.max_errors = 50
        self.cycle = 0
        self.ranks = [Rank(r, mission, initial_debt) for r in range(RANKS)]
        self.memory = {}
        self.codes = [self._initial_codes(r, initial_codes) for r in range(RANKS)]
        self.pending_codes = deque()
        self.code_log = []
        self.presented_log = []
        self.code_delay = None
        self.version = [0] * RANKS
        self.read_ramps = [[None] * BYTES for _ in range(RANKS)]
        self.gate_ramps = [[None] * BYTES for _ in range(RANKS)]
        self.write_ramps = [[None] * BYTES for _ in range(RANKS)]
        self.phase0_only = False
        self.owned_checks = False
        self.strict_apply = False
        self.last_code_cycle = [NEVER] * RANKS
        self.pattern_seed = pattern_seed

        # command and data queues
        self.writes_owed = deque()     # (data start CK, rank, key) of WR commands
        self.reads_owed = deque()      # (data start CK, rank, read record)
        self.write_burst = None        # (start cycle, phase, count, data, mask)
        self.write_words = {}
        self.read_burst = None
        self.returns = {}              # cycle -> (data, flags)
        self.wl_returns = {}           # cycle -> (sample, valid)
        self.last_strobe_ck = NEVER
        self.last_command_ck = NEVER

        # statistics
        self.count = {"commands": 0, "reads": 0, "writes": 0, "mpr_reads": 0, "refreshes": 0,
                      "strobes": 0, "codes": 0, "random_bits": 0, "stale_enables": 0}
        self.command_log = deque(maxlen=64)
        self.wl_log = []
        self.watch = None

    # ------------------------------------------------------------------------
    # Set-up
    # ------------------------------------------------------------------------
    def _initial_codes(self, rank, mode):
        if mode == "trained":
            table = self.skews.trained_codes(rank, self.mission[6])
        else:
            table = {kind: [0] * (BITS if CODE_PER_BIT[kind] else BYTES) for kind in range(7)}
            table[CODE_RD_VREF] = [PHY_READ_VREF_DEFAULT] * BYTES
            table[CODE_WR_DQ] = [32] * BYTES
        return {kind: list(values) for kind, values in table.items()}

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        if len(self.errors) < self.max_errors:
            self.errors.append(message)
        if self.watch:
            self.watch(message)

    def set_read_drift(self, rank, byte, ramp):
        self.read_ramps[rank][byte] = ramp

    def set_gate_drift(self, rank, byte, ramp):
        self.gate_ramps[rank][byte] = ramp

    def set_write_drift(self, rank, byte, ramp):
        self.write_ramps[rank][byte] = ramp

    def drift(self, ramps, rank, byte, cycle):
        ramp = ramps[rank][byte]
        return ramp.value(cycle) if ramp is not None else 0

    def reset_state(self, dram=False):
        """Re-initialization after a block reset: transfers in flight are lost
        and the DRAM is precharged, as the controller would redo it. With dram
        the mode registers go back to their mission values and the refresh
        count starts again with nothing owed, as after a DRAM
        re-initialization."""
        if dram:
            ck = self.cycle * PHASES
            for rank in self.ranks:
                rank.mr = list(self.mission)
                rank.vref_training = False
                rank.initial_debt = rank.refreshes - ck // self.timing.t_refi
        self.writes_owed.clear()
        self.reads_owed.clear()
        self.write_burst = None
        self.read_burst = None
        self.write_words.clear()
        self.returns.clear()
        self.wl_returns.clear()
        self.pending_codes.clear()
        for rank in self.ranks:
            for bank in rank.banks.values():
                bank.row = None

    # ------------------------------------------------------------------------
    # Code channel
    # ------------------------------------------------------------------------
    def code(self, cycle, rank, kind, index, value):
        self.count["codes"] += 1
        if kind > CODE_WR_DESKEW:
            self.error(f"code of unknown kind {kind}")
            return
        limit = BITS if CODE_PER_BIT[kind] else BYTES
        if index >= limit:
            self.error(f"code {CODE_NAMES[kind]} index {index} out of range")
            return
        if value > CODE_MAX[kind]:
            self.error(f"code {CODE_NAMES[kind]} value {value} exceeds the field")
            return
        self.pending_codes.append((cycle + CODE_APPLY_CYCLES, rank, kind, index, value))
        self.last_code_cycle[rank] = cycle
        self.code_log.append((cycle, rank, kind, index, value))

    def apply_codes(self, cycle):
        while self.pending_codes and self.pending_codes[0][0] <= cycle:
            _, rank, kind, index, value = self.pending_codes.popleft()
            self.codes[rank][kind][index] = value
            self.version[rank] += 1

    def code_ready(self, waited=None):
        """Ready for the next cycle. With code_delay set, a code is taken
        exactly code_delay cycles after the cycle in which it was first seen
        (waited counts the cycles seen so far), else at random."""
        if self.code_delay is not None:
            return 1 if waited is not None and waited + 1 >= self.code_delay else 0
        return 1 if self.rng.random() < self.ready_probability else 0

    # ------------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------------
    def command(self, cycle, phase, rank_mask, act_n, address, bank, bg, cke=None, reset_n=1):
        ck = cycle * PHASES + phase
        self.count["commands"] += 1
        if act_n == 0:
            kind = CMD_ACT
        else:
            kind = DECODE[(address >> 14) & 0x7]
        if kind == CMD_NOP:
            return
        if self.phase0_only and phase != 0:
            self.error(f"{CMD_NAMES[kind]} in phase {phase} while the trainer owns the DFI")
        if reset_n != 1:
            self.error(f"{CMD_NAMES[kind]} with reset_n low")
        for index in range(RANKS):
            if rank_mask >> index & 1:
                if not self.present >> index & 1:
                    self.error(f"{CMD_NAMES[kind]} to rank {index}, not present")
                    continue
                if cke is not None and not cke >> index & 1:
                    self.error(f"{CMD_NAMES[kind]} to rank {index} with cke low")
                self.command_log.append((cycle, phase, index, CMD_NAMES[kind], address, bank, bg))
                self._command(ck, self.ranks[index], kind, address, bank, bg)

    def _since(self, ck, then, limit, what):
        if ck - then < limit:
            self.error(f"{what}: {ck - then} CK, needs {limit}")

    def _command(self, ck, rank, kind, address, bank_index, bg):
        t = self.timing
        r = rank.index
        name = CMD_NAMES[kind]

        # modes
        if rank.wl_mode and kind != CMD_MRS:
            self.error(f"{name} to rank {r} in write-leveling mode")
        if rank.mpr_mode and kind in (CMD_ACT, CMD_REF):
            self.error(f"{name} to rank {r} in MPR mode")
        if kind in (CMD_ZQ, CMD_RFU):
            self.error(f"{name} to rank {r}")
            return

        # timers common to every command
        if kind != CMD_MRS:
            self._since(ck, rank.last_mrs, t.t_mod, f"tMOD before {name} rank {r}")
            self._since(ck, rank.last_mpr_write, t.t_mod, f"tMOD after MPR write before {name} "
                        f"rank {r}")
        else:
            self._since(ck, rank.last_mpr_write, t.t_mrd, f"tMRD after MPR write rank {r}")
        self._since(ck, rank.last_ref, t.t_rfc, f"tRFC before {name} rank {r}")

        if kind == CMD_MRS:
            self._mrs(ck, rank, (bg & 1) << 2 | bank_index, address & 0x3FFF)
        elif kind == CMD_REF:
            self._idle_banks(ck, rank, "REF")
            self._refresh(ck, rank)
            rank.last_ref = ck
        elif kind == CMD_ACT:
            bank = rank.banks[(bg, bank_index)]
            if bank.row is not None:
                self.error(f"ACT to open bank {bg}/{bank_index} rank {r}")
            self._since(ck, bank.pre, t.t_rp, f"tRP before ACT rank {r}")
            bank.row = address & 0x1FFFF
            bank.act = ck
        elif kind == CMD_PRE:
            targets = list(rank.banks.values()) if address >> 10 & 1 else \
                [rank.banks[(bg, bank_index)]]
            for bank in targets:
                if bank.row is None:
                    continue
                self._since(ck, bank.act, t.t_ras, f"tRAS before PRE rank {r}")
                self._since(ck, bank.read, t.t_rtp, f"tRTP before PRE rank {r}")
                self._since(ck, bank.write_end, t.t_wr, f"tWR before PRE rank {r}")
                bank.row = None
                bank.pre = ck
        elif kind in (CMD_RD, CMD_WR):
            self._column(ck, rank, kind, address, bank_index, bg)

    def _idle_banks(self, ck, rank, name):
        for key, bank in rank.banks.items():
            if bank.row is not None:
                self.error(f"{name} to rank {rank.index} with bank {key} open")
            self._since(ck, bank.pre, self.timing.t_rp, f"tRP before {name} rank {rank.index}")

    def _refresh(self, ck, rank):
        self.count["refreshes"] += 1
        debt = self.debt(rank, ck)
        if debt > REFRESH_OWED_LIMIT:
            self.error(f"rank {rank.index}: {debt} refreshes owed at a REF")
        rank.refreshes += 1
        debt -= 1
        if debt < -REFRESH_PULLED_LIMIT:
            self.error(f"rank {rank.index}: {-debt} refreshes pulled in")
        rank.best_debt = min(rank.best_debt, debt)

    def debt(self, rank, ck):
        value = rank.initial_debt + ck // self.timing.t_refi - rank.refreshes
        rank.worst_debt = max(rank.worst_debt, value)
        return value

    def _mrs(self, ck, rank, number, value):
        t = self.timing
        r = rank.index
        if number > 6:
            self.error(f"MRS to MR{number} rank {r}")
            return
        self._since(ck, rank.last_mrs, t.t_mrd, f"tMRD before MRS rank {r}")
        if number == 6 and rank.vref_training:
            for bank in rank.banks.values():
                self._since(ck, bank.pre, t.t_rp, f"tRP before MRS rank {r}")
        else:
            self._idle_banks(ck, rank, f"MRS MR{number}")
        old = rank.mr[number]
        if number == 3 and old >> 2 & 1 and not value >> 2 & 1 and \
                ck < rank.mpr_return * PHASES:
            self.error(f"rank {r} leaves MPR mode before the last MPR read returned")
        rank.mr[number] = value
        rank.last_mrs = ck
        if number == 1 and value >> 7 & 1 and not old >> 7 & 1:
            rank.wl_enabled_at = ck
        if number == 6:
            training = bool(value >> 7 & 1)
            if (value & 0x7F) != (old & 0x7F):
                if not training and not rank.vref_training:
                    self.error(f"rank {r}: VrefDQ changed to {value & 0x7F:#x} outside "
                               "VrefDQ training mode")
                if not training and rank.vref_training:
                    self.error(f"rank {r}: VrefDQ training exit with a new value")
            if training or rank.vref_training:
                rank.vref_change = ck
            rank.vref_training = training
            self.version[r] += 1

    def _column(self, ck, rank, kind, address, bank_index, bg):
        t = self.timing
        r = rank.index
        name = CMD_NAMES[kind]
        self._since(ck, rank.vref_change, t.t_vrefdqe, f"tVREFDQE before {name} rank {r}")
        if rank.mpr_mode:
            if kind == CMD_RD:
                self._since(ck, rank.last_mpr_read, t.t_mprr, f"tMPRR rank {r}")
                rank.last_mpr_read = ck
                self.count["mpr_reads"] += 1
                page = rank.mr[3] & 3
                fmt = rank.mr[3] >> 11 & 3
                data = mpr_burst(rank.mpr_page, bank_index, fmt) if page == 0 else 0
                self.reads_owed.append((ck + t.t_rddata_en, r, ("mpr", data)))
                rank.mpr_return = (ck + t.t_rddata_en) // PHASES + READ_LATENCY + 1
                rank.last_read = ck
            else:
                if rank.mr[3] & 3:
                    self.error(f"MPR write to page {rank.mr[3] & 3} rank {r}")
                rank.mpr_page[bank_index] = address & 0xFF
                rank.last_mpr_write = ck
            return

        bank = rank.banks[(bg, bank_index)]
        if bank.row is None:
            self.error(f"{name} to closed bank {bg}/{bank_index} rank {r}")
            return
        self._since(ck, bank.act, t.t_rcd, f"tRCD before {name} rank {r}")
        column = address & 0x3FF
        if column & 7:
            self.error(f"{name} rank {r} column {column:#x} not burst aligned")
        if not address >> 12 & 1:
            self.error(f"{name} rank {r} with burst chop")
        key = (r, bg, bank_index, bank.row, column & ~7)
        if kind == CMD_RD:
            tccd = t.t_ccd_l if rank.last_read_bg == bg else t.t_ccd_s
            self._since(ck, rank.last_read, tccd, f"tCCD before RD rank {r}")
            twtr = t.t_wtr_l if rank.last_write_end_bg == bg else t.t_wtr_s
            self._since(ck, rank.last_write_end, twtr, f"tWTR before RD rank {r}")
            rank.last_read = ck
            rank.last_read_bg = bg
            bank.read = ck
            self.count["reads"] += 1
            self.reads_owed.append((ck + t.t_rddata_en, r, ("data", key)))
        else:
            tccd = t.t_ccd_l if rank.last_write_bg == bg else t.t_ccd_s
            self._since(ck, rank.last_write, tccd, f"tCCD before WR rank {r}")
            self._since(ck, rank.last_read, t.cl + 4 + 2 - t.cwl,
                        f"read-to-write turnaround rank {r}")
            rank.last_write = ck
            rank.last_write_bg = bg
            end = ck + t.cwl + 4
            rank.last_write_end = end
            rank.last_write_end_bg = bg
            bank.write_end = end
            self.count["writes"] += 1
            self.writes_owed.append((ck + t.t_phy_wrlat, r, key))
        if address >> 10 & 1:
            self.error(f"{name} with auto-precharge rank {r}")

    # ------------------------------------------------------------------------
    # Eyes
    # ------------------------------------------------------------------------
    def _marginal(self, position, center, half):
        """Passing jitter values of one sample: () none, None all."""
        if half < 0:
            return ()
        distance = abs(position - center)
        if distance + 1 <= half:
            return None
        return tuple(j for j in (-1, 0, 1) if abs(position + j - center) <= half)

    def _bad_bits(self, rank, write, cycle):
        """72-bit mask of the DQ that return or store a random value."""
        codes = self.codes[rank]
        bad = 0
        skews = self.skews
        if write:
            vref = self.ranks[rank].vref_dq
            for byte in range(BYTES):
                if abs(codes[CODE_WL][byte] - skews.fly_by[rank][byte]) >= TAPS_PER_CK // 2:
                    bad |= 0xFF << (byte * 8)
                    continue
                shift = self.drift(self.write_ramps, rank, byte, cycle)
                base = codes[CODE_WR_DQ][byte]
                for index in range(byte * 8, byte * 8 + 8):
                    half = skews.write_half_at(rank, index, vref)
                    allowed = self._marginal(base + codes[CODE_WR_DESKEW][index],
                                             skews.write_center[rank][index] + shift, half)
                    if allowed is not None and self.rng.randrange(3) - 1 not in allowed:
                        bad |= 1 << index
        else:
            for byte in range(BYTES):
                gate_center = skews.round_trip[rank][byte] + TAPS_PER_CK // 2 + \
                    self.drift(self.gate_ramps, rank, byte, cycle)
                if abs(codes[CODE_GATE][byte] - gate_center) >= GATE_WINDOW or \
                        (rank, byte) in skews.dead_gate:
                    bad |= 0xFF << (byte * 8)
                    continue
                shift = self.drift(self.read_ramps, rank, byte, cycle)
                base = codes[CODE_RD_DQS][byte]
                vref = codes[CODE_RD_VREF][byte]
                optimum = skews.read_vref_optimum[rank][byte]
                for index in range(byte * 8, byte * 8 + 8):
                    half = skews.half_width(skews.read_half[rank][index], vref, optimum)
                    allowed = self._marginal(base - codes[CODE_RD_DESKEW][index],
                                             skews.read_center[rank][index] + shift, half)
                    if allowed is not None and self.rng.randrange(3) - 1 not in allowed:
                        bad |= 1 << index
        return bad

    def _scramble(self, word, bad):
        if not bad:
            return word
        mask = bad * REPLICATE
        self.count["random_bits"] += bin(bad).count("1")
        return (word & ~mask) | (self.rng.getrandbits(BEATS * BITS) & mask)

    def _flags(self, rank, cycle):
        """Sideband of one read burst: gate_sample, phase_early, phase_late,
        gate_early, gate_late, each 9 bits."""
        codes = self.codes[rank]
        skews = self.skews
        preamble_training = self.ranks[rank].preamble_training
        sample = early = late = gate_early = gate_late = 0
        rng = self.rng
        for byte in range(BYTES):
            start = skews.round_trip[rank][byte] + self.drift(self.gate_ramps, rank, byte, cycle)
            gate = codes[CODE_GATE][byte]
            level = self._dqs_level(gate + rng.randrange(3) - 1 - start, preamble_training)
            if (rank, byte) in skews.dead_gate:
                level = 1
            sample |= level << byte
            if gate + rng.randrange(3) - 1 < start + GATE_FLAG_OFFSET:
                gate_early |= 1 << byte
            if gate + rng.randrange(3) - 1 > start + GATE_FLAG_OFFSET:
                gate_late |= 1 << byte

            shift = self.drift(self.read_ramps, rank, byte, cycle)
            total = 0
            live = 0
            for index in range(byte * 8, byte * 8 + 8):
                if skews.read_half[rank][index] is None:
                    continue
                total += codes[CODE_RD_DQS][byte] - codes[CODE_RD_DESKEW][index] - \
                    skews.read_center[rank][index] - shift
                live += 1
            offset = (total + live // 2) // live if live else 0
            if offset + rng.randrange(3) - 1 < 0:
                early |= 1 << byte
            if offset + rng.randrange(3) - 1 > 0:
                late |= 1 << byte
        return sample, early, late, gate_early, gate_late

    def _dqs_level(self, position, preamble_training):
        if position < 0:
            return 1 if preamble_training else self.rng.randrange(2)
        if position < TAPS_PER_CK:
            return 0
        return ((position - TAPS_PER_CK) // TAPS_PER_UI + 1) & 1

    # ------------------------------------------------------------------------
    # Data enables
    # ------------------------------------------------------------------------
    def _stale(self, cycle, rank, what="data"):
        if self.strict_apply and cycle < self.last_code_cycle[rank] + CODE_APPLY_CYCLES:
            self.count["stale_enables"] += 1
            recent = [f"{CODE_NAMES[kind]}[{index}]={value} in cycle {when}"
                      for when, code_rank, kind, index, value in self.code_log[-12:]
                      if code_rank == rank and when > cycle - CODE_APPLY_CYCLES]
            self.error(f"{what} enable for rank {rank} {cycle - self.last_code_cycle[rank]} "
                       f"cycles after a code for it: {', '.join(recent)}")

    def write_enable(self, cycle, enable, data, mask):
        """wrdata_en of one cycle; data and mask are read only when enable != 0."""
        if not enable:
            if self.write_burst is not None:
                self.error("write data enable ended inside a burst")
                self.write_burst = None
            return
        self.write_words[cycle] = (data, mask)
        for phase in range(PHASES):
            if not enable >> phase & 1:
                if self.write_burst is not None and self.write_burst[2] < 4:
                    self.error("write data enable gap inside a burst")
                    self.write_burst = None
                continue
            if self.write_burst is None:
                self.write_burst = [cycle, phase, 0]
            self.write_burst[2] += 1
            if self.write_burst[2] == 4:
                self._write_burst(*self.write_burst[:2])
                self.write_burst = None
        for old in [c for c in self.write_words if c < cycle - 1]:
            del self.write_words[old]

    def _write_burst(self, cycle, phase):
        ck = cycle * PHASES + phase
        if not self.writes_owed:
            self.error("write data burst with no WR command")
            return
        start, rank, key = self.writes_owed.popleft()
        if start != ck:
            self.error(f"write data enable at CK {ck}, WR called for {start}")
        self.apply_codes(cycle)
        self._stale(cycle, rank, "write data")
        first = self.write_words.get(cycle, (0, 0))
        second = self.write_words.get(cycle + 1, (0, 0)) if phase else (0, 0)
        data = burst_from_phases(first[0], second[0], phase)
        mask = mask_from_phases(first[1], second[1], phase)
        data = self._scramble(data, self._bad_bits(rank, True, cycle))
        if mask:
            keep = byte_mask_to_bits(mask)
            data = (self.memory.get(key, 0) & keep) | (data & ~keep & M576)
        self.memory[key] = data

    def read_enable(self, cycle, enable):
        if not enable:
            if self.read_burst is not None:
                self.error("read data enable ended inside a burst")
                self.read_burst = None
            return
        for phase in range(PHASES):
            if not enable >> phase & 1:
                if self.read_burst is not None and self.read_burst[2] < 4:
                    self.error("read data enable gap inside a burst")
                    self.read_burst = None
                continue
            if self.read_burst is None:
                self.read_burst = [cycle, phase, 0]
            self.read_burst[2] += 1
            if self.read_burst[2] == 4:
                self._read_burst(*self.read_burst[:2])
                self.read_burst = None

    def _read_burst(self, cycle, phase):
        ck = cycle * PHASES + phase
        if not self.reads_owed:
            self.error("read data enable burst with no RD command")
            return
        start, rank, (kind, what) = self.reads_owed.popleft()
        if start != ck:
            self.error(f"read data enable at CK {ck}, RD called for {start}")
        self.apply_codes(cycle)
        self._stale(cycle, rank, "MPR read" if kind == "mpr" else "read")
        data = what if kind == "mpr" else self.memory.get(what, 0)
        data = self._scramble(data, self._bad_bits(rank, False, cycle))
        flags = self._flags(rank, cycle)
        due = cycle + READ_LATENCY
        if due in self.returns:
            self.error("two read bursts due in one cycle")
        self.returns[due] = (data, flags)

    # ------------------------------------------------------------------------
    # Write leveling
    # ------------------------------------------------------------------------
    def strobe(self, cycle, mask):
        ck = cycle * PHASES
        self.count["strobes"] += 1
        self.apply_codes(cycle)
        if ck - self.last_strobe_ck < self.timing.t_wlo:
            self.error(f"write-leveling strobes {ck - self.last_strobe_ck} CK apart")
        self.last_strobe_ck = ck
        driving = [rank for rank in self.ranks if self.present >> rank.index & 1 and
                   rank.wl_mode and not rank.qoff]
        if len(driving) != 1:
            self.error(f"write-leveling strobe with {len(driving)} ranks in leveling mode "
                       "and outputs on")
            return
        rank = driving[0]
        self._stale(cycle, rank.index, "write-leveling strobe")
        self._since(ck, rank.wl_enabled_at, self.timing.t_wlmrd, f"tWLMRD rank {rank.index}")
        sample = 0
        for byte in range(BYTES):
            if mask >> byte & 1:
                delay = self.codes[rank.index][CODE_WL][byte] + self.rng.randrange(3) - 1
                phase = (delay - self.skews.fly_by[rank.index][byte]) % TAPS_PER_CK
                if phase < TAPS_PER_CK // 2 and (rank.index, byte) not in self.skews.dead_wl:
                    sample |= 1 << byte
        self.wl_log.append((cycle, rank.index, mask, tuple(self.codes[rank.index][CODE_WL]),
                            sample))
        due = cycle + self.timing.cycles("t_wlo") + WL_PHY_DELAY
        old_sample, old_valid = self.wl_returns.get(due, (0, 0))
        self.wl_returns[due] = (old_sample | sample, old_valid | mask)

    # ------------------------------------------------------------------------
    # Returns in this cycle
    # ------------------------------------------------------------------------
    def read_return(self, cycle):
        return self.returns.pop(cycle, None)

    def wl_return(self, cycle):
        return self.wl_returns.pop(cycle, None)

    # ------------------------------------------------------------------------
    # End-of-run checks
    # ------------------------------------------------------------------------
    def check_refresh(self, cycle):
        ck = cycle * PHASES
        for rank in self.ranks:
            if self.present >> rank.index & 1:
                debt = self.debt(rank, ck)
                if debt > REFRESH_OWED_LIMIT:
                    self.error(f"rank {rank.index}: {debt} refreshes owed")

    def restored(self, trained_mr6=None):
        """Problems with the DRAM state after a run: modes, open banks."""
        problems = []
        for rank in self.ranks:
            if not self.present >> rank.index & 1:
                continue
            for number in range(7):
                want = self.mission[number]
                if number == 6 and trained_mr6 and rank.index in trained_mr6:
                    want = (want & ~0x7F) | trained_mr6[rank.index]
                if rank.mr[number] != want:
                    problems.append(f"rank {rank.index} MR{number} {rank.mr[number]:#06x}, "
                                    f"mission {want:#06x}")
            if rank.open_banks():
                problems.append(f"rank {rank.index} banks open {rank.open_banks()}")
            if rank.vref_training:
                problems.append(f"rank {rank.index} in VrefDQ training mode")
        return problems

    # ------------------------------------------------------------------------
    # Measurements against the skews
    # ------------------------------------------------------------------------
    def settled_codes(self, rank):
        """Codes of a rank with every accepted code applied."""
        codes = {kind: list(values) for kind, values in self.codes[rank].items()}
        for _, code_rank, kind, index, value in self.pending_codes:
            if code_rank == rank:
                codes[kind][index] = value
        return codes

    def read_offsets(self, rank, cycle=None):
        """Sample point minus eye center per live bit, with drift at cycle."""
        cycle = self.cycle if cycle is None else cycle
        codes = self.settled_codes(rank)
        result = {}
        for index in range(BITS):
            if self.skews.read_half[rank][index] is None:
                continue
            byte = index // 8
            result[index] = codes[CODE_RD_DQS][byte] - codes[CODE_RD_DESKEW][index] - \
                self.skews.read_center[rank][index] - \
                self.drift(self.read_ramps, rank, byte, cycle)
        return result

    def write_offsets(self, rank, cycle=None):
        cycle = self.cycle if cycle is None else cycle
        codes = self.settled_codes(rank)
        result = {}
        for index in range(BITS):
            if self.skews.write_half[rank][index] is None:
                continue
            byte = index // 8
            result[index] = codes[CODE_WR_DQ][byte] + codes[CODE_WR_DESKEW][index] - \
                self.skews.write_center[rank][index] - \
                self.drift(self.write_ramps, rank, byte, cycle)
        return result

    def gate_offsets(self, rank, cycle=None):
        cycle = self.cycle if cycle is None else cycle
        codes = self.settled_codes(rank)
        return [codes[CODE_GATE][byte] - self.skews.expected_gate(rank, byte) -
                self.drift(self.gate_ramps, rank, byte, cycle) for byte in range(BYTES)]

    def wl_offsets(self, rank):
        codes = self.settled_codes(rank)
        return [codes[CODE_WL][byte] - self.skews.fly_by[rank][byte] for byte in range(BYTES)]

    def read_widths(self, rank):
        """Eye width per live bit at the current read Vref codes (2 * half)."""
        codes = self.settled_codes(rank)
        return {index: 2 * self.skews.half_width(
                    self.skews.read_half[rank][index], codes[CODE_RD_VREF][index // 8],
                    self.skews.read_vref_optimum[rank][index // 8])
                for index in range(BITS)}


# ============================================================================
# cocotb driver
# ============================================================================
PHY_PORTS = {
    "cs_n": "phy_dfi_cs_n", "act_n": "phy_dfi_act_n", "address": "phy_dfi_address",
    "bank": "phy_dfi_bank", "bg": "phy_dfi_bg", "cke": "phy_dfi_cke", "odt": "phy_dfi_odt",
    "reset_n": "phy_dfi_reset_n", "wrdata_en": "phy_dfi_wrdata_en",
    "wrdata": "phy_dfi_wrdata", "wrdata_mask": "phy_dfi_wrdata_mask",
    "rddata_en": "phy_dfi_rddata_en", "rddata": "phy_dfi_rddata",
    "rddata_valid": "phy_dfi_rddata_valid", "init_start": "phy_dfi_init_start",
    "init_complete": "phy_dfi_init_complete", "ctrlupd_req": "phy_dfi_ctrlupd_req",
    "ctrlupd_type": "phy_dfi_ctrlupd_type", "ctrlupd_ack": "phy_dfi_ctrlupd_ack",
    "phyupd_req": "phy_dfi_phyupd_req", "phyupd_type": "phy_dfi_phyupd_type",
    "phyupd_ack": "phy_dfi_phyupd_ack", "gate_sample": "phy_gate_sample",
    "phase_early": "phy_phase_early", "phase_late": "phy_phase_late",
    "gate_early": "phy_gate_early", "gate_late": "phy_gate_late",
    "wl_strobe": "phy_wl_strobe", "wl_sample": "phy_wl_sample",
    "wl_sample_valid": "phy_wl_sample_valid", "code_valid": "phy_code_valid",
    "code_ready": "phy_code_ready", "code_rank": "phy_code_rank", "code_kind": "phy_code_kind",
    "code_index": "phy_code_index", "code_value": "phy_code_value",
}


def value_of(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


class PhyDriver:
    """Connects a PhyCore to the PHY-side ports of ow_trn_top."""

    def __init__(self, dut, core, clock, reset=None):
        self.dut = dut
        self.core = core
        self.clock = clock
        self.reset = reset
        self.port = {name: getattr(dut, port) for name, port in PHY_PORTS.items()}
        self.cycle = 0
        self.running = False
        self.ready = 0
        self.return_valid = False
        self.wl_valid = False
        self.update_requests = deque()   # (cycle, type) phyupd requests to raise
        self.phyupd_state = 0
        self.ctrlupd_ack = 0
        self.init_complete = 1
        self.unknown = 0
        self.in_reset = False
        self.paused = False
        self.presented = None

    def start(self):
        import cocotb
        for name in ("rddata", "rddata_valid", "gate_sample", "phase_early", "phase_late",
                     "gate_early", "gate_late", "wl_sample", "wl_sample_valid",
                     "ctrlupd_ack", "phyupd_req", "phyupd_type"):
            self.port[name].value = 0
        self.port["init_complete"].value = self.init_complete
        self.port["code_ready"].value = 0
        self.running = True
        return cocotb.start_soon(self._run())

    def request_update(self, cycle, kind=0):
        self.update_requests.append((cycle, kind))

    async def _run(self):
        from cocotb.triggers import RisingEdge
        core = self.core
        port = self.port
        cs_handle = port["cs_n"]
        wen_handle = port["wrdata_en"]
        ren_handle = port["rddata_en"]
        strobe_handle = port["wl_strobe"]
        valid_handle = port["code_valid"]
        while self.running:
            await RisingEdge(self.clock)
            self.cycle += 1
            cycle = self.cycle
            core.cycle = cycle
            if self.reset is not None and not int(self.reset.value):
                self.in_reset = True
                self.presented = None
                continue
            self.in_reset = False

            # code channel
            valid = value_of(valid_handle)
            if valid and self.presented is None:
                self.presented = cycle
                core.presented_log.append((cycle, int(port["code_rank"].value),
                                           int(port["code_kind"].value),
                                           int(port["code_index"].value),
                                           int(port["code_value"].value)))
            if self.ready and valid:
                core.code(cycle, int(port["code_rank"].value), int(port["code_kind"].value),
                          int(port["code_index"].value), int(port["code_value"].value))
                self.presented = None

            # commands
            cs_n = value_of(cs_handle)
            if cs_n is None:
                self.unknown += 1
                core.error("cs_n unknown")
                cs_n = 0xFFFF
            if cs_n != 0xFFFF:
                act_n = int(port["act_n"].value)
                address = int(port["address"].value)
                bank = int(port["bank"].value)
                bg = int(port["bg"].value)
                cke = int(port["cke"].value)
                reset_n = int(port["reset_n"].value)
                for phase in range(PHASES):
                    select = ~(cs_n >> (phase * RANKS)) & 0xF
                    if select:
                        core.command(cycle, phase, select, act_n >> phase & 1,
                                     (address >> (phase * ADDR_W)) & 0x1FFFF,
                                     (bank >> (phase * 2)) & 3, (bg >> (phase * 2)) & 3,
                                     (cke >> (phase * RANKS)) & 0xF, reset_n >> phase & 1)

            # data enables and strobes
            wen = value_of(wen_handle) or 0
            if wen or core.write_burst is not None:
                data = int(port["wrdata"].value) if wen else 0
                mask = int(port["wrdata_mask"].value) if wen else 0
                core.write_enable(cycle, wen, data, mask)
            ren = value_of(ren_handle) or 0
            if ren or core.read_burst is not None:
                core.read_enable(cycle, ren)
            strobe = value_of(strobe_handle) or 0
            if strobe:
                core.strobe(cycle, strobe)

            # returns of this cycle, seen by the block at the next edge
            back = core.read_return(cycle)
            if back is not None:
                data, flags = back
                port["rddata"].value = data
                port["rddata_valid"].value = 0xF
                for name, value in zip(("gate_sample", "phase_early", "phase_late",
                                        "gate_early", "gate_late"), flags):
                    port[name].value = value
                self.return_valid = True
            elif self.return_valid:
                port["rddata_valid"].value = 0
                self.return_valid = False
            sample = core.wl_return(cycle)
            if sample is not None:
                port["wl_sample"].value = sample[0]
                port["wl_sample_valid"].value = sample[1]
                self.wl_valid = True
            elif self.wl_valid:
                port["wl_sample_valid"].value = 0
                self.wl_valid = False

            # update handshakes, sampled every 16 cycles at most
            if cycle & 15 == 0 or self.phyupd_state or self.ctrlupd_ack:
                self._updates(cycle)

            ready = core.code_ready(None if self.presented is None else cycle - self.presented)
            if ready != self.ready:
                port["code_ready"].value = ready
                self.ready = ready

    def _updates(self, cycle):
        port = self.port
        request = value_of(port["ctrlupd_req"]) or 0
        if request != self.ctrlupd_ack:
            port["ctrlupd_ack"].value = request
            self.ctrlupd_ack = request
        if self.phyupd_state == 0 and self.update_requests and self.update_requests[0][0] <= cycle:
            _, kind = self.update_requests.popleft()
            port["phyupd_type"].value = kind
            port["phyupd_req"].value = 1
            self.phyupd_state = 1
        elif self.phyupd_state == 1 and value_of(port["phyupd_ack"]):
            self.phyupd_state = 2
            self.phyupd_hold = 3
        elif self.phyupd_state == 2:
            self.phyupd_hold -= 1
            if self.phyupd_hold == 0:
                port["phyupd_req"].value = 0
                self.phyupd_state = 3
        elif self.phyupd_state == 3 and not value_of(port["phyupd_ack"]):
            self.phyupd_state = 0


# ============================================================================
# Model self-check: a plain training loop run on the core alone
# ============================================================================
class CoreHarness:
    """Drives a PhyCore cycle by cycle with commands in phase 0, as the
    trainer would, so the model can be checked before any RTL runs."""

    def __init__(self, core, rank=0, bursts=4):
        self.core = core
        self.rank = rank
        self.bursts = bursts
        self.cycle = 0
        self.enables = {}
        self.results = deque()
        self.samples = deque()
        t = core.timing
        self.gap = {name: t.cycles(name) for name in Timing.FIELDS}

    def advance(self, count=1):
        core = self.core
        for _ in range(count):
            self.cycle += 1
            cycle = self.cycle
            core.cycle = cycle
            write, data, read = self.enables.pop(cycle, (0, 0, 0))
            if write or core.write_burst is not None:
                core.write_enable(cycle, write, data, 0)
            if read or core.read_burst is not None:
                core.read_enable(cycle, read)
            back = core.read_return(cycle)
            if back is not None:
                self.results.append(back)
            sample = core.wl_return(cycle)
            if sample is not None:
                self.samples.append(sample)

    def _place(self, start_ck, data=None):
        cycle, phase = divmod(start_ck, PHASES)
        for offset, bits in ((0, (0xF << phase) & 0xF), (1, 0xF >> (PHASES - phase))):
            if not bits:
                continue
            write, word, read = self.enables.get(cycle + offset, (0, 0, 0))
            if data is None:
                read |= bits
            else:
                write |= bits
                if offset == 0:
                    word |= (data << (phase * PHASE_DATA_W)) & M576
                else:
                    word |= data >> ((PHASES - phase) * PHASE_DATA_W)
            self.enables[cycle + offset] = (write, word, read)

    def command(self, kind, address=0, bank=0, bg=0, wait=None):
        self.advance()
        act_n = 0 if kind == "ACT" else 1
        bits = {"MRS": 0b000, "REF": 0b001, "PRE": 0b010, "WR": 0b100, "RD": 0b101,
                "ACT": 0}[kind]
        if kind in ("WR", "RD"):
            address |= 1 << 12
        if kind != "ACT":
            address |= bits << 14
        self.core.command(self.cycle, 0, 1 << self.rank, act_n, address, bank, bg, 0xF, 1)
        if wait:
            self.advance(wait)

    def mrs(self, number, value):
        self.command("MRS", value, number & 3, number >> 2, wait=self.gap["t_mod"])

    def codes(self, kind, values):
        for index, value in enumerate(values):
            self.core.code(self.cycle, self.rank, kind, index, value)
        self.advance(CODE_APPLY_CYCLES)

    def reads(self, count, mpr=False, columns=None):
        """count reads, spaced by tCCD_L; returns the bursts with their flags."""
        spacing = max(self.gap["t_ccd_l"], 2)
        for index in range(count):
            column = 0 if columns is None else columns[index]
            self.command("RD", column, 0, 0)
            self._place(self.cycle * PHASES + self.core.timing.t_rddata_en)
            self.advance(spacing - 1)
        self.advance(READ_LATENCY + 4)
        bursts = [self.results.popleft() for _ in range(count)]
        self.results.clear()
        return bursts

    def writes(self, words):
        for index, word in enumerate(words):
            self.command("WR", index * 8, 0, 0)
            self._place(self.cycle * PHASES + self.core.timing.t_phy_wrlat, word)
            self.advance(max(self.gap["t_ccd_l"], 2) - 1)
        t = self.core.timing
        self.advance(-(-(t.cwl + 4 + max(t.t_wtr_l, t.t_wr)) // PHASES) + 1)

    # ------------------------------------------------------------------------
    # Steps
    # ------------------------------------------------------------------------
    def level(self):
        mission = self.core.mission
        self.mrs(1, mission[1] | 0x80)
        self.advance(self.gap["t_wlmrd"])
        votes = []
        for delay in range(256):
            self.codes(CODE_WL, [delay] * BYTES)
            ones = [0] * BYTES
            for _ in range(self.bursts):
                self.core.strobe(self.cycle, 0x1FF)
                self.advance(self.gap["t_wlo"] + WL_PHY_DELAY + 1)
                sample, _ = self.samples.popleft()
                for byte in range(BYTES):
                    ones[byte] += sample >> byte & 1
            votes.append([count >= self.bursts - 1 for count in ones])
        self.mrs(1, mission[1])
        leveled = []
        for byte in range(BYTES):
            coarse = next(d for d in range(32, 256, 32) if votes[d][byte] and
                          not votes[d - 32][byte])
            edge = next(d for d in range(max(1, coarse - 33), coarse + 3)
                        if votes[d][byte] and not votes[d - 1][byte])
            leveled.append(edge)
        return leveled

    def mpr_enter(self, page):
        self.mrs(3, 0x1000 | 0x4)
        for location in range(4):
            self.command("WR", page[location], location, 0, wait=self.gap["t_mod"])

    def gate(self):
        self.mrs(4, self.core.mission[4] | 0x400)
        edges = [None] * BYTES
        previous = [None] * BYTES
        for code in range(0, 2048, 2):
            self.codes(CODE_GATE, [code] * BYTES)
            ones = [0] * BYTES
            for _, flags in self.reads(self.bursts, mpr=True):
                for byte in range(BYTES):
                    ones[byte] += flags[0] >> byte & 1
            for byte in range(BYTES):
                level = ones[byte] > self.bursts // 2
                if edges[byte] is None and previous[byte] and not level:
                    edges[byte] = code
                previous[byte] = level
        self.mrs(4, self.core.mission[4])
        return [edge + TAPS_PER_CK // 2 if edge is not None else None for edge in edges]

    def sweep(self, kind, expected, step=1, write=False):
        """Per-bit widest passing run over codes 0..127 of kind."""
        runs = [None] * BITS
        current = [None] * BITS
        for code in range(0, 128, step):
            self.codes(kind, [code] * BYTES)
            if write:
                self.command("ACT", 0x100, 0, 0, wait=self.gap["t_rcd"])
                self.writes([expected(k) for k in range(self.bursts)])
                bursts = self.reads(self.bursts, columns=[k * 8 for k in range(self.bursts)])
                self.command("PRE", 0, 0, 0, wait=self.gap["t_rp"])
            else:
                bursts = self.reads(self.bursts, mpr=True)
            fails = [0] * BITS
            for index, (data, _) in enumerate(bursts):
                diff = data ^ expected(index)
                lanes = 0
                for beat in range(BEATS):
                    lanes |= (diff >> (beat * BITS)) & M72
                for bit in range(BITS):
                    fails[bit] += lanes >> bit & 1
            for bit in range(BITS):
                if fails[bit] <= 1:
                    if current[bit] is None:
                        current[bit] = [code, code]
                    current[bit][1] = code
                    run = runs[bit]
                    if run is None or current[bit][1] - current[bit][0] > run[1] - run[0]:
                        runs[bit] = list(current[bit])
                else:
                    current[bit] = None
        return runs

    def read_eye(self, page, step=1):
        data = mpr_burst(page, 0, 2)
        self.codes(CODE_RD_DESKEW, [0] * BITS)
        runs = self.sweep(CODE_RD_DQS, lambda index: data, step)
        codes, deskew, widths = [0] * BYTES, [0] * BITS, [0] * BITS
        for byte in range(BYTES):
            centers = {bit: (runs[bit][0] + runs[bit][1]) >> 1 for bit in
                       range(byte * 8, byte * 8 + 8) if runs[bit] is not None}
            codes[byte] = max(centers.values()) if centers else 0
            for bit, center in centers.items():
                deskew[bit] = min(63, codes[byte] - center)
                widths[bit] = runs[bit][1] - runs[bit][0]
        self.codes(CODE_RD_DQS, codes)
        self.codes(CODE_RD_DESKEW, deskew)
        return codes, deskew, widths

    def read_vref(self, page, first=16, count=16, step=2, minimum=16):
        widths = []
        for point in range(count):
            self.codes(CODE_RD_VREF, [first + point * step] * BYTES)
            _, _, bit_widths = self.read_eye(page, 2)
            widths.append([min(bit_widths[byte * 8:byte * 8 + 8]) for byte in range(BYTES)])
        choice = []
        for byte in range(BYTES):
            best, run = None, None
            for point in range(count):
                if widths[point][byte] >= minimum:
                    run = [run[0], point] if run else [point, point]
                    if best is None or run[1] - run[0] > best[1] - best[0]:
                        best = list(run)
                else:
                    run = None
            choice.append(first + step * ((best[0] + best[1]) >> 1) if best else 32)
        self.codes(CODE_RD_VREF, choice)
        return choice

    def cycle_select(self, leveled, seed):
        self.codes(CODE_WR_DQ, [32] * BYTES)
        self.codes(CODE_WR_DESKEW, [0] * BITS)
        chosen = [None] * BYTES
        for m in range(4):
            candidate = [min(511, level + TAPS_PER_CK * m) for level in leveled]
            self.codes(CODE_WL, candidate)
            words = [trn_pattern(seed, m * 16 + k) for k in range(self.bursts)]
            self.command("ACT", 0x100, 0, 0, wait=self.gap["t_rcd"])
            self.writes(words)
            bursts = self.reads(self.bursts, columns=[k * 8 for k in range(self.bursts)])
            self.command("PRE", 0, 0, 0, wait=self.gap["t_rp"])
            for byte in range(BYTES):
                good = all(((data ^ words[k]) >> (beat * BITS + byte * 8)) & 0xFF == 0
                           for k, (data, _) in enumerate(bursts) for beat in range(BEATS))
                if good and chosen[byte] is None and leveled[byte] + TAPS_PER_CK * m <= 511:
                    chosen[byte] = candidate[byte]
        self.codes(CODE_WL, [c if c is not None else 0 for c in chosen])
        return chosen

    def write_eye(self, seed):
        self.codes(CODE_WR_DESKEW, [0] * BITS)
        runs = self.sweep(CODE_WR_DQ, lambda index: trn_pattern(seed, 0x800 + index), 1, True)
        codes, deskew = [0] * BYTES, [0] * BITS
        for byte in range(BYTES):
            centers = {bit: (runs[bit][0] + runs[bit][1]) >> 1 for bit in
                       range(byte * 8, byte * 8 + 8) if runs[bit] is not None}
            codes[byte] = min(centers.values()) if centers else 32
            for bit, center in centers.items():
                deskew[bit] = min(63, center - codes[byte])
        self.codes(CODE_WR_DQ, codes)
        self.codes(CODE_WR_DESKEW, deskew)
        return codes, deskew


def model_self_check(seed=1, bursts=4, far_read_vref=(3,)):
    """Trains one rank of a random skew set with CoreHarness and returns the
    problems found: model rule violations and codes off their targets."""
    skews = SkewSet(seed, far_read_vref=far_read_vref, fly_by_over_ck=(2, 5),
                    fly_by_top=(8,))
    core = PhyCore(skews, seed=seed, initial_codes="default")
    harness = CoreHarness(core, 0, bursts)
    page = [0xA5, 0x3C, 0x96, 0x0F]
    problems = []

    leveled = harness.level()
    harness.mpr_enter(page)
    gate = harness.gate()
    harness.codes(CODE_GATE, gate)
    harness.read_eye(page)
    harness.read_vref(page)
    harness.read_eye(page)
    harness.mrs(3, core.mission[3])
    chosen = harness.cycle_select(leveled, 0x1234ABCD)
    harness.write_eye(0x1234ABCD)

    problems += core.errors
    for byte, value in enumerate(chosen):
        if value is None or abs(value - skews.fly_by[0][byte]) > 1:
            problems.append(f"byte {byte}: WL {value}, fly-by {skews.fly_by[0][byte]}")
    for byte, offset in enumerate(core.gate_offsets(0)):
        if abs(offset) > 16:
            problems.append(f"byte {byte}: gate {offset:+} taps from the preamble middle")
    for bit, offset in core.read_offsets(0).items():
        if abs(offset) > 1:
            problems.append(f"bit {bit}: read sample point {offset:+} taps from the center")
    for bit, offset in core.write_offsets(0).items():
        if abs(offset) > 1:
            problems.append(f"bit {bit}: write sample point {offset:+} taps from the center")
    for byte in range(BYTES):
        vref = core.settled_codes(0)[CODE_RD_VREF][byte]
        if abs(vref - skews.expected_read_vref(0, byte)) > 4:
            problems.append(f"byte {byte}: read Vref {vref}, optimum "
                            f"{skews.expected_read_vref(0, byte)}")
    return problems, harness.cycle
