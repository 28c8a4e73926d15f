# ============================================================================
# test_trn_seq.py : training sequencer unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

# ============================================================================
# Constants of the specification
# ============================================================================
RANKS = 4
BYTES = 9
BITS = 72
CODE_W = 11
DESKEW_W = 6
VREF_W = 6
WIDTH_W = 8
DELAY_W = 7

OP_MRS, OP_ACT, OP_PRE, OP_PREA, OP_REF, OP_WR, OP_RD, OP_MPR_WR, OP_MPR_RD, OP_WL_PULSE, \
    OP_WAIT = range(11)
DATA_OPS = (OP_WR, OP_RD, OP_MPR_RD, OP_WL_PULSE)
READ_OPS = (OP_RD, OP_MPR_RD)

CODE_WL, CODE_GATE, CODE_RD_DQS, CODE_WR_DQ, CODE_RD_VREF, CODE_RD_DESKEW, CODE_WR_DESKEW = \
    range(7)
CODE_MAX = {CODE_WL: 511, CODE_GATE: 2047, CODE_RD_DQS: 127, CODE_WR_DQ: 127, CODE_RD_VREF: 63,
            CODE_RD_DESKEW: 63, CODE_WR_DESKEW: 63}

READ_GATE, READ_MPR, READ_DATA, READ_PROBE = range(4)
SOURCE_SWEEP, SOURCE_STEP, SOURCE_OVERRIDE = range(3)

STEP_WL, STEP_GATE, STEP_RD_EYE, STEP_RD_VREF, STEP_WL_CYCLE, STEP_WR_EYE, STEP_WR_VREF = range(7)
ALL_STEPS = 0x7F

STATE_IDLE, STATE_RUNNING, STATE_DONE, STATE_FAILED, STATE_ABORTED, STATE_NO_GRANT = range(6)
IRQ_DONE, IRQ_FAILED, IRQ_ABORTED, IRQ_NO_GRANT = 0, 1, 2, 3
IRQ_WIN_SKIP = 7

SWEEP_WL_EDGE, SWEEP_GATE_EDGE, SWEEP_READ_EYE, SWEEP_WRITE_EYE, SWEEP_FIRST = range(5)

# Bits of the wrapper's activity word
A_WINDOW, A_EVENT, A_CLEAR, A_EDGE, A_FAIL, A_VREF_END, A_VREF_POINT, A_VREF_BEGIN, \
    A_SWEEP_END, A_SWEEP_BEGIN, A_CODE, A_OP, A_REQUEST = range(13)

CODE_APPLY_CYCLES = 4
APPLY_LEAD = 2
TAPS_PER_CK = 128
TRAINING_TARGET = 250_000
WINDOW_LIMIT = 96

# Mission mode registers, DDR4-2400 values
MISSION_MR = [0x0A34, 0x0101, 0x0018, 0x0000, 0x0000, 0x0400, 0x0810]

# Command timings of the op sink, in DFI cycles from an accepted op
READ_LATENCY = 12
WL_SAMPLE_DELAY = 5
T_RFC = 105
OP_SPACING = {OP_MRS: 6, OP_ACT: 4, OP_PRE: 4, OP_PREA: 4, OP_REF: T_RFC, OP_WR: 2, OP_RD: 2,
              OP_MPR_WR: 6, OP_MPR_RD: 2, OP_WL_PULSE: 5, OP_WAIT: 1}
WRITE_TO_READ = 7


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def bits_of(value, count):
    return [(value >> index) & 1 for index in range(count)]


# ============================================================================
# Eye results of a set channel
# ============================================================================
class Channel:
    """Per-rank eye results given to the sequencer by the eye stub."""

    def __init__(self, rank, rng):
        self.rank = rank
        self.wl_coarse = [rng.randrange(2, 7) * 32 for _ in range(BYTES)]
        self.wl_fine = [edge - rng.randrange(3, 30) for edge in self.wl_coarse]
        self.gate_coarse = [rng.randrange(8, 40) * 32 + 64 for _ in range(BYTES)]
        self.gate_fine = [middle - rng.randrange(3, 30) for middle in self.gate_coarse]
        self.cycle_select = [rng.randrange(0, 3) for _ in range(BYTES)]
        self.read_vref = [rng.randrange(16, 40) for _ in range(BYTES)]
        self.write_vref = rng.randrange(8, 40)
        self.dead_read_bits = set()
        self.dead_write_bits = set()
        self.narrow_write_bits = set()
        self.dead_wl_bytes = set()
        self.dead_gate_bytes = set()
        self.read_vref_fail_bytes = set()
        self.final_dead_read_bytes = set()
        self.write_vref_fail = False
        self.cycle_fail_bytes = set()
        self.clipped_read_bits = set()
        self.final_eyes_differ = False   # a Vref step's final eye differs from the eye step's
        self.eyes = {}

    def eye(self, write, final, rng_seed, vref_step=False):
        vref_step = vref_step and self.final_eyes_differ
        key = (write, final, vref_step)
        rng_seed += 8 * vref_step
        if key not in self.eyes:
            rng = random.Random(rng_seed)
            left = [rng.randrange(10, 40) for _ in range(BITS)]
            right = [value + rng.randrange(30, 60) for value in left]
            deskew = [rng.randrange(0, 20) for _ in range(BITS)]
            codes = [rng.randrange(40, 80) for _ in range(BYTES)]
            halves = [rng.randrange(14, 30) for _ in range(BYTES)]
            self.eyes[key] = (left, right, deskew, codes, halves)
        return self.eyes[key]


# ============================================================================
# Environment: ownership, op sink, code sink, eye stub, tracker stub
# ============================================================================
class Env:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.log = dut._log
        self.cycle = 0
        self.errors = []
        self.channels = {rank: Channel(rank, rng) for rank in range(RANKS)}

        # Settings
        self.present = 1
        self.pull_in = 8
        self.grant_debt = 8
        self.t_refi = 9360
        self.bursts = 8
        self.vote_limit = 1
        self.coarse_log = 5
        self.scan_log = 1
        self.eye_log = 0
        self.read_min = 16
        self.write_min = 16
        self.read_vref = (16, 16, 2)
        self.write_vref = (8, 0, 16, 2)
        self.skip_limit = 4
        self.interval = 12288

        # Responder behaviour
        self.refuse = False
        self.grant_delay = 6
        self.refuse_delay = 20
        self.code_ready_rate = 1.0
        self.op_ready_rate = 1.0

        # Ownership
        self.granted = 0
        self.refused = 0
        self.request_cycles = 0
        self.release_wait = 0
        self.grant_cycle = None
        self.grant_type = None
        self.grants = []          # (type, grant cycle, release cycle)

        # Op sink
        self.busy_until = 0
        self.rank_busy = [0] * RANKS
        self.last_op_cycle = -10
        self.last_write_cycle = -100
        self.ops = []             # (cycle, kind, rank, bg, bank, address, mask, tag kind, key)
        self.reads = []           # return cycles of reads in flight
        self.samples = []         # return cycles of write-leveling samples
        self.wl_mode = [False] * RANKS
        self.mpr_mode = [False] * RANKS
        self.preamble = [False] * RANKS
        self.vref_mode = [False] * RANKS
        self.qoff = [False] * RANKS
        self.mr6 = [MISSION_MR[6]] * RANKS
        self.open_rows = [set() for _ in range(RANKS)]
        self.debt = [0] * RANKS
        self.mode_debt = [False] * RANKS
        self.refresh_timer = 0
        self.debt_paid = True
        self.max_debt = 0
        self.min_debt = 0
        self.last_code_cycle = -100
        self.op_ready = 1
        self.bubbles = 0
        self.data_run = 0
        self.data_kind = None

        # Code sink
        self.code_ready = 1
        self.phy_ready_rate = 1.0
        self.code_buffer = []
        self.last_transfer_cycle = -100
        self.codes = []           # (cycle, rank, kind, index, value)
        self.store = {}

        # Eye stub
        self.sweeps = []          # dict per sweep
        self.sweep = None
        self.results_due = None
        self.result_valid = 0
        self.point_done_due = []
        self.vref_points = []
        self.vref_due = None
        self.vref_begun = 0

        # Records and events
        self.fail_records = []
        self.edges = []
        self.events = []
        self.trained = []
        self.record_clears = []

        # Windows
        self.window_probe_left = [30 + byte for byte in range(BYTES)]
        self.window_probe_right = [60 + byte for byte in range(BYTES)]
        self.window_center = [45 + byte for byte in range(BYTES)]
        self.window_byte_ok = (1 << BYTES) - 1
        self.window_left_pass = (1 << BYTES) - 1
        self.window_right_pass = (1 << BYTES) - 1
        self.window_results = []

        self.on_cycle = None
        self.driven = {}
        self.activity = 0
        self.resetting = False

    def drive(self, name, value):
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    def error(self, text):
        if len(self.errors) < 50:
            self.log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    # ------------------------------------------------------------------------
    # Reset and settings
    # ------------------------------------------------------------------------
    def apply_settings(self):
        dut = self.dut
        dut.t_refi.value = self.t_refi
        dut.t_phy_wrlat.value = 10
        dut.mode_registers.value = pack(MISSION_MR, 14)
        dut.ranks_present.value = self.present
        dut.mpr_page.value = 0x0F963CA5
        dut.train_row.value = 0x155
        dut.train_bank.value = 2
        dut.train_bg.value = 1
        dut.refresh_pull_in.value = self.pull_in
        dut.refresh_grant_debt.value = self.grant_debt
        dut.bursts.value = self.bursts
        dut.vote_limit.value = self.vote_limit
        dut.coarse_step_log.value = self.coarse_log
        dut.scan_step_log.value = self.scan_log
        dut.eye_step_log.value = self.eye_log
        dut.read_min_width.value = self.read_min
        dut.write_min_width.value = self.write_min
        dut.read_vref_first.value = self.read_vref[0]
        dut.read_vref_count.value = self.read_vref[1]
        dut.read_vref_step.value = self.read_vref[2]
        dut.write_vref_first.value = self.write_vref[0]
        dut.write_vref_range.value = self.write_vref[1]
        dut.write_vref_count.value = self.write_vref[2]
        dut.write_vref_step.value = self.write_vref[3]
        dut.skip_limit.value = self.skip_limit
        dut.window_interval.value = self.interval

    async def start(self):
        dut = self.dut
        dut.clk.value = 0
        dut.rst_n.value = 0
        self.apply_settings()
        for name in ("track_enable", "track_lock", "run_start", "run_abort", "run_rank_mask",
                     "run_step_mask", "run_load_ranks", "own_granted", "own_write_ready",
                     "own_refused", "own_reads_pending", "op_ready", "op_idle", "code_ready",
                     "eye_point_done", "eye_result_valid", "eye_bit_found", "eye_bit_left",
                     "eye_bit_right", "eye_bit_deskew", "eye_bit_clipped", "eye_byte_found",
                     "eye_byte_code", "eye_byte_width", "eye_byte_half", "eye_point_pass",
                     "eye_vref_valid", "eye_vref_byte_found", "eye_vref_byte_choice",
                     "eye_vref_rank_found", "eye_vref_rank_choice", "window_byte_ok",
                     "window_center", "window_probe_left", "window_probe_right", "window_latched",
                     "window_decided", "applied_valid", "applied_rank", "applied_kind",
                     "applied_index", "applied_value"):
            getattr(dut, name).value = 0
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        cocotb.start_soon(self.loop())

    # ------------------------------------------------------------------------
    # Cycle loop, at falling edges: sample, then drive for the next edge
    # ------------------------------------------------------------------------
    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.activity = int(dut.activity.value)
            self.ownership()
            self.op_sink()
            self.code_sink()
            self.eye_stub()
            self.monitors()
            if self.on_cycle:
                self.on_cycle(self)

    # ------------------------------------------------------------------------
    # Ownership
    # ------------------------------------------------------------------------
    def ownership(self):
        dut = self.dut
        if self.resetting:
            return
        request = self.activity >> A_REQUEST & 1
        self.refused = 0
        if self.granted:
            if not request:
                self.release_wait += 1
                if self.reads or self.samples:
                    self.error("request dropped with reads in flight")
                if any(self.open_rows[rank] for rank in range(RANKS)):
                    self.error("request dropped with a bank open")
                if any(self.wl_mode) or any(self.mpr_mode) or any(self.preamble) or \
                        any(self.vref_mode) or any(self.qoff):
                    self.error("request dropped with a mode register not restored")
                if self.release_wait == 1 and self.grant_type == 0 and \
                        (self.code_buffer or
                         self.cycle - self.last_transfer_cycle <= CODE_APPLY_CYCLES):
                    self.error("window handed back within the apply time of its last code")
                if self.release_wait == 1 and self.grant_type == 3 and \
                        any(debt > 0 for debt in self.debt):
                    self.error(f"hand-back with refresh debt {self.debt}")
                if self.release_wait >= 2:
                    self.granted = 0
                    self.grants.append((self.grant_type, self.grant_cycle, self.cycle))
            else:
                self.release_wait = 0
        elif request:
            self.request_cycles += 1
            if self.refuse and self.request_cycles == self.refuse_delay:
                self.refused = 1
                self.request_cycles = 0
            elif not self.refuse and self.request_cycles >= self.grant_delay:
                kind = int(dut.own_request_type.value)
                self.granted = 1
                self.grant_cycle = self.cycle
                self.grant_type = kind
                self.request_cycles = 0
                self.release_wait = 0
                if kind == 3:
                    self.debt = [self.grant_debt if (self.present >> rank) & 1 else 0
                                 for rank in range(RANKS)]
                    self.refresh_timer = 0
                    self.debt_paid = False
        else:
            self.request_cycles = 0
        self.drive("own_granted", self.granted)
        self.drive("own_write_ready", self.granted)
        self.drive("own_refused", self.refused)

    # ------------------------------------------------------------------------
    # Op sink: command timing, DRAM mode and refresh rules, reads
    # ------------------------------------------------------------------------
    def op_sink(self):
        dut = self.dut
        cycle = self.cycle

        # Refresh debt of a training grant
        if self.granted and self.grant_type == 3:
            self.refresh_timer += 1
            if self.refresh_timer >= (self.t_refi + 3) // 4:
                self.refresh_timer = 0
                for rank in range(RANKS):
                    if (self.present >> rank) & 1:
                        self.debt[rank] += 1
            for rank in range(RANKS):
                if self.debt[rank] > 8 or self.debt[rank] < -8:
                    self.error(f"rank {rank} refresh debt {self.debt[rank]}")
                    self.debt[rank] = max(-8, min(8, self.debt[rank]))
            self.max_debt = max(self.max_debt, max(self.debt))
            self.min_debt = min(self.min_debt, min(self.debt))
            # A rank in normal mode is refreshed at every point boundary. One
            # that has left WL or MPR mode is checked again once paid up.
            if self.debt_paid:
                for rank in range(RANKS):
                    if self.wl_mode[rank] or self.mpr_mode[rank] or self.vref_mode[rank]:
                        self.mode_debt[rank] = True
                    elif self.debt[rank] <= 0:
                        self.mode_debt[rank] = False
                    if not self.mode_debt[rank] and self.debt[rank] > 2:
                        self.error(f"rank {rank} in normal mode with debt {self.debt[rank]}")
                        self.debt_paid = False

        # Returns
        returned = [when for when in self.reads if when <= cycle]
        self.reads = [when for when in self.reads if when > cycle]
        sampled = [when for when in self.samples if when <= cycle]
        self.samples = [when for when in self.samples if when > cycle]
        for _ in returned + sampled:
            self.result_arrives()

        # Ready for the coming edge, tRFC per rank, then the handshake at it
        valid = self.activity >> A_OP & 1
        rank_free = True
        if valid:
            rank_free = cycle >= self.rank_busy[int(dut.op_rank.value)]
            if int(dut.op_kind.value) == OP_RD:
                rank_free = rank_free and cycle - self.last_write_cycle >= WRITE_TO_READ
        ready = int(cycle >= self.busy_until and rank_free and
                    (self.op_ready_rate >= 1.0 or self.rng.random() < self.op_ready_rate))
        self.op_ready = ready
        self.drive("op_ready", ready)
        if valid and ready:
            self.take_op()
        elif ready and not valid and self.data_kind is not None and \
                0 < self.data_run < self.bursts:
            self.bubbles += 1
        self.drive("op_idle", int(cycle >= max([self.busy_until] + self.rank_busy) and
                                  not (valid and ready)))
        self.drive("own_reads_pending", int(bool(self.reads)))

    def take_op(self):
        dut = self.dut
        cycle = self.cycle
        kind = int(dut.op_kind.value)
        rank = int(dut.op_rank.value)
        bg = int(dut.op_bg.value)
        bank = int(dut.op_bank.value)
        address = int(dut.op_address.value)
        mask = int(dut.op_byte_mask.value)
        tag_kind = int(dut.op_tag_kind.value)
        key = int(dut.op_tag_key.value)
        self.ops.append((cycle, kind, rank, bg, bank, address, mask, tag_kind, key))

        if not self.granted:
            self.error(f"op {kind} while not granted")
        if self.grant_type == 3 and not self.debt_paid and kind not in (OP_PREA, OP_REF):
            self.error(f"op {kind} before the grant debt was paid")
        # The PHY's transfer of the last code two cycles before the data op
        # keeps its apply time with the command generator's latency
        if kind in DATA_OPS and (self.code_buffer or
                                 cycle - self.last_transfer_cycle < APPLY_LEAD):
            self.error(f"data op {cycle - self.last_transfer_cycle} cycles after a code "
                       f"transfer, {len(self.code_buffer)} codes not transferred")

        # Dense points
        if kind in DATA_OPS:
            if kind == self.data_kind:
                self.data_run += 1
            else:
                self.data_kind = kind
                self.data_run = 1
            if self.data_run >= self.bursts:
                self.data_run = 0
        else:
            self.data_kind = None
            self.data_run = 0

        opened = self.open_rows[rank]
        in_mode = self.wl_mode[rank] or self.mpr_mode[rank]
        no_refresh = in_mode or self.vref_mode[rank]
        if kind == OP_MRS:
            number = (bg & 1) << 2 | bank
            if opened:
                self.error(f"MRS to rank {rank} with a bank open")
            if number == 1:
                self.wl_mode[rank] = bool(address >> 7 & 1)
                self.qoff[rank] = bool(address >> 12 & 1)
                if self.wl_mode[rank]:
                    self.check_pulled_in("write leveling", rank)
            elif number == 3:
                self.mpr_mode[rank] = bool(address >> 2 & 1)
                if self.mpr_mode[rank]:
                    self.check_pulled_in("MPR", rank)
                    if (address >> 11) & 3 != 2 or address & 3 != 0:
                        self.error(f"MR3 {address:#x}: not page 0 staggered")
            elif number == 4:
                self.preamble[rank] = bool(address >> 10 & 1)
                if self.preamble[rank] and not self.mpr_mode[rank]:
                    self.error("read preamble training outside MPR mode")
            elif number == 6:
                if address >> 7 & 1 and not self.vref_mode[rank]:
                    self.check_pulled_in("VrefDQ training", rank)
                # DDR4 leaves VrefDQ training with A7 = 1, then A7 = 0, at one value
                previous = self.mr6[rank]
                if self.vref_mode[rank] and not address >> 7 & 1 and \
                        not (previous >> 7 & 1 and (previous & 0x7F) == (address & 0x7F)):
                    self.error(f"MR6 {address:#x} leaves VrefDQ training after {self.mr6[rank]:#x}")
                self.vref_mode[rank] = bool(address >> 7 & 1)
                self.mr6[rank] = address
        elif kind == OP_REF:
            if no_refresh:
                self.error(f"REF to rank {rank} in write-leveling, MPR or VrefDQ training mode")
            if opened:
                self.error(f"REF to rank {rank} with a bank open")
            self.debt[rank] -= 1
            if all(self.debt[other] <= 0 for other in range(RANKS)):
                self.debt_paid = True
        elif kind == OP_PREA:
            self.open_rows[rank] = set()
        elif kind == OP_PRE:
            self.open_rows[rank].discard((bg, bank))
        elif kind == OP_ACT:
            if (bg, bank) in opened:
                self.error(f"ACT to an open bank of rank {rank}")
            if in_mode:
                self.error(f"ACT to rank {rank} in write-leveling or MPR mode")
            opened.add((bg, bank))
        elif kind in (OP_WR, OP_RD):
            if (bg, bank) not in opened:
                self.error(f"{'WR' if kind == OP_WR else 'RD'} to a closed bank of rank {rank}")
            if in_mode:
                self.error(f"data op to rank {rank} in write-leveling or MPR mode")
        elif kind in (OP_MPR_RD, OP_MPR_WR):
            if not self.mpr_mode[rank]:
                self.error(f"MPR op to rank {rank} outside MPR mode")
            # The staggered format returns every location from location 0
            if kind == OP_MPR_RD and (bg or bank or address):
                self.error(f"MPR read of BG {bg}, BA {bank}, column {address:#x}")
        elif kind == OP_WL_PULSE:
            if not self.wl_mode[rank]:
                self.error(f"WL pulse to rank {rank} outside write leveling")

        if kind in READ_OPS:
            self.reads.append(cycle + READ_LATENCY)
        elif kind == OP_WL_PULSE:
            self.samples.append(cycle + WL_SAMPLE_DELAY)

        spacing = OP_SPACING[kind]
        if kind == OP_REF:
            self.rank_busy[rank] = cycle + T_RFC
            spacing = 1
        if kind == OP_WR:
            self.last_write_cycle = cycle
        self.busy_until = cycle + spacing

    def pull_limit(self):
        return min(self.pull_in, 8 - self.grant_debt)

    def check_pulled_in(self, mode, rank):
        # One tREFI tick may fall between the last REF and the entry
        if self.debt[rank] > -self.pull_limit() + 1:
            self.error(f"{mode} entered with rank {rank} debt {self.debt[rank]}")

    # ------------------------------------------------------------------------
    # Code sink
    # ------------------------------------------------------------------------
    def code_sink(self):
        """The code channel and the PHY: two codes buffered, the PHY takes the head at random."""
        dut = self.dut
        self.code_ready = int(self.code_ready_rate >= 1.0 or
                              self.rng.random() < self.code_ready_rate)
        self.code_ready = int(self.code_ready and len(self.code_buffer) < 2)
        # A code taken from the sequencer reaches the PHY a cycle later at the earliest
        applied = 0
        source = SOURCE_SWEEP
        if self.code_buffer and self.code_buffer[0][0] < self.cycle and \
                (self.phy_ready_rate >= 1.0 or self.rng.random() < self.phy_ready_rate):
            entry = self.code_buffer.pop(0)
            rank, kind, index, value = entry[1:5]
            source = entry[5] if len(entry) > 5 else SOURCE_SWEEP
            applied = 1
            self.last_transfer_cycle = self.cycle
            self.drive("applied_rank", rank)
            self.drive("applied_kind", kind)
            self.drive("applied_index", index)
            self.drive("applied_value", value)
        self.drive("applied_valid", applied)
        self.drive("applied_source", source)
        self.drive("applied_waiting", int(bool(self.code_buffer)))
        self.drive("code_ready", self.code_ready)
        if self.activity >> A_CODE & 1 and self.code_ready:
            code = (self.cycle, int(dut.code_rank.value), int(dut.code_kind.value),
                    int(dut.code_index.value), int(dut.code_value.value))
            self.codes.append(code)
            self.code_buffer.append(code)
            self.store[code[1:4]] = code[4]
            self.last_code_cycle = self.cycle
            if self.reads and self.grant_type == 3:
                self.error("code written while reads of a point are in flight")
            if not self.granted:
                self.error("code written while not granted")
            if code[4] > CODE_MAX.get(code[2], 0):
                self.error(f"code {code} beyond its field")

    # ------------------------------------------------------------------------
    # Eye stub
    # ------------------------------------------------------------------------
    def result_arrives(self):
        if self.sweep is None:
            self.error("result outside a sweep")
            return
        self.sweep["results"] += 1
        if self.sweep["results"] == self.sweep["bursts"]:
            self.sweep["results"] = 0
            self.point_done_due.append(self.cycle + 2)

    def eye_stub(self):
        dut = self.dut
        cycle = self.cycle
        activity = self.activity
        if activity >> A_SWEEP_BEGIN & 1:
            base = int(dut.eye_base.value)
            self.sweep = {
                "cycle": cycle,
                "mode": int(dut.eye_mode.value),
                "base": [field(base, byte, CODE_W) for byte in range(BYTES)],
                "step_log": int(dut.eye_sweep_step_log.value),
                "bursts": int(dut.eye_bursts.value),
                "vote_limit": int(dut.eye_vote_limit.value),
                "bit_skip": int(dut.eye_bit_skip.value),
                "byte_skip": int(dut.eye_byte_skip.value),
                "rank": int(dut.run_rank.value),
                "step": int(dut.run_step.value),
                "window": bool(self.granted) and self.grant_type == 0,
                "points": 0,
                "results": 0,
                "ended": False,
            }
            self.sweeps.append(self.sweep)
            self.result_valid = 0
            self.point_done_due = []
        if activity >> A_SWEEP_END & 1:
            if self.sweep is None or self.point_done_due:
                self.error("sweep end before the last point was done")
            else:
                self.sweep["ended"] = True
                self.sweep["end_cycle"] = cycle
                self.results_due = cycle + 3
        point_done = 0
        if self.point_done_due and self.point_done_due[0] <= cycle:
            self.point_done_due.pop(0)
            point_done = 1
            self.sweep["points"] += 1
            self.point_pass_now()
        self.drive("eye_point_done", point_done)
        if self.results_due is not None and cycle >= self.results_due:
            self.results_due = None
            self.drive_results(self.sweep)
            self.result_valid = 1
        self.drive("eye_result_valid", self.result_valid)

        # Vref scans
        if activity >> A_VREF_BEGIN & 1:
            self.vref_begun += 1
            dut.eye_vref_valid.value = 0
        if activity >> A_VREF_POINT & 1:
            self.vref_points.append((int(dut.eye_vref_value.value),
                                     int(dut.eye_vref_min_width.value)))
        if activity >> A_VREF_END & 1:
            self.vref_due = cycle + 3
        if self.vref_due is not None and cycle >= self.vref_due:
            self.vref_due = None
            channel = self.channels[int(dut.run_rank.value)]
            dut.eye_vref_byte_found.value = sum(1 << byte for byte in range(BYTES)
                                                if byte not in channel.read_vref_fail_bytes)
            dut.eye_vref_byte_choice.value = pack(channel.read_vref, VREF_W)
            dut.eye_vref_rank_found.value = int(not channel.write_vref_fail)
            dut.eye_vref_rank_choice.value = channel.write_vref
            dut.eye_vref_valid.value = 1

    def point_pass_now(self):
        if self.sweep.get("window"):
            first = self.sweep["points"] == 1
            self.dut.eye_point_pass.value = self.window_left_pass if first else \
                self.window_right_pass
        else:
            self.dut.eye_point_pass.value = (1 << BYTES) - 1

    def drive_results(self, sweep):
        """Set results of the sweep from the channel, by mode and place in the step."""
        dut = self.dut
        channel = self.channels[sweep["rank"]]
        mode = sweep["mode"]
        found = [1] * BITS
        left = [0] * BITS
        right = [0] * BITS
        deskew = [0] * BITS
        byte_found = [1] * BYTES
        byte_code = [0] * BYTES
        halves = [0] * BYTES
        fine = sweep["step_log"] == 0
        if mode == SWEEP_WL_EDGE:
            byte_code = channel.wl_fine if fine else channel.wl_coarse
            byte_found = [0 if byte in channel.dead_wl_bytes else 1 for byte in range(BYTES)]
        elif mode == SWEEP_GATE_EDGE:
            byte_code = channel.gate_fine if fine else channel.gate_coarse
            byte_found = [0 if byte in channel.dead_gate_bytes else 1 for byte in range(BYTES)]
        elif mode == SWEEP_FIRST:
            byte_code = [sweep["base"][byte] + 128 * channel.cycle_select[byte]
                         for byte in range(BYTES)]
            byte_found = [0 if byte in channel.cycle_fail_bytes else 1 for byte in range(BYTES)]
        else:
            write = mode == SWEEP_WRITE_EYE
            final = sweep["step_log"] == self.eye_log
            vref_step = sweep["step"] in (STEP_RD_VREF, STEP_WR_VREF)
            left, right, deskew, byte_code, halves = channel.eye(write, final, sweep["cycle"]
                                                                 if not final else
                                                                 channel.rank * 2 + write,
                                                                 vref_step)
            left = list(left)
            right = list(right)
            clipped = [0] * BITS
            if not write:
                for bit in channel.dead_read_bits:
                    found[bit] = 0
                if final and sweep["step"] == STEP_RD_VREF:
                    for byte in channel.final_dead_read_bytes:
                        for bit in range(byte * 8, byte * 8 + 8):
                            found[bit] = 0
                for bit in channel.clipped_read_bits:
                    clipped[bit] = 1
            else:
                for bit in channel.dead_write_bits:
                    found[bit] = 0
            dut.eye_bit_clipped.value = pack(clipped, 1)
            if write and final:
                for bit in channel.narrow_write_bits:
                    right[bit] = left[bit] + self.write_min - 2
            byte_found = [int(any(found[byte * 8:byte * 8 + 8])) for byte in range(BYTES)]
        sweep["results_given"] = (found, left, right, deskew, byte_found, byte_code, halves)
        dut.eye_bit_found.value = pack(found, 1)
        dut.eye_bit_left.value = pack(left, CODE_W)
        dut.eye_bit_right.value = pack(right, CODE_W)
        dut.eye_bit_deskew.value = pack(deskew, DESKEW_W)
        dut.eye_byte_found.value = pack(byte_found, 1)
        dut.eye_byte_code.value = pack(byte_code, CODE_W)
        dut.eye_byte_half.value = pack(halves, WIDTH_W)

    # ------------------------------------------------------------------------
    # Records, events, windows
    # ------------------------------------------------------------------------
    def monitors(self):
        dut = self.dut
        activity = self.activity
        if activity >> A_FAIL & 1:
            self.fail_records.append((int(dut.record_fail_rank.value),
                                      int(dut.record_fail_step.value),
                                      int(dut.record_fail_bits.value),
                                      int(dut.record_fail_bytes.value)))
        if activity >> A_EDGE & 1:
            self.edges.append((int(dut.record_edge_rank.value), int(dut.record_edge_write.value),
                               int(dut.record_edge_bit.value), int(dut.record_edge_left.value),
                               int(dut.record_edge_right.value)))
        if activity >> A_CLEAR & 1:
            self.record_clears.append(int(dut.record_clear_ranks.value))
        if activity >> A_EVENT & 1:
            self.events.append((self.cycle, int(dut.run_event_pulse.value)))
        if activity >> A_WINDOW & 1 and int(dut.window_trained.value):
            half = int(dut.window_trained_half.value)
            self.trained.append((int(dut.window_trained_rank.value),
                                 [field(half, byte, WIDTH_W) for byte in range(BYTES)]))
        # The tracker latches the centers a cycle after the window opens
        self.drive("window_latched", int(dut.window_opened.value))
        if self.cycle % 16 == 0:
            self.drive("window_byte_ok", self.window_byte_ok)
            self.drive("window_center", pack(self.window_center, DELAY_W))
            self.drive("window_probe_left", pack(self.window_probe_left, DELAY_W))
            self.drive("window_probe_right", pack(self.window_probe_right, DELAY_W))
            self.drive("window_decided", pack(self.decided(), DELAY_W))
        if activity >> A_WINDOW & 1 and int(dut.window_result.value):
            self.window_results.append((self.cycle, int(dut.window_left_pass.value),
                                        int(dut.window_right_pass.value)))

    def decided(self):
        """Tracker decision of the specification from the set probe results."""
        centers = []
        for byte in range(BYTES):
            left = (self.window_left_pass >> byte) & 1
            right = (self.window_right_pass >> byte) & 1
            center = self.window_center[byte]
            if not left and right:
                center += 1
            elif left and not right:
                center -= 1
            centers.append(center)
        return centers

    # ------------------------------------------------------------------------
    # Run control
    # ------------------------------------------------------------------------
    async def pulse(self, name, value=1):
        getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    async def override(self, rank, kind, index, value):
        """A code from another source, such as a software override, through the PHY."""
        self.code_buffer.append((self.cycle, rank, kind, index, value, SOURCE_OVERRIDE))
        self.store[(rank, kind, index)] = value
        for _ in range(8):
            await FallingEdge(self.dut.clk)
            if not self.code_buffer:
                return
        self.error(f"override {(rank, kind, index, value)} not taken by the PHY")

    async def start_run(self, ranks, steps):
        self.prior = dict(self.store)
        self.dut.run_rank_mask.value = ranks
        self.dut.run_step_mask.value = steps
        await self.pulse("run_start")

    async def wait_idle(self, limit):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if not int(self.dut.run_busy.value):
                for _ in range(3):
                    await FallingEdge(self.dut.clk)
                return True
        return False

    def finish(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


# ============================================================================
# Independent model of the trained codes
# ============================================================================
def expected_codes(env, rank, steps):
    """Final codes of a rank from the eye results the stub gave."""
    channel = env.channels[rank]
    expect = {}
    sweeps = [sweep for sweep in env.sweeps if sweep["rank"] == rank and not sweep["window"]]

    def last(mode, step_log=None):
        chosen = [sweep for sweep in sweeps if sweep["mode"] == mode and
                  (step_log is None or sweep["step_log"] == step_log)]
        return chosen[-1] if chosen else None

    if steps & (1 << STEP_WL):
        for byte in range(BYTES):
            if byte not in channel.dead_wl_bytes:
                expect[(rank, CODE_WL, byte)] = channel.wl_fine[byte]
    if steps & (1 << STEP_GATE):
        for byte in range(BYTES):
            expect[(rank, CODE_GATE, byte)] = channel.gate_fine[byte]
    if steps & (1 << STEP_WL_CYCLE):
        sweep = last(SWEEP_FIRST)
        for byte in range(BYTES):
            if byte in channel.cycle_fail_bytes:
                # A failing byte keeps the codes it had before the run's step
                expect[(rank, CODE_WR_DQ, byte)] = env.prior.get((rank, CODE_WR_DQ, byte), 0)
                for bit in range(byte * 8, byte * 8 + 8):
                    expect[(rank, CODE_WR_DESKEW, bit)] = env.prior.get(
                        (rank, CODE_WR_DESKEW, bit), 0)
            elif byte not in channel.dead_wl_bytes:
                expect[(rank, CODE_WL, byte)] = sweep["base"][byte] + \
                    128 * channel.cycle_select[byte]
    for write, kind, deskew_kind in ((0, CODE_RD_DQS, CODE_RD_DESKEW),
                                     (1, CODE_WR_DQ, CODE_WR_DESKEW)):
        mode = SWEEP_WRITE_EYE if write else SWEEP_READ_EYE
        sweep = last(mode, env.eye_log)
        if sweep is None:
            continue
        found, left, right, deskew, _, byte_code, _ = sweep["results_given"]
        vref_on = steps & (1 << (STEP_WR_VREF if write else STEP_RD_VREF))
        minimum = env.write_min if write else env.read_min
        skip = sweep["bit_skip"]
        for byte in range(BYTES):
            kept = []
            for bit in range(byte * 8, byte * 8 + 8):
                width = right[bit] - left[bit] + 1
                if (skip >> bit) & 1 or (sweep["byte_skip"] >> byte) & 1:
                    continue
                if not found[bit] or width < minimum or \
                        (not write and bit in channel.clipped_read_bits):
                    continue
                kept.append(bit)
                expect[(rank, deskew_kind, bit)] = deskew[bit]
            if kept:
                expect[(rank, kind, byte)] = byte_code[byte]
        del vref_on
    if steps & (1 << STEP_RD_VREF):
        for byte in range(BYTES):
            expect[(rank, CODE_RD_VREF, byte)] = channel.read_vref[byte]
    return expect


def sweep_modes(env, rank):
    return [sweep["mode"] for sweep in env.sweeps if sweep["rank"] == rank and not sweep["window"]]


def expected_modes(env, steps):
    modes = []
    if steps & (1 << STEP_WL):
        modes += [SWEEP_WL_EDGE] * 2
    if steps & (1 << STEP_GATE):
        modes += [SWEEP_GATE_EDGE] * 2
    if steps & (1 << STEP_RD_EYE):
        modes += [SWEEP_READ_EYE]
    if steps & (1 << STEP_RD_VREF):
        modes += [SWEEP_READ_EYE] * (env.read_vref[1] + 1)
    if steps & (1 << STEP_WL_CYCLE):
        modes += [SWEEP_FIRST]
    if steps & (1 << STEP_WR_EYE):
        modes += [SWEEP_WRITE_EYE]
    if steps & (1 << STEP_WR_VREF):
        modes += [SWEEP_WRITE_EYE] * (env.write_vref[2] + 1)
    return modes


def expected_points(env, sweep):
    """Points of a sweep by the specification's ranges."""
    mode = sweep["mode"]
    log = sweep["step_log"]
    if mode == SWEEP_WL_EDGE:
        return 256 >> log if log == env.coarse_log else (1 << env.coarse_log) + 5
    if mode == SWEEP_GATE_EDGE:
        return 2048 >> log if log == env.coarse_log else (1 << env.coarse_log) + 5
    if mode == SWEEP_FIRST:
        # Every m for which some unskipped byte's candidate fits the field
        bases = [sweep["base"][byte] for byte in range(BYTES) if not (sweep["byte_skip"] >> byte) & 1]
        return max(m for m in range(4) if any(base + 128 * m <= 511 for base in bases)) + 1
    return 128 >> log


def check_sweeps(env, rank, steps):
    modes = sweep_modes(env, rank)
    if modes != expected_modes(env, steps):
        env.error(f"rank {rank} sweep modes {modes}, expected {expected_modes(env, steps)}")
    for sweep in env.sweeps:
        if sweep["rank"] != rank or sweep["window"]:
            continue
        points = expected_points(env, sweep)
        if sweep["points"] != points or not sweep["ended"]:
            env.error(f"sweep mode {sweep['mode']} log {sweep['step_log']}: "
                      f"{sweep['points']} points, expected {points}")
        if sweep["bursts"] != env.bursts or sweep["vote_limit"] != env.vote_limit:
            env.error("sweep N or vote limit differs from the settings")
    # Fine sweeps start a coarse step and two taps below the coarse edge
    channel = env.channels[rank]
    if steps & (1 << STEP_WL):
        for sweep in env.sweeps:
            if sweep["rank"] != rank or sweep["mode"] != SWEEP_FIRST:
                continue
            for byte in range(BYTES):
                if not (sweep["byte_skip"] >> byte) & 1 and sweep["base"][byte] != channel.wl_fine[byte]:
                    env.error(f"cycle select of byte {byte} from {sweep['base'][byte]}, "
                              f"leveled {channel.wl_fine[byte]}")
    for mode, coarse, middle in ((SWEEP_WL_EDGE, channel.wl_coarse, 0),
                                 (SWEEP_GATE_EDGE, channel.gate_coarse, TAPS_PER_CK // 2)):
        fine = [sweep for sweep in env.sweeps if sweep["rank"] == rank and sweep["mode"] == mode
                and sweep["step_log"] == 0]
        for sweep in fine:
            for byte in range(BYTES):
                if (sweep["byte_skip"] >> byte) & 1:
                    continue
                base = max(coarse[byte] - middle - (1 << env.coarse_log) - 2, 0)
                if sweep["base"][byte] != base:
                    env.error(f"fine sweep mode {mode} byte {byte} base {sweep['base'][byte]}, "
                              f"expected {base}")


def check_codes(env, rank, steps):
    expect = expected_codes(env, rank, steps)
    for key, value in expect.items():
        seen = env.store.get(key)
        if seen != value:
            env.error(f"code rank {key[0]} kind {key[1]} index {key[2]}: {seen}, expected {value}")


SWEPT_KIND = {SWEEP_WL_EDGE: CODE_WL, SWEEP_GATE_EDGE: CODE_GATE, SWEEP_READ_EYE: CODE_RD_DQS,
              SWEEP_WRITE_EYE: CODE_WR_DQ, SWEEP_FIRST: CODE_WL}


def check_point_codes(env):
    """Inside a sweep only its code kind moves: base + (k << step_log) to each unskipped byte."""
    for sweep in env.sweeps:
        if sweep["window"] or "end_cycle" not in sweep:
            continue
        kind = SWEPT_KIND[sweep["mode"]]
        # Codes of an earlier job may still drain at the sweep's start
        inside = [code for code in env.codes if sweep["cycle"] < code[0] <= sweep["end_cycle"]
                  and code[2] == kind]
        expect = []
        for point in range(sweep["points"]):
            for byte in range(BYTES):
                value = sweep["base"][byte] + (point << sweep["step_log"])
                if not (sweep["byte_skip"] >> byte) & 1 and value <= CODE_MAX[kind]:
                    expect.append((sweep["rank"], kind, byte, value))
        seen = [code[1:] for code in inside]
        if seen != expect:
            env.error(f"sweep mode {sweep['mode']} at {sweep['cycle']}: {len(seen)} codes, "
                      f"first {seen[:3]}, expected {len(expect)}, first {expect[:3]}")
            return


def codes_between(env, begin, end):
    return [code for code in env.codes if begin <= code[0] <= end]


def okay_bytes(env):
    return [byte for byte in range(BYTES) if (env.window_byte_ok >> byte) & 1]


def check_keys(env):
    """Training keys {step, point, burst, 0}, burst k at column 8k, reads of written keys."""
    written = set()
    for op in env.ops:
        kind, address, key = op[1], op[5], op[8]
        if kind not in (OP_WR, OP_RD):
            continue
        burst = (key >> 1) & 0xF
        if key & 1 or burst >= env.bursts or address != 8 * burst:
            env.error(f"op {op}: key {key:#x} at column {address}")
            return
        if kind == OP_WR:
            written.add((op[2], address, key))
        elif (op[2], address, key) not in written:
            env.error(f"read {op} of a key never written there")
            return


# ============================================================================
# Tests
# ============================================================================
async def new_env(dut, seed, **settings):
    env = Env(dut, random.Random(seed))
    for name, value in settings.items():
        setattr(env, name, value)
    await env.start()
    return env


@cocotb.test()
async def test_one_rank(dut):
    """Every step on one rank with the default settings: order, codes, time."""
    env = await new_env(dut, 11)
    await env.start_run(0x1, ALL_STEPS)
    assert await env.wait_idle(TRAINING_TARGET), "run did not end"
    state = int(dut.run_state.value)
    cycles = int(dut.run_cycles.value)
    dut._log.info("one rank: %d DFI cycles, %d ops, %d codes, %d bubbles", cycles, len(env.ops),
                  len(env.codes), env.bubbles)
    if state != STATE_DONE:
        env.error(f"state {state}, expected DONE")
    if not any(events >> IRQ_DONE & 1 for _, events in env.events):
        env.error("no DONE event")
    if cycles > TRAINING_TARGET:
        env.error(f"training took {cycles} cycles, target {TRAINING_TARGET}")
    if env.bubbles:
        env.error(f"{env.bubbles} idle cycles inside points")
    if int(dut.run_trackable.value) != 1 or int(dut.run_training.value) != 0:
        env.error("rank 0 not trackable after the run")
    if env.record_clears != [0x1]:
        env.error(f"record clears {env.record_clears}")
    if env.fail_records:
        env.error(f"fail records {env.fail_records}")
    check_sweeps(env, 0, ALL_STEPS)
    check_codes(env, 0, ALL_STEPS)
    check_point_codes(env)
    check_keys(env)
    channel = env.channels[0]
    mr6 = env.mr6[0]
    if mr6 & 0x7F != channel.write_vref or mr6 >> 8 != MISSION_MR[6] >> 8:
        env.error(f"MR6 {mr6:#x} at the end, expected Vref {channel.write_vref}")
    if [value for value, _ in env.vref_points] != \
            [16 + 2 * j for j in range(16)] + [8 + 2 * j for j in range(16)]:
        env.error(f"Vref points {env.vref_points}")
    # The last edges of every bit are the final eyes' results
    for write, mode in ((0, SWEEP_READ_EYE), (1, SWEEP_WRITE_EYE)):
        final = [sweep for sweep in env.sweeps if sweep["mode"] == mode and
                 sweep["step_log"] == env.eye_log][-1]
        found, left, right = final["results_given"][:3]
        last = {edge[2]: edge[3:] for edge in env.edges if edge[0] == 0 and edge[1] == write}
        for bit in range(BITS):
            if found[bit] and last.get(bit) != (left[bit], right[bit]):
                env.error(f"edges of bit {bit} write {write}: {last.get(bit)}")
                break
    halves = channel.eye(1, True, 1)[4]
    if env.trained != [(0, halves)]:
        env.error(f"trained pulses {env.trained}, expected rank 0 with {halves}")
    env.finish()


@cocotb.test()
async def test_two_ranks(dut):
    """Two ranks: a dead read bit on rank 0, a narrow write bit on rank 1, every step runs."""
    env = await new_env(dut, 22, present=0x3, bursts=4, read_vref=(20, 3, 4),
                        write_vref=(10, 1, 3, 4), op_ready_rate=0.8, code_ready_rate=0.7,
                        phy_ready_rate=0.7)
    env.channels[0].dead_read_bits = {5}
    env.channels[1].narrow_write_bits = {20}
    env.channels[1].clipped_read_bits = {40}
    env.channels[1].cycle_fail_bytes = {3}
    # Late leveled codes on rank 1 leave room for three whole-CK candidates only
    env.channels[1].wl_coarse = [224] * BYTES
    env.channels[1].wl_fine = [224 - 3 - byte for byte in range(BYTES)]
    await env.start_run(0x3, ALL_STEPS)
    assert await env.wait_idle(TRAINING_TARGET * 2), "run did not end"
    state = int(dut.run_state.value)
    if state != STATE_FAILED:
        env.error(f"state {state}, expected FAILED")
    if not any(events >> IRQ_FAILED & 1 for _, events in env.events):
        env.error("no FAILED event")
    expected = {(0, STEP_RD_EYE, 1 << 5, 0), (1, STEP_WR_VREF, 1 << 20, 0),
                (1, STEP_RD_EYE, 1 << 40, 0), (1, STEP_WL_CYCLE, 0, 1 << 3)}
    if set(env.fail_records) != expected:
        env.error(f"fail records {env.fail_records}, expected {expected}")
    for rank in (0, 1):
        check_sweeps(env, rank, ALL_STEPS)
        check_codes(env, rank, ALL_STEPS)
    check_point_codes(env)
    # The dead bit keeps the deskew it had, and is left out of later sweeps of rank 0 only
    if env.store.get((0, CODE_RD_DESKEW, 5)) != 0:
        env.error("dead bit 5 did not keep its deskew")
    check_keys(env)
    first_eye = [sweep for sweep in env.sweeps if sweep["rank"] == 0 and
                 sweep["mode"] == SWEEP_READ_EYE][0]
    for sweep in env.sweeps:
        skipped = (sweep["bit_skip"] >> 5) & 1
        later = sweep["rank"] == 0 and sweep["cycle"] > first_eye["cycle"]
        if skipped != int(later):
            env.error(f"bit 5 skip {skipped} in rank {sweep['rank']} mode {sweep['mode']}")
    # Write leveling of one rank turns the other's outputs off
    qoff = [op for op in env.ops if op[1] == OP_MRS and (op[3] & 1) << 2 | op[4] == 1 and
            op[5] >> 12 & 1]
    if sorted({op[2] for op in qoff}) != [0, 1]:
        env.error("write leveling did not turn off the other rank's outputs")
    if int(dut.run_trackable.value) != 0:
        env.error(f"trackable {int(dut.run_trackable.value):#x} after two failing ranks")
    if [rank for rank, _ in env.trained] != [0, 1]:
        env.error(f"trained pulses {env.trained}")
    env.finish()


@cocotb.test()
async def test_refused(dut):
    """A refused training grant ends the run with NO_GRANT and no op."""
    env = await new_env(dut, 33)
    env.refuse = True
    await env.pulse("run_load_ranks", 0x1)
    await env.start_run(0x1, ALL_STEPS)
    assert await env.wait_idle(1000), "run did not end"
    if int(dut.run_state.value) != STATE_NO_GRANT:
        env.error(f"state {int(dut.run_state.value)}, expected NO_GRANT")
    if not any(events >> IRQ_NO_GRANT & 1 for _, events in env.events):
        env.error("no NO_GRANT event")
    for _ in range(5):
        await FallingEdge(dut.clk)
    if int(dut.own_request.value) or env.ops or env.codes:
        env.error("request held or ops issued after the refusal")
    if int(dut.run_trackable.value) != 1:
        env.error("a refused run changed TRACKABLE")
    env.finish()


@cocotb.test()
async def test_abort(dut):
    """ABORT inside each step: drain, mode registers restored, PREA, release, ABORTED."""
    env = await new_env(dut, 44, bursts=8, read_vref=(20, 2, 4), write_vref=(10, 0, 2, 4),
                        op_ready_rate=0.8, code_ready_rate=0.7, phy_ready_rate=0.7)
    for step in range(7):
        steps = 1 << step
        env.sweeps = []
        ops_before = len(env.ops)
        await env.start_run(0x1, steps)
        # Abort just after the first data op of a point, a few points into the step
        for _ in range(400000):
            await FallingEdge(dut.clk)
            current = [sweep for sweep in env.sweeps if sweep["step"] == step]
            if current and current[0]["points"] >= 2 and env.ops and \
                    env.ops[-1][0] == env.cycle and env.ops[-1][1] in DATA_OPS and \
                    env.data_run == 1:
                break
        await env.pulse("run_abort")
        abort_cycle = env.cycle
        assert await env.wait_idle(20000), f"abort in step {step} did not end"
        if int(dut.run_state.value) != STATE_ABORTED:
            env.error(f"step {step}: state {int(dut.run_state.value)}, expected ABORTED")
        after = [op for op in env.ops[ops_before:] if op[0] >= abort_cycle]
        # The op in progress and the two the emitter holds may still go out
        data_after = [op for op in after if op[1] in DATA_OPS]
        if len(data_after) > 3:
            env.error(f"step {step}: {len(data_after)} data ops after the abort")
        if not any(op[1] == OP_PREA for op in after):
            env.error(f"step {step}: no PREA after the abort")
        for rank in range(RANKS):
            if env.wl_mode[rank] or env.mpr_mode[rank] or env.preamble[rank] or \
                    env.vref_mode[rank] or env.qoff[rank]:
                env.error(f"step {step}: mode registers of rank {rank} not restored")
        if int(dut.run_trackable.value):
            env.error(f"step {step}: rank trackable after an abort")
        dut._log.info("abort in step %d: %d data ops after ABORT, ended %d cycles later", step,
                      len(data_after), env.cycle - abort_cycle)
    if sum(events >> IRQ_ABORTED & 1 for _, events in env.events) != 7:
        env.error("ABORTED events missing")
    env.finish()


@cocotb.test()
async def test_window(dut):
    """Tracking windows: probe ops and codes, decision restored, length, a skipped window."""
    env = await new_env(dut, 55, interval=300, skip_limit=2)
    env.window_left_pass = 0b101010101
    env.window_right_pass = 0b110011001
    env.window_byte_ok = 0b111111110
    dut.run_load_ranks.value = 0x1
    await FallingEdge(dut.clk)
    dut.run_load_ranks.value = 0
    dut.track_enable.value = 1
    for _ in range(1200):
        await FallingEdge(dut.clk)
        if len(env.grants) >= 2:
            break
    if len(env.grants) < 2:
        env.error(f"{len(env.grants)} windows in 1200 cycles")
    for kind, begin, end in env.grants:
        if kind != 0:
            env.error(f"window request type {kind}")
        if end - begin > WINDOW_LIMIT:
            env.error(f"window held {end - begin} cycles")
        dut._log.info("window from %d to %d: %d cycles", begin, end, end - begin)
    begin, end = env.grants[0][1], env.grants[0][2]
    for op in env.ops:
        if begin <= op[0] <= end:
            dut._log.info("window op %d at +%d", op[1], op[0] - begin)
    for code in codes_between(env, begin, end):
        dut._log.info("window code %d at +%d", code[4], code[0] - begin)
    ops = [op[1] for op in env.ops if begin <= op[0] <= end]
    if ops != [OP_ACT, OP_WR, OP_RD, OP_WR, OP_RD, OP_PRE]:
        env.error(f"window ops {ops}")
    reads = [op for op in env.ops if begin <= op[0] <= end and op[1] == OP_RD]
    writes = [op for op in env.ops if begin <= op[0] <= end and op[1] == OP_WR]
    count = 0
    keys = [(0, 7 << 13 | count << 5), (8, 7 << 13 | count << 5 | 2)]
    if [op[7] for op in reads] != [READ_PROBE] * 2 or \
            [(op[5], op[8]) for op in reads] != keys or [(op[5], op[8]) for op in writes] != keys:
        env.error(f"window reads and writes {reads} {writes}, expected columns and keys {keys}")
    # The right probe's codes follow the left read's op, before its return
    left_read = reads[0][0]
    right_codes = [code for code in codes_between(env, begin, end)][len(okay_bytes(env)):]
    if not right_codes or right_codes[0][0] <= left_read or \
            right_codes[0][0] >= left_read + READ_LATENCY:
        env.error("right probe codes not between the left read op and its return")
    codes = [code for code in env.codes if begin <= code[0] <= end]
    ok = [byte for byte in range(BYTES) if (env.window_byte_ok >> byte) & 1]
    expect = [env.window_probe_left[byte] for byte in ok] + \
        [env.window_probe_right[byte] for byte in ok] + [env.decided()[byte] for byte in ok]
    if [code[4] for code in codes] != expect or any(code[2] != CODE_WR_DQ for code in codes):
        env.error(f"window codes {codes}")
    if not env.window_results or env.window_results[0][1:] != \
            (env.window_left_pass, env.window_right_pass):
        env.error(f"window results {env.window_results}")
    if int(dut.run_windows_run.value) != len(env.grants):
        env.error(f"windows run {int(dut.run_windows_run.value)}")

    # Refused windows are skipped, counted and raise WIN_SKIP at the limit
    env.refuse = True
    for _ in range(1200):
        await FallingEdge(dut.clk)
        if int(dut.run_windows_skipped.value) >= 2:
            break
    for _ in range(4):
        await FallingEdge(dut.clk)
    if int(dut.run_windows_skipped.value) != 2 or int(dut.run_skips_in_row.value) != 2:
        env.error(f"skipped {int(dut.run_windows_skipped.value)}, "
                  f"in a row {int(dut.run_skips_in_row.value)}")
    if sum(events >> IRQ_WIN_SKIP & 1 for _, events in env.events) != 1:
        env.error("no single WIN_SKIP event at the skip limit")
    env.finish()


@cocotb.test()
async def test_refresh_split(dut):
    """Short tREFI: MPR and write-leveling sweeps are split for refreshes, never REF inside."""
    env = await new_env(dut, 66, present=0x3, t_refi=2000, bursts=4, pull_in=3, grant_debt=8)
    steps = (1 << STEP_WL) | (1 << STEP_GATE) | (1 << STEP_RD_EYE)
    await env.start_run(0x1, steps)
    assert await env.wait_idle(200000), "run did not end"
    if int(dut.run_state.value) != STATE_DONE:
        env.error(f"state {int(dut.run_state.value)}, expected DONE")
    check_sweeps(env, 0, steps)
    entries = [op for op in env.ops if op[1] == OP_MRS and (op[3] & 1) << 2 | op[4] == 3 and
               op[5] >> 2 & 1]
    refreshes = sum(1 for op in env.ops if op[1] == OP_REF)
    dut._log.info("%d MPR entries, %d refreshes, debt %d to %d", len(entries), refreshes,
                  env.min_debt, env.max_debt)
    if len(entries) < 3:
        env.error(f"{len(entries)} MPR entries, expected splits")
    if env.max_debt > 8 or env.min_debt < -8:
        env.error("debt out of range")
    env.finish()


@cocotb.test()
async def test_reset(dut):
    """Reset in the middle of a run: idle outputs after reset, then a new run ends DONE."""
    env = await new_env(dut, 77, bursts=4)
    steps = (1 << STEP_GATE) | (1 << STEP_RD_EYE)
    await env.start_run(0x1, steps)
    for _ in range(3000):
        await FallingEdge(dut.clk)
        if env.sweeps and env.sweeps[-1]["points"] >= 3:
            break
    # The DRAM and the responders are reset with the block
    env.resetting = True
    dut.rst_n.value = 0
    for _ in range(2):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    env.resetting = False
    env.granted = 0
    env.driven = {}
    env.reads = []
    env.samples = []
    env.code_buffer = []
    env.sweep = None
    env.point_done_due = []
    env.results_due = None
    env.wl_mode = [False] * RANKS
    env.mpr_mode = [False] * RANKS
    env.preamble = [False] * RANKS
    env.qoff = [False] * RANKS
    env.open_rows = [set() for _ in range(RANKS)]
    env.sweeps = []
    await FallingEdge(dut.clk)
    if int(dut.own_request.value) or int(dut.op_valid.value) or int(dut.code_valid.value) or \
            int(dut.run_busy.value) or int(dut.run_state.value) != STATE_IDLE:
        env.error("outputs not idle in the first cycle after reset")
    await env.start_run(0x1, steps)
    assert await env.wait_idle(100000), "run after reset did not end"
    if int(dut.run_state.value) != STATE_DONE:
        env.error(f"state {int(dut.run_state.value)} after the run that followed reset")
    check_sweeps(env, 0, steps)
    env.finish()


@cocotb.test()
async def test_restore(dut):
    """A second run with failing lanes gives them back the codes of the first run."""
    env = await new_env(dut, 88, bursts=4, read_vref=(20, 3, 4), write_vref=(10, 0, 3, 4),
                        phy_ready_rate=0.8, present=0x3)
    # A loaded rank outside the run stays trackable
    await env.pulse("run_load_ranks", 0x2)
    await env.start_run(0x1, ALL_STEPS)
    assert await env.wait_idle(TRAINING_TARGET), "first run did not end"
    if int(dut.run_state.value) != STATE_DONE:
        env.error(f"first run state {int(dut.run_state.value)}")
    if int(dut.run_trackable.value) != 0x3:
        env.error(f"trackable {int(dut.run_trackable.value):#x} after a DONE run of rank 0")
    before = dict(env.store)

    # New eyes, a dead read bit and a byte with no cycle candidate
    channel = env.channels[0]
    channel.eyes = {}
    channel.wl_fine = [code + 1 for code in channel.wl_fine]
    channel.dead_read_bits = {5}
    channel.cycle_fail_bytes = {3}
    env.sweeps = []
    await env.start_run(0x1, ALL_STEPS)
    assert await env.wait_idle(TRAINING_TARGET), "second run did not end"
    if int(dut.run_state.value) != STATE_FAILED:
        env.error(f"second run state {int(dut.run_state.value)}")
    restored = [(0, CODE_RD_DESKEW, 5), (0, CODE_WR_DQ, 3)] + \
        [(0, CODE_WR_DESKEW, bit) for bit in range(24, 32)]
    for key in restored:
        if env.store.get(key) != before.get(key):
            env.error(f"code {key}: {env.store.get(key)}, expected {before.get(key)} of the first run")
    if env.store.get((0, CODE_WL, 3)) != channel.wl_fine[3]:
        env.error("byte 3 did not keep the leveled code of its WL step")
    if all(before.get(key, 0) == 0 for key in restored):
        env.error("the first run left nothing but zeros to restore")
    check_codes(env, 0, ALL_STEPS)
    env.finish()


@cocotb.test()
async def test_close_ranks(dut):
    """The close at the end of a run is one PREA to every present rank, after
    the last REF, including ranks outside the run."""
    env = await new_env(dut, 99, present=0xF, bursts=4)
    for present, ranks in ((0xF, 0x1), (0x9, 0x8)):
        env.present = present
        env.apply_settings()
        env.sweeps = []
        ops_before = len(env.ops)
        await env.start_run(ranks, 1 << STEP_WL)
        assert await env.wait_idle(TRAINING_TARGET), f"run of ranks {ranks:#x} did not end"
        if int(dut.run_state.value) != STATE_DONE:
            env.error(f"ranks {ranks:#x}: state {int(dut.run_state.value)}, expected DONE")
        ops = env.ops[ops_before:]
        tail = len(ops)
        while tail > 0 and ops[tail - 1][1] == OP_PREA:
            tail -= 1
        closed = sorted(op[2] for op in ops[tail:])
        expected = [rank for rank in range(RANKS) if present >> rank & 1]
        if closed != expected:
            env.error(f"present {present:#x}: closing PREAs to ranks {closed}, expected {expected}")
        dut._log.info("present %#x: closing PREAs to ranks %s", present, closed)
    env.finish()


@cocotb.test()
async def test_shadow_reset(dut):
    """Reset clears the shadow's current codes and deskews, which a finished read eye had set."""
    env = await new_env(dut, 91, bursts=4)
    steps = (1 << STEP_GATE) | (1 << STEP_RD_EYE)
    # The second run's steps begin from the first run's codes
    for _ in range(2):
        await env.start_run(0x1, steps)
        assert await env.wait_idle(100000), "run did not end"
    shadow = dut.u_seq.u_results.u_shadow
    if int(shadow.deskew_now.value) == 0 and int(shadow.codes_now.value) == 0:
        env.error("the run left no non-zero shadow value, so the check below would prove nothing")

    # The DRAM and the responders are reset with the block
    env.resetting = True
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    env.resetting = False
    env.granted = 0
    await FallingEdge(dut.clk)
    for name in ("codes_now", "delay_now", "deskew_now"):
        value = int(getattr(shadow, name).value)
        if value != 0:
            env.error(f"shadow {name} {value:#x} in the first cycle after reset, not cleared")
    env.finish()


@cocotb.test()
async def test_restore_master(dut):
    """A failing byte returns to the code it had when the step began, set by an override
    or left by an aborted sweep, and WL_CYCLE starts from the leveled codes the PHY holds."""
    env = await new_env(dut, 101, bursts=4, phy_ready_rate=0.8)
    channel = env.channels[0]
    wl_gate = (1 << STEP_WL) | (1 << STEP_GATE)
    gate_key = (0, CODE_GATE, 3)

    # An override, then a GATE run aborted once its coarse sweep has moved the code
    await env.override(*gate_key, 1500)
    await env.start_run(0x1, 1 << STEP_GATE)
    for _ in range(100000):
        await FallingEdge(dut.clk)
        moved = [code for code in env.codes if code[1:4] == gate_key]
        if len(moved) >= 5:
            break
    await env.pulse("run_abort")
    assert await env.wait_idle(20000), "aborted run did not end"
    if int(dut.run_state.value) != STATE_ABORTED:
        env.error(f"state {int(dut.run_state.value)}, expected ABORTED")
    left = env.store[gate_key]
    if left == 1500:
        env.error("the aborted sweep did not move the gate code of byte 3")

    # Byte 3 out of the gate's reach: it fails GATE and keeps the aborted sweep's point
    channel.dead_gate_bytes = {3}
    for expected in (left, 1603):
        if expected == 1603:
            await env.override(*gate_key, 1603)
        env.fail_records = []
        await env.start_run(0x1, wl_gate)
        assert await env.wait_idle(TRAINING_TARGET), "WL and GATE run did not end"
        if int(dut.run_state.value) != STATE_FAILED:
            env.error(f"state {int(dut.run_state.value)}, expected FAILED")
        if env.fail_records != [(0, STEP_GATE, 0, 1 << 3)]:
            env.error(f"fail records {env.fail_records}")
        if env.store[gate_key] != expected:
            env.error(f"gate code of byte 3 {env.store[gate_key]}, expected {expected}, "
                      f"its value when GATE began")
        for byte in range(BYTES):
            if byte != 3 and env.store[(0, CODE_GATE, byte)] != channel.gate_fine[byte]:
                env.error(f"gate code of byte {byte} {env.store[(0, CODE_GATE, byte)]}")

    # An override of a leveled code, then WL_CYCLE alone: its candidates start there
    await env.override(0, CODE_WL, 2, channel.wl_fine[2] + 7)
    env.sweeps = []
    await env.start_run(0x1, 1 << STEP_WL_CYCLE)
    assert await env.wait_idle(TRAINING_TARGET), "WL_CYCLE run did not end"
    cycle = [sweep for sweep in env.sweeps if sweep["mode"] == SWEEP_FIRST]
    if len(cycle) != 1:
        env.error(f"{len(cycle)} cycle-select sweeps")
    else:
        base = cycle[0]["base"]
        leveled = [env.prior[(0, CODE_WL, byte)] for byte in range(BYTES)]
        if base != leveled:
            env.error(f"cycle select from {base}, the PHY held {leveled}")
    env.finish()


@cocotb.test()
async def test_read_vref_restore(dut):
    """A byte failing the read Vref scan keeps its read Vref and its read DQS code and is left
    out of the final eye; a byte failing the final eye gets its Vref back."""
    env = await new_env(dut, 102, bursts=4, read_vref=(20, 3, 4))
    channel = env.channels[0]
    channel.read_vref_fail_bytes = {4}
    channel.final_dead_read_bytes = {6}
    for byte in range(BYTES):
        await env.override(0, CODE_RD_VREF, byte, 32)
    steps = (1 << STEP_RD_EYE) | (1 << STEP_RD_VREF)
    await env.start_run(0x1, steps)
    assert await env.wait_idle(TRAINING_TARGET), "run did not end"
    if int(dut.run_state.value) != STATE_FAILED:
        env.error(f"state {int(dut.run_state.value)}, expected FAILED")
    expected = {(0, STEP_RD_VREF, 0, 1 << 4), (0, STEP_RD_VREF, 0xFF << 48, 1 << 6)}
    if set(env.fail_records) != expected:
        env.error(f"fail records {env.fail_records}, expected {expected}")
    eyes = [sweep for sweep in env.sweeps if sweep["mode"] == SWEEP_READ_EYE and
            sweep["step_log"] == env.eye_log]
    if len(eyes) != 2:
        env.error(f"{len(eyes)} read eyes at EYE_STEP_LOG, expected RD_EYE and the final one")
        env.finish()
    first, final = eyes
    if not (final["byte_skip"] >> 4) & 1:
        env.error(f"final read eye skips {final['byte_skip']:#x}, not byte 4")
    trained = first["results_given"][5]
    for byte in (4, 6):
        if env.store[(0, CODE_RD_VREF, byte)] != 32:
            env.error(f"read Vref of byte {byte} {env.store[(0, CODE_RD_VREF, byte)]}, "
                      f"expected 32, its value before RD_VREF")
        if env.store[(0, CODE_RD_DQS, byte)] != trained[byte]:
            env.error(f"read DQS code of byte {byte} {env.store[(0, CODE_RD_DQS, byte)]}, "
                      f"expected {trained[byte]} of RD_EYE")
    for byte in range(BYTES):
        if byte not in (4, 6) and env.store[(0, CODE_RD_VREF, byte)] != channel.read_vref[byte]:
            env.error(f"read Vref of byte {byte} {env.store[(0, CODE_RD_VREF, byte)]}")
    env.finish()


@cocotb.test()
async def test_write_vref_restore(dut):
    """A failed write Vref scan fails every byte, which keep every write code of the step's
    start, and the final write eye transfers no code, with and without WR_EYE in the run."""
    env = await new_env(dut, 103, bursts=4, write_vref=(10, 0, 3, 4))
    channel = env.channels[0]
    channel.write_vref_fail = True
    channel.final_eyes_differ = True
    write_kinds = (CODE_WR_DQ, CODE_WR_DESKEW)
    for steps in ((1 << STEP_WR_EYE) | (1 << STEP_WR_VREF), 1 << STEP_WR_VREF):
        env.sweeps = []
        env.fail_records = []
        codes_before = len(env.codes)
        begun = {}

        def at_scan(env):
            if "store" not in begun and env.sweep is not None and \
                    env.sweep["step"] == STEP_WR_VREF:
                begun["store"] = dict(env.store)

        env.on_cycle = at_scan
        await env.start_run(0x1, steps)
        assert await env.wait_idle(TRAINING_TARGET), f"run of steps {steps:#x} did not end"
        env.on_cycle = None
        if int(dut.run_state.value) != STATE_FAILED:
            env.error(f"steps {steps:#x}: state {int(dut.run_state.value)}, expected FAILED")
        if env.fail_records != [(0, STEP_WR_VREF, 0, (1 << BYTES) - 1)]:
            env.error(f"steps {steps:#x}: fail records {env.fail_records}")
        if env.mr6[0] != MISSION_MR[6]:
            env.error(f"steps {steps:#x}: MR6 {env.mr6[0]:#x} at the end")
        final = [sweep for sweep in env.sweeps if sweep["mode"] == SWEEP_WRITE_EYE and
                 sweep["step_log"] == env.eye_log and sweep["step"] == STEP_WR_VREF]
        if len(final) != 1:
            env.error(f"steps {steps:#x}: {len(final)} final write eyes")
        else:
            if final[0]["byte_skip"] != (1 << BYTES) - 1:
                env.error(f"steps {steps:#x}: final write eye skips {final[0]['byte_skip']:#x}")
            late = [code for code in env.codes[codes_before:]
                    if code[0] >= final[0]["cycle"] and code[2] in write_kinds]
            if late:
                env.error(f"steps {steps:#x}: {len(late)} write codes from the final eye on, "
                          f"first {late[0]}")
        start = begun.get("store", {})
        for key, value in env.store.items():
            if key[0] == 0 and key[1] in write_kinds and start.get(key) != value:
                env.error(f"steps {steps:#x}: code {key} {value}, expected {start.get(key)} "
                          f"of the step's start")
                break
    env.finish()


# ============================================================================
# Lanes failing a step after an override
# ============================================================================
async def override_lanes(env, overrides, trained):
    for key, value in overrides.items():
        if trained.get(key) == value:
            env.error(f"override of {key} to {value} equals its trained value")
        await env.override(*key, value)


async def run_with_failures(env, steps, fail_records):
    env.sweeps = []
    env.fail_records = []
    await env.start_run(0x1, steps)
    assert await env.wait_idle(TRAINING_TARGET), f"run of steps {steps:#x} did not end"
    if int(env.dut.run_state.value) != STATE_FAILED:
        env.error(f"state {int(env.dut.run_state.value)}, expected FAILED")
    if env.fail_records != fail_records:
        env.error(f"fail records {env.fail_records}, expected {fail_records}")


def check_kept(env, overrides):
    for key, value in overrides.items():
        env.log.info("code %s: override %d, after the failing run %s", key, value,
                     env.store.get(key))
        if env.store.get(key) != value:
            env.error(f"code {key}: {env.store.get(key)}, expected the override {value} the "
                      f"PHY held when the step began")


def check_skipped(env, step, lanes, skip_bytes, skip_bits):
    """Every sweep after the failing step skips its lanes and transfers none of their codes."""
    later = [sweep for sweep in env.sweeps if not sweep["window"] and sweep["step"] > step]
    if not later:
        env.error(f"no sweep after step {step}, so nothing shows the lanes skipped")
    for sweep in later:
        if sweep["byte_skip"] & skip_bytes != skip_bytes or \
                sweep["bit_skip"] & skip_bits != skip_bits:
            env.error(f"step {sweep['step']} sweep at {sweep['cycle']} skips bytes "
                      f"{sweep['byte_skip']:#x} and bits {sweep['bit_skip']:#x}, expected "
                      f"bytes {skip_bytes:#x} and bits {skip_bits:#x} among them")
        moved = [code for code in codes_between(env, sweep["cycle"], sweep.get("end_cycle", 0))
                 if code[1] == 0 and code[2:4] in lanes]
        if moved:
            env.error(f"step {sweep['step']} sweep at {sweep['cycle']} transferred "
                      f"{len(moved)} codes of failed lanes, first {moved[0]}")
    check_point_codes(env)


def check_others(env, steps, failed, dropped=()):
    expect = expected_codes(env, 0, steps)
    for key, value in expect.items():
        if key[1:] in failed or key in dropped:
            continue
        if env.store.get(key) != value:
            env.error(f"code {key}: {env.store.get(key)}, expected {value}")


async def eye_override_restore(env, byte, bit, read):
    """A clean run of an eye step and its Vref scan, overrides of byte and bit off
    their trained values, then a run in which those lanes have no passing point
    in the eye. Returns the steps and the overridden lanes."""
    if read:
        eye, vref, center, deskew = STEP_RD_EYE, STEP_RD_VREF, CODE_RD_DQS, CODE_RD_DESKEW
    else:
        eye, vref, center, deskew = STEP_WR_EYE, STEP_WR_VREF, CODE_WR_DQ, CODE_WR_DESKEW
    channel = env.channels[0]
    steps = (1 << eye) | (1 << vref)
    await env.start_run(0x1, steps)
    assert await env.wait_idle(TRAINING_TARGET), "clean run did not end"
    if int(env.dut.run_state.value) != STATE_DONE:
        env.error(f"clean run state {int(env.dut.run_state.value)}")

    # Values no eye of the stub gives
    overrides = {(0, center, byte): 101, (0, deskew, bit): 50}
    for lane in range(byte * 8, byte * 8 + 8):
        overrides[(0, deskew, lane)] = 41 + lane % 8
    await override_lanes(env, overrides, dict(env.store))

    dead = set(range(byte * 8, byte * 8 + 8)) | {bit}
    if read:
        channel.dead_read_bits = dead
    else:
        channel.dead_write_bits = dead
    bits = 0xFF << (byte * 8) | 1 << bit
    await run_with_failures(env, steps, [(0, eye, bits, 1 << byte)])
    check_kept(env, overrides)
    lanes = {key[1:] for key in overrides}
    check_skipped(env, eye, lanes, 1 << byte, 1 << bit)
    return steps, lanes


@cocotb.test()
async def test_read_eye_override_restore(dut):
    """After a clean run, overrides move byte 2's read DQS code, the read deskews of its bits
    and that of bit 45 off their trained values. In the next run byte 2 and bit 45 have no
    passing point in RD_EYE. They must keep the override values and be skipped by the read
    Vref scan and the final read eye."""
    env = await new_env(dut, 104, bursts=4, read_vref=(20, 3, 4), phy_ready_rate=0.8)
    byte = 2
    steps, lanes = await eye_override_restore(env, byte, 45, read=True)
    env.log.info("byte %d read Vref after the run %s", byte, env.store.get((0, CODE_RD_VREF,
                                                                              byte)))
    check_others(env, steps, lanes, dropped=((0, CODE_RD_VREF, byte),))
    env.finish()


@cocotb.test()
async def test_write_eye_override_restore(dut):
    """After a clean run, overrides move byte 6's write DQ code, the write deskews of its bits
    and that of bit 12 off their trained values. In the next run byte 6 and bit 12 have no
    passing point in WR_EYE. They must keep the override values and be skipped by the write
    Vref scan and the final write eye."""
    env = await new_env(dut, 105, bursts=4, write_vref=(10, 0, 3, 4), phy_ready_rate=0.8)
    steps, lanes = await eye_override_restore(env, 6, 12, read=False)
    check_others(env, steps, lanes)
    env.finish()


@cocotb.test()
async def test_cycle_override_restore(dut):
    """After a clean run, overrides move byte 3's leveled code, write DQ code and write
    deskews off their trained values. In the next run, of WL_CYCLE and WR_EYE, no bit of
    byte 3 passes at any candidate. Its candidates start from the overridden leveled code,
    it must keep every override value, and WR_EYE must skip it."""
    env = await new_env(dut, 106, bursts=4, phy_ready_rate=0.8)
    channel = env.channels[0]
    await env.start_run(0x1, (1 << STEP_WL) | (1 << STEP_WL_CYCLE) | (1 << STEP_WR_EYE))
    assert await env.wait_idle(TRAINING_TARGET), "clean run did not end"
    if int(dut.run_state.value) != STATE_DONE:
        env.error(f"clean run state {int(dut.run_state.value)}")

    byte = 3
    overrides = {(0, CODE_WL, byte): channel.wl_fine[byte] + 5, (0, CODE_WR_DQ, byte): 101}
    for lane in range(byte * 8, byte * 8 + 8):
        overrides[(0, CODE_WR_DESKEW, lane)] = 41 + lane % 8
    await override_lanes(env, overrides, dict(env.store))

    # The candidates now start from cycle-selected codes, so each byte keeps its first one.
    # The failing byte's result is set one CK off, so a restore that takes it is seen.
    channel.cycle_fail_bytes = {byte}
    channel.cycle_select = [0] * BYTES
    channel.cycle_select[byte] = 1
    steps = (1 << STEP_WL_CYCLE) | (1 << STEP_WR_EYE)
    await run_with_failures(env, steps, [(0, STEP_WL_CYCLE, 0, 1 << byte)])
    cycle = [sweep for sweep in env.sweeps if sweep["mode"] == SWEEP_FIRST]
    if len(cycle) != 1 or cycle[0]["base"][byte] != overrides[(0, CODE_WL, byte)]:
        env.error(f"cycle select of byte {byte} from "
                  f"{[sweep['base'][byte] for sweep in cycle]}, the PHY held "
                  f"{overrides[(0, CODE_WL, byte)]}")
    check_kept(env, overrides)
    lanes = {key[1:] for key in overrides}
    check_skipped(env, STEP_WL_CYCLE, lanes, 1 << byte, 0)
    check_others(env, steps, lanes)
    env.finish()
