# ============================================================================
# test_trn_track.py : drift tracker unit tests
# ============================================================================

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

RANKS = 4
BYTES = 9
EPOCH_W = 2
EPOCHS = 1 << EPOCH_W
DELAY_MAX = 127
GATE_MAX = 2047

# Code kinds and read kinds of the package
CODE_GATE = 1
CODE_RD_DQS = 2
CODE_WR_DQ = 3
READ_GATE = 0
READ_MPR = 1
READ_DATA = 2
READ_PROBE = 3

# Sources on the applied monitor, window probes and restores are sweep codes
SOURCE_SWEEP = 0
SOURCE_STEP = 1
SOURCE_OVERRIDE = 2
CHANNEL_SOURCE = {"step": SOURCE_STEP, "override": SOURCE_OVERRIDE}

# Lane kinds of the tracker
READ = 0
GATE = 1
KIND_OF_CODE = {CODE_RD_DQS: READ, CODE_GATE: GATE}
CODE_OF_KIND = {READ: CODE_RD_DQS, GATE: CODE_GATE}
FIELD_MAX = {READ: DELAY_MAX, GATE: GATE_MAX}

# The PHY applies a code accepted in cycle a to data enables it receives in
# cycle a+4 or later. A data enable registered by the DFI path in cycle t is
# received in t+1 and carries the epoch of cycle t.
APPLY_CYCLES = 4


def unpack(value, width, count):
    mask = (1 << width) - 1
    return [(value >> (width * index)) & mask for index in range(count)]


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


# ============================================================================
# Reference model
# ============================================================================
class TrackModel:
    """Votes, epochs, steps, drift limits and windows as the specification
    states them. Every read DQS or gate code accepted in cycle a advances its
    byte's epoch in cycle a+3. A burst presented on the read interface in
    cycle t is judged in cycle t+1 against the epochs of that cycle. A byte
    counts neither code from a threshold crossing of one of them until the
    step is applied, nor from any transfer of one of its codes until the
    epoch advances."""

    def __init__(self, settings):
        self.settings = settings
        self.applied_log = [[[] for _ in range(BYTES)] for _ in range(RANKS)]
        self.counter = [[[0, 0] for _ in range(BYTES)] for _ in range(RANKS)]
        self.current = [[[0, 0] for _ in range(BYTES)] for _ in range(RANKS)]
        self.trained = [[[0, 0] for _ in range(BYTES)] for _ in range(RANKS)]
        self.pending = [[[False, False] for _ in range(BYTES)] for _ in range(RANKS)]
        self.blocked_until = [[[-1, -1] for _ in range(BYTES)] for _ in range(RANKS)]
        self.held = [[[False, False] for _ in range(BYTES)] for _ in range(RANKS)]
        self.expected = collections.defaultdict(collections.deque)
        self.drift_cycles = set()
        self.votes_counted = 0
        self.votes_dropped = 0
        self.waiting_burst = None
        self.training_before = [0] * RANKS
        self.thresholds_before = (settings["read_threshold"], settings["gate_threshold"])
        self.trackable_before = [0] * RANKS

        # Write side
        self.center = [[0] * BYTES for _ in range(RANKS)]
        self.write_trained = [[0] * BYTES for _ in range(RANKS)]
        self.half = [[0] * BYTES for _ in range(RANKS)]
        self.half_valid = [False] * RANKS
        self.drift_write = [[False] * BYTES for _ in range(RANKS)]
        self.collapse = [[False] * BYTES for _ in range(RANKS)]
        self.collapse_events = 0
        self.write_drift_events = 0
        self.window_rank = 0
        self.latched = None
        self.latched_rank = None

    # Epochs ------------------------------------------------------------------
    def epoch_seen(self, rank, byte, cycle):
        return sum(1 for accepted in self.applied_log[rank][byte] if accepted <= cycle - 3) % EPOCHS

    def epoch_port(self, cycle):
        words = []
        for rank in range(RANKS):
            values = [sum(1 for accepted in self.applied_log[rank][byte] if accepted <= cycle - 3)
                      % EPOCHS for byte in range(BYTES)]
            words.append(pack(values, EPOCH_W))
        return pack(words, EPOCH_W * BYTES)

    # One cycle ----------------------------------------------------------------
    def cycle(self, cycle, inputs):
        """inputs: the unit's inputs in this cycle (dict)."""
        thresholds = (inputs["read_threshold"], inputs["gate_threshold"])
        if thresholds != self.thresholds_before:
            # A new threshold restarts every counter, and votes of that cycle are lost
            self.counter = [[[0, 0] for _ in range(BYTES)] for _ in range(RANKS)]
        else:
            self.judge(cycle, inputs)
        self.thresholds_before = thresholds
        self.waiting_burst = inputs.get("burst")
        for rank in range(RANKS):
            if not self.voting(rank, inputs):
                for byte in range(BYTES):
                    self.counter[rank][byte] = [0, 0]
                    self.withdraw(rank, byte, inputs)
        applied = inputs.get("applied")
        if applied:
            self.take_applied(cycle, applied, inputs)
        for rank in range(RANKS):
            if inputs["flag_clear"] >> rank & 1:
                for byte in range(BYTES):
                    self.held[rank][byte] = [False, False]
                    self.drift_write[rank][byte] = False
                    self.collapse[rank][byte] = False
            training = inputs["training"] >> rank & 1
            trackable = inputs["trackable"] >> rank & 1
            if (self.training_before[rank] and not training) or \
               (trackable and not self.trackable_before[rank]) or inputs["load"] >> rank & 1:
                for byte in range(BYTES):
                    self.trained[rank][byte] = list(self.current[rank][byte])
                    self.counter[rank][byte] = [0, 0]
                    self.write_trained[rank][byte] = self.center[rank][byte]
            self.training_before[rank] = training
            self.trackable_before[rank] = trackable

    def withdraw(self, rank, byte, inputs):
        """A rank that is not tracked has no steps. Its waiting requests are
        withdrawn, and only a step already presented to the code channel or
        taken by it still goes out."""
        for kind in (READ, GATE):
            lane = (rank, byte, kind)
            if self.pending[rank][byte][kind] and lane not in inputs.get("stepping", ()):
                self.pending[rank][byte][kind] = False
                if self.expected[lane]:
                    self.expected[lane].pop()

    def voting(self, rank, inputs):
        return (inputs["track_enable"] and inputs["trackable"] >> rank & 1 and
                not inputs["track_lock"] >> rank & 1 and not inputs["training"] >> rank & 1)

    def judge(self, cycle, inputs):
        burst = self.waiting_burst
        if burst is None:
            return
        if burst["trainer"] and burst["kind"] != READ_PROBE:
            return
        rank = burst["rank"]
        if not self.voting(rank, inputs):
            return
        thresholds = (inputs["read_threshold"], inputs["gate_threshold"])
        limits = (self.settings["read_limit"], self.settings["gate_limit"])
        for byte in range(BYTES):
            if burst["epoch"][byte] != self.epoch_seen(rank, byte, cycle):
                self.votes_dropped += 1
                continue
            # Both codes of the byte are judged against its state before this burst
            blocked = any(self.pending[rank][byte]) or cycle <= max(self.blocked_until[rank][byte])
            for kind, (up, down) in enumerate(((burst["phase_early"][byte], burst["phase_late"][byte]),
                                               (burst["gate_early"][byte], burst["gate_late"][byte]))):
                if blocked:
                    self.votes_dropped += 1
                    continue
                if self.held[rank][byte][kind] or up == down or not thresholds[kind]:
                    continue
                self.votes_counted += 1
                vote = 1 if up else -1
                value = self.counter[rank][byte][kind] + vote
                if abs(value) < thresholds[kind]:
                    self.counter[rank][byte][kind] = value
                    continue
                self.counter[rank][byte][kind] = 0
                target = self.current[rank][byte][kind] + vote
                inside = 0 <= target <= FIELD_MAX[kind]
                near = abs(target - self.trained[rank][byte][kind]) <= limits[kind]
                if inside and near:
                    self.pending[rank][byte][kind] = True
                    self.expected[(rank, byte, kind)].append(target)
                else:
                    self.drift_cycles.add(cycle)
                    self.held[rank][byte][kind] = True

    def take_applied(self, cycle, applied, inputs):
        rank, code_kind, byte, value, source = applied
        training = inputs["training"] >> rank & 1
        if code_kind == CODE_WR_DQ:
            self.write_applied(rank, byte, value, training, source)
            return
        if code_kind not in KIND_OF_CODE or byte >= BYTES:
            return
        kind = KIND_OF_CODE[code_kind]
        self.current[rank][byte][kind] = value
        self.applied_log[rank][byte].append(cycle)
        self.blocked_until[rank][byte][kind] = cycle + 2
        if source == "step":
            self.pending[rank][byte][kind] = False
            return
        # A step of the lane under way is dropped, whether or not it was
        # already handed to the code channel
        if self.pending[rank][byte][kind]:
            self.pending[rank][byte][kind] = False
            if self.expected[(rank, byte, kind)]:
                self.expected[(rank, byte, kind)].pop()
        self.counter[rank][byte][kind] = 0
        if not training:
            self.trained[rank][byte][kind] = value

    # Write side --------------------------------------------------------------
    # During training every write DQ code is the center. Outside training the
    # probe and restore codes of a window whose centers are latched change
    # nothing, and every other code, an override or a run's code that reached
    # the PHY after the run ended, sets the center and the trained value.
    def write_applied(self, rank, byte, value, training, source):
        if training:
            self.center[rank][byte] = value
        elif source == "override" or self.latched_rank != rank:
            self.center[rank][byte] = value
            self.write_trained[rank][byte] = value

    def latch(self, rank):
        """Centers and probes of a window, taken once no code waits."""
        left, right = self.probes(rank)
        self.latched = (list(self.center[rank]), left, right)
        self.latched_rank = rank

    def trained_half(self, rank, halves):
        self.half[rank] = list(halves)
        self.half_valid[rank] = True

    def probes(self, rank):
        left, right = [], []
        for byte in range(BYTES):
            half = self.half[rank][byte] if self.half_valid[rank] else \
                self.settings["write_min_width"] // 2
            offset = max(half - self.settings["track_guard"], 1)
            center = self.center[rank][byte]
            left.append(max(center - offset, 0))
            right.append(min(center + offset, DELAY_MAX))
        return left, right

    def byte_ok(self, rank, inputs):
        allowed = (inputs["track_enable"] and inputs["trackable"] >> rank & 1 and
                   not inputs["track_lock"] >> rank & 1 and not inputs["training"] >> rank & 1)
        return [bool(allowed) and not self.drift_write[rank][byte] and not self.collapse[rank][byte]
                for byte in range(BYTES)]

    def decide(self, rank, left_pass, right_pass):
        """Every byte that is not held is decided from its latched center. The
        eye reports both probes passing for a byte the window did not probe."""
        decided = []
        new_drift = new_collapse = False
        for byte in range(BYTES):
            center = self.latched[0][byte]
            if self.drift_write[rank][byte] or self.collapse[rank][byte]:
                decided.append(center)
                continue
            move = 0
            if not left_pass[byte] and right_pass[byte]:
                move = 1
            elif left_pass[byte] and not right_pass[byte]:
                move = -1
            elif not left_pass[byte] and not right_pass[byte]:
                self.collapse[rank][byte] = True
                new_collapse = True
            if move:
                target = center + move
                if 0 <= target <= DELAY_MAX and \
                   abs(target - self.write_trained[rank][byte]) <= self.settings["write_limit"]:
                    center = target
                else:
                    self.drift_write[rank][byte] = True
                    new_drift = True
            self.center[rank][byte] = center
            decided.append(center)
        self.collapse_events += new_collapse
        self.write_drift_events += new_drift
        return decided


# ============================================================================
# Environment: DFI path, PHY and code channel around the unit
# ============================================================================
DEFAULTS = {
    "track_enable": 1,
    "track_lock": 0,
    "read_threshold": 16,
    "gate_threshold": 16,
    "read_limit": 32,
    "gate_limit": 128,
    "write_limit": 32,
    "track_guard": 4,
    "write_min_width": 16,
}


class TrackEnv:
    def __init__(self, dut, rng, **settings):
        self.dut = dut
        self.rng = rng
        self.settings = dict(DEFAULTS)
        self.settings.update(settings)
        self.model = TrackModel(self.settings)
        self.cycle = 0
        self.errors = []
        self.error_kinds = collections.Counter()
        self.inputs = {"trackable": 0, "training": 0, "load": 0,
                       "track_enable": self.settings["track_enable"],
                       "read_threshold": self.settings["read_threshold"],
                       "gate_threshold": self.settings["gate_threshold"],
                       "track_lock": self.settings["track_lock"], "flag_clear": 0}

        # PHY: code history per (rank, byte, code kind) as (accepted, value)
        self.phy_codes = collections.defaultdict(lambda: [(-100, 0)])
        self.center = {}           # true sample point per (rank, byte, lane kind)
        self.jitter = 0.0
        self.latency = 14
        self.returns = {}
        self.read_rate = 1.0
        self.read_ranks = [0]
        self.trainer_reads = 0.0
        self.trainer_kind = READ_DATA

        # Code channel: steps accepted from the unit, overrides from software
        self.ready_rate = 0.5
        self.apply_delay = (1, 5)
        self.code_queue = []       # (due, rank, code kind, byte, value, source)
        self.last_due = 0
        self.steps = collections.Counter()
        self.in_flight = collections.Counter()
        self.drift_pulses = 0
        self.collapse_pulses = 0
        self.flags_before = None
        self.overrides_dropped = 0
        self.overtake = False
        self.overtaken = 0
        self.steps_dropped = 0
        self.void_until = {}
        self.void_waiting = set()

    def error(self, text):
        kind = text.split()[0]
        self.error_kinds[kind] += 1
        if self.error_kinds[kind] <= 5:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    # Inputs --------------------------------------------------------------------
    def idle_inputs(self):
        dut = self.dut
        for name in ("read_valid", "read_trainer", "read_rank", "read_epoch", "read_kind",
                     "phase_early", "phase_late", "gate_early", "gate_late", "step_ready",
                     "applied_valid", "applied_rank", "applied_kind", "applied_index",
                     "applied_value", "applied_source", "applied_waiting", "window_trained",
                     "window_trained_rank", "window_trained_half", "window_opened", "window_rank", "window_result", "window_left_pass",
                     "window_right_pass", "window_skipped", "flag_clear", "trackable", "training",
                     "load"):
            getattr(dut, name).value = 0
        self.apply_settings()

    def apply_settings(self):
        dut = self.dut
        dut.track_enable.value = self.inputs["track_enable"]
        dut.track_lock.value = self.inputs["track_lock"]
        dut.read_threshold.value = self.settings["read_threshold"]
        dut.gate_threshold.value = self.settings["gate_threshold"]
        dut.read_drift_limit.value = self.settings["read_limit"]
        dut.gate_drift_limit.value = self.settings["gate_limit"]
        dut.write_drift_limit.value = self.settings["write_limit"]
        dut.track_guard.value = self.settings["track_guard"]
        dut.write_min_width.value = self.settings["write_min_width"]

    async def start(self):
        dut = self.dut
        dut.clk.value = 0
        dut.rst_n.value = 0
        self.idle_inputs()
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    # PHY -----------------------------------------------------------------------
    def phy_code(self, rank, byte, code_kind, received):
        value = 0
        for accepted, code in self.phy_codes[(rank, byte, code_kind)]:
            if accepted + APPLY_CYCLES <= received:
                value = code
        return value

    def flags_for(self, rank, received):
        flags = {"phase_early": [], "phase_late": [], "gate_early": [], "gate_late": []}
        for byte in range(BYTES):
            for kind, early, late in ((READ, "phase_early", "phase_late"),
                                      (GATE, "gate_early", "gate_late")):
                code = self.phy_code(rank, byte, CODE_OF_KIND[kind], received)
                target = self.center.get((rank, byte, kind), code)
                up = code < target
                down = code > target
                if self.jitter and self.rng.random() < self.jitter:
                    up, down = self.rng.random() < 0.5, self.rng.random() < 0.5
                flags[early].append(int(up))
                flags[late].append(int(down))
        return flags

    def issue_read(self, epoch_word):
        if self.rng.random() >= self.read_rate:
            return
        rank = self.rng.choice(self.read_ranks)
        trainer = self.rng.random() < self.trainer_reads
        epoch = unpack(unpack(epoch_word, EPOCH_W * BYTES, RANKS)[rank], EPOCH_W, BYTES)
        received = self.cycle + 1
        burst = {"rank": rank, "epoch": epoch, "trainer": int(trainer),
                 "kind": self.trainer_kind if trainer else READ_DATA}
        burst.update(self.flags_for(rank, received))
        self.returns[received + self.latency] = burst

    # Code channel ----------------------------------------------------------------
    def push_code(self, rank, code_kind, byte, value, source, delay=0):
        due = max(self.cycle + delay, self.last_due + 1)
        self.last_due = due
        self.code_queue.append((due, rank, code_kind, byte, value, source))
        if source == "step":
            self.in_flight[(rank, byte, code_kind)] += 1

    def lane_busy(self, rank, byte, code_kind):
        kind = KIND_OF_CODE[code_kind]
        return self.in_flight[(rank, byte, code_kind)] or self.model.pending[rank][byte][kind]

    # One cycle -------------------------------------------------------------------
    async def run_cycle(self, actions=None):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle
        inputs = dict(self.inputs)
        inputs["flag_clear"] = 0
        inputs["load"] = 0

        burst = self.returns.pop(cycle, None)
        dut.read_valid.value = int(burst is not None)
        if burst:
            dut.read_trainer.value = burst["trainer"]
            dut.read_rank.value = burst["rank"]
            dut.read_kind.value = burst["kind"]
            dut.read_epoch.value = pack(burst["epoch"], EPOCH_W)
            for name in ("phase_early", "phase_late", "gate_early", "gate_late"):
                getattr(dut, name).value = pack(burst[name], 1)
        inputs["burst"] = burst

        applied = None
        if self.code_queue and self.code_queue[0][0] <= cycle:
            _, rank, code_kind, byte, value, source = self.code_queue.pop(0)
            applied = (rank, code_kind, byte, value, source)
            # An override of a lane whose step is under way either overtakes
            # the step, which the code channel then drops, or is left out
            if source == "override" and code_kind in KIND_OF_CODE and \
               self.lane_busy(rank, byte, code_kind) and not self.inputs["training"] >> rank & 1:
                if self.overtake:
                    self.overtaken += 1
                    lane = (rank, byte, code_kind)
                    kept = [entry for entry in self.code_queue
                            if not (entry[5] == "step" and entry[1:4] == (rank, code_kind, byte))]
                    self.in_flight[lane] -= len(self.code_queue) - len(kept)
                    self.code_queue = kept
                    self.void_until[lane] = cycle + 1
                else:
                    applied = None
                    self.overrides_dropped += 1
        if applied:
            rank, code_kind, byte, value, source = applied
            self.phy_codes[(rank, byte, code_kind)].append((cycle, value))
            if source == "step":
                self.in_flight[(rank, byte, code_kind)] -= 1
        dut.applied_valid.value = int(applied is not None)
        dut.applied_waiting.value = int(applied is not None or bool(self.code_queue))
        if applied:
            dut.applied_rank.value = applied[0]
            dut.applied_kind.value = applied[1]
            dut.applied_index.value = applied[2]
            dut.applied_value.value = applied[3]
            dut.applied_source.value = CHANNEL_SOURCE.get(applied[4], SOURCE_SWEEP)
        inputs["applied"] = applied

        ready = int(self.rng.random() < self.ready_rate)
        dut.step_ready.value = ready
        if actions:
            actions(inputs)
        dut.flag_clear.value = inputs["flag_clear"]
        dut.load.value = inputs["load"]
        dut.trackable.value = inputs["trackable"]
        dut.training.value = inputs["training"]
        dut.track_enable.value = inputs["track_enable"]
        dut.track_lock.value = inputs["track_lock"]
        dut.read_threshold.value = inputs["read_threshold"]
        dut.gate_threshold.value = inputs["gate_threshold"]

        await FallingEdge(dut.clk)
        self.check_outputs(cycle, ready)
        inputs["stepping"] = self.stepping()
        self.issue_read(int(dut.epoch.value))
        self.model.cycle(cycle, inputs)
        model = self.model
        self.flags_before = (
            pack([model.held[r][b][READ] for r in range(RANKS) for b in range(BYTES)], 1),
            pack([model.held[r][b][GATE] for r in range(RANKS) for b in range(BYTES)], 1))

    def stepping(self):
        """Lanes with a step presented on the step output or in the code channel."""
        lanes = {(rank, byte, KIND_OF_CODE[code_kind])
                 for (rank, byte, code_kind), count in self.in_flight.items() if count}
        dut = self.dut
        if int(dut.step_valid.value) and int(dut.step_kind.value) in KIND_OF_CODE:
            lanes.add((int(dut.step_rank.value), int(dut.step_index.value),
                       KIND_OF_CODE[int(dut.step_kind.value)]))
        return lanes

    def check_outputs(self, cycle, ready):
        dut = self.dut
        model = self.model
        epoch = int(dut.epoch.value)
        expected = model.epoch_port(cycle)
        if epoch != expected:
            self.error(f"epochs {epoch:#x}, model {expected:#x}")

        # Flags follow the model's state of the cycle before
        flags = (int(dut.drift_read.value), int(dut.drift_gate.value))
        if self.flags_before is not None and flags != self.flags_before:
            self.error(f"drift flags {flags[0]:#x} {flags[1]:#x}, model "
                       f"{self.flags_before[0]:#x} {self.flags_before[1]:#x}")
        self.drift_pulses += int(dut.drift_event.value)
        self.collapse_pulses += int(dut.collapse_event.value)

        # The code channel drops a step of a lane presented in the cycle an
        # override of the lane is accepted or in the next one, and keeps it
        # dropped while it waits
        if int(dut.step_valid.value):
            code_lane = (int(dut.step_rank.value), int(dut.step_index.value),
                         int(dut.step_kind.value))
            void = cycle <= self.void_until.get(code_lane, -1) or code_lane in self.void_waiting
            if void and not ready:
                self.void_waiting.add(code_lane)
            elif void:
                self.void_waiting.discard(code_lane)
                self.steps_dropped += 1
                return
        if int(dut.step_valid.value) and ready:
            rank = int(dut.step_rank.value)
            code_kind = int(dut.step_kind.value)
            byte = int(dut.step_index.value)
            value = int(dut.step_value.value)
            if code_kind not in KIND_OF_CODE or byte >= BYTES:
                self.error(f"step of kind {code_kind} index {byte}")
                return
            lane = (rank, byte, KIND_OF_CODE[code_kind])
            queue = model.expected[lane]
            if not queue:
                self.error(f"unexpected step {lane} to {value}")
            elif queue[0] != value:
                self.error(f"step {lane} to {value}, model {queue[0]}")
                queue.popleft()
            else:
                queue.popleft()
            self.steps[lane] += 1
            self.push_code(rank, code_kind, byte, value, "step",
                           delay=self.rng.randint(*self.apply_delay))

    async def run(self, cycles, actions=None):
        for _ in range(cycles):
            await self.run_cycle(actions)

    # Set-up ------------------------------------------------------------------------
    async def load_codes(self, ranks, codes, through_training):
        """Codes of every tracked lane, as a training run or as overrides."""
        if through_training:
            self.inputs["training"] |= sum(1 << rank for rank in ranks)
        for (rank, byte, code_kind), value in codes.items():
            self.push_code(rank, code_kind, byte, value, "override")
        await self.run(len(codes) + 4)
        self.inputs["training"] &= ~sum(1 << rank for rank in ranks)
        self.inputs["trackable"] |= sum(1 << rank for rank in ranks)
        await self.run(4)

    async def drain(self, cycles=200):
        saved = self.read_rate
        self.read_rate = 0.0
        await self.run(self.latency + cycles)
        self.read_rate = saved

    def finish(self):
        for lane, queue in self.model.expected.items():
            if queue:
                self.error(f"steps {list(queue)} of lane {lane} never sent")
        # One pulse per cycle in which any lane is newly held
        expected = len(self.model.drift_cycles) + self.model.write_drift_events
        if self.drift_pulses != expected:
            self.error(f"{self.drift_pulses} drift pulses, model {expected}")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def random_codes(rng, ranks, low=40, high=80, gate_low=400, gate_high=1600):
    codes = {}
    for rank in ranks:
        for byte in range(BYTES):
            codes[(rank, byte, CODE_RD_DQS)] = rng.randint(low, high)
            codes[(rank, byte, CODE_GATE)] = rng.randint(gate_low, gate_high)
    return codes


def phy_value(env, rank, byte, kind):
    return env.phy_codes[(rank, byte, CODE_OF_KIND[kind])][-1][1]


# ============================================================================
# Epoch filter
# ============================================================================
@cocotb.test()
async def test_epoch_filter(dut):
    """Back-to-back bursts of four ranks, threshold 2, slow PHY: one step per crossing."""
    rng = random.Random(1801)
    env = TrackEnv(dut, rng, read_threshold=2, gate_threshold=2)
    await env.start()
    ranks = [0, 1, 2, 3]
    codes = random_codes(rng, ranks)
    await env.load_codes(ranks, codes, through_training=True)

    offsets = {}
    for rank in ranks:
        for byte in range(BYTES):
            for kind, code_kind in ((READ, CODE_RD_DQS), (GATE, CODE_GATE)):
                offset = rng.choice([-5, -3, -2, -1, 0, 1, 2, 4, 6])
                offsets[(rank, byte, kind)] = offset
                env.center[(rank, byte, kind)] = codes[(rank, byte, code_kind)] + offset
    env.read_ranks = ranks
    env.ready_rate = 0.4
    env.apply_delay = (1, 6)
    await env.run(4000)
    await env.drain()

    for lane, offset in offsets.items():
        rank, byte, kind = lane
        if env.steps[lane] != abs(offset):
            env.error(f"lane {lane}: {env.steps[lane]} steps for an offset of {offset}")
        if phy_value(env, rank, byte, kind) != env.center[lane]:
            env.error(f"lane {lane} ends at {phy_value(env, rank, byte, kind)}, "
                      f"center {env.center[lane]}")
    dut._log.info("%d steps, %d votes counted, %d dropped", sum(env.steps.values()),
                  env.model.votes_counted, env.model.votes_dropped)
    assert env.model.votes_dropped > 0, "no stale vote was dropped"
    env.finish()


# ============================================================================
# Drift limit and field ends
# ============================================================================
@cocotb.test()
async def test_drift_limit(dut):
    """Drift past the limit and past both field ends holds and flags the lane."""
    rng = random.Random(1802)
    env = TrackEnv(dut, rng, read_threshold=3, gate_threshold=3, read_limit=4, gate_limit=6)
    await env.start()
    codes = random_codes(rng, [1])
    codes[(1, 0, CODE_RD_DQS)] = 2            # low field end
    codes[(1, 1, CODE_RD_DQS)] = DELAY_MAX - 1  # high field end
    codes[(1, 2, CODE_GATE)] = GATE_MAX - 2
    codes[(1, 3, CODE_GATE)] = 1
    await env.load_codes([1], codes, through_training=False)

    env.center[(1, 0, READ)] = -3
    env.center[(1, 1, READ)] = DELAY_MAX + 5
    env.center[(1, 2, GATE)] = GATE_MAX + 9
    env.center[(1, 3, GATE)] = -9
    env.center[(1, 4, READ)] = codes[(1, 4, CODE_RD_DQS)] + 9     # past the read limit
    env.center[(1, 5, GATE)] = codes[(1, 5, CODE_GATE)] - 20      # past the gate limit
    env.center[(1, 6, READ)] = codes[(1, 6, CODE_RD_DQS)] - 4     # exactly at the limit
    env.read_ranks = [1]
    env.read_rate = 0.7
    await env.run(1500)

    flagged_read = int(dut.drift_read.value)
    flagged_gate = int(dut.drift_gate.value)
    for byte in (0, 1, 4):
        assert flagged_read >> (BYTES + byte) & 1, f"read byte {byte} not flagged"
    for byte in (2, 3, 5):
        assert flagged_gate >> (BYTES + byte) & 1, f"gate byte {byte} not flagged"
    assert not flagged_read >> (BYTES + 6) & 1, "byte 6 at the limit flagged"
    assert phy_value(env, 1, 0, READ) == 0 and phy_value(env, 1, 1, READ) == DELAY_MAX
    assert phy_value(env, 1, 2, GATE) == GATE_MAX and phy_value(env, 1, 3, GATE) == 0
    assert phy_value(env, 1, 4, READ) == codes[(1, 4, CODE_RD_DQS)] + 4
    assert env.drift_pulses > 0

    # Held lanes take no step until FLAG_CLEAR, then flag again at the limit
    held_steps = sum(env.steps.values())
    await env.run(600)
    assert sum(env.steps.values()) == held_steps or env.errors, "held lane stepped"

    def clear(inputs):
        if env.cycle == cleared_at:
            inputs["flag_clear"] = 0b0010

    cleared_at = env.cycle + 1
    await env.run(2, clear)
    assert int(dut.drift_read.value) >> BYTES & 0x1FF == 0 or env.errors, "FLAG_CLEAR ignored"
    await env.run(800)

    # LOAD takes the current codes as trained, so the limit counts from there
    def load(inputs):
        if env.cycle == loaded_at:
            inputs["load"] = 0b0010
            inputs["flag_clear"] = 0b0010

    loaded_at = env.cycle + 1
    await env.run(800, load)
    assert phy_value(env, 1, 4, READ) == codes[(1, 4, CODE_RD_DQS)] + 8 or env.errors, \
        "byte 4 did not move on from its new trained value"
    await env.drain()
    dut._log.info("%d steps, %d drift pulses", sum(env.steps.values()), env.drift_pulses)
    env.finish()


# ============================================================================
# Overrides
# ============================================================================
@cocotb.test()
async def test_override(dut):
    """Overrides during tracking set the trained value, clear votes and advance epochs."""
    rng = random.Random(1803)
    env = TrackEnv(dut, rng, read_threshold=4, gate_threshold=5, read_limit=6, gate_limit=10)
    await env.start()
    ranks = [0, 3]
    codes = random_codes(rng, ranks)
    await env.load_codes(ranks, codes, through_training=True)
    for (rank, byte, code_kind), value in codes.items():
        env.center[(rank, byte, KIND_OF_CODE[code_kind])] = value
    env.read_ranks = ranks
    env.jitter = 0.1
    env.overtake = True
    overrides = 0

    def drift_and_override(inputs):
        nonlocal overrides
        if env.cycle % 50 == 0:
            for lane in list(env.center):
                env.center[lane] += rng.choice((-1, 0, 1))
        if rng.random() < 0.03:
            rank = rng.choice(ranks)
            byte = rng.randrange(BYTES)
            code_kind = rng.choice((CODE_RD_DQS, CODE_GATE))
            under_way = [(r, b, CODE_OF_KIND[k]) for r in ranks for b in range(BYTES)
                         for k in (READ, GATE) if env.model.pending[r][b][k]]
            if under_way and rng.random() < 0.5:
                rank, byte, code_kind = rng.choice(under_way)
            if rng.random() < 0.5 or not env.lane_busy(rank, byte, code_kind):
                kind = KIND_OF_CODE[code_kind]
                value = env.center[(rank, byte, kind)] + rng.randint(-3, 3)
                value = min(max(value, 0), FIELD_MAX[kind])
                env.push_code(rank, code_kind, byte, value, "override")
                overrides += 1

    await env.run(4000, drift_and_override)
    await env.drain()
    dut._log.info("%d overrides, %d overtaking a step, %d steps, %d dropped, %d drift pulses",
                  overrides, env.overtaken, sum(env.steps.values()), env.steps_dropped,
                  env.drift_pulses)
    assert overrides > 50
    assert env.overtaken > 5 and env.steps_dropped > 0, "no override overtook a waiting step"
    env.finish()


# ============================================================================
# Lock, enable and vote sources
# ============================================================================
@cocotb.test()
async def test_lock(dut):
    """Only controller and probe reads of trackable, unlocked ranks vote while enabled."""
    rng = random.Random(1804)
    env = TrackEnv(dut, rng, read_threshold=2, gate_threshold=2, track_lock=0b0010)
    await env.start()
    ranks = [0, 1, 2, 3]
    codes = random_codes(rng, ranks)
    await env.load_codes([0, 1, 3], codes, through_training=True)
    env.inputs["trackable"] = 0b1011    # rank 2 never loaded
    env.inputs["training"] = 0b1000     # rank 3 being retrained
    for (rank, byte, code_kind), value in codes.items():
        env.center[(rank, byte, KIND_OF_CODE[code_kind])] = value + 3
    env.read_ranks = ranks
    env.trainer_reads = 0.4
    env.trainer_kind = READ_DATA
    await env.run(600)
    await env.drain()
    for lane, count in env.steps.items():
        if lane[0] != 0:
            env.error(f"step on rank {lane[0]}, which does not vote")

    # Sweep reads of the trainer never vote, probe reads do
    env.trainer_reads = 1.0
    before = sum(env.steps.values())
    for lane in list(env.center):
        env.center[lane] -= 6
    await env.run(300)
    assert sum(env.steps.values()) == before or env.errors, "sweep reads voted"
    env.trainer_kind = READ_PROBE
    await env.run(300)
    assert sum(env.steps.values()) > before, "probe reads did not vote"

    # TRACK_EN low stops every vote, and the lock of rank 1 is lifted
    env.inputs["track_enable"] = 0
    env.inputs["track_lock"] = 0
    await env.drain(40)
    before = sum(env.steps.values())
    await env.run(400)
    assert sum(env.steps.values()) == before or env.errors, "votes counted with TRACK_EN low"
    env.inputs["track_enable"] = 1
    await env.run(1200)
    await env.drain()
    assert any(lane[0] == 1 for lane in env.steps), "unlocked rank 1 never stepped"

    # Partial counts under noise while TRACK_EN and the lock of rank 0 toggle,
    # so counters of an untracked rank must restart from zero
    env.trainer_reads = 0.0
    env.read_ranks = [0, 1]
    env.jitter = 0.3
    env.inputs["read_threshold"] = 6
    env.inputs["gate_threshold"] = 7
    for lane in list(env.center):
        env.center[lane] = phy_value(env, lane[0], lane[1], lane[2])

    def toggle(inputs):
        if env.cycle % 23 == 0:
            inputs["track_enable"] = env.inputs["track_enable"] = 1 - inputs["track_enable"]
        if env.cycle % 17 == 0:
            inputs["track_lock"] = env.inputs["track_lock"] = inputs["track_lock"] ^ 0b0001

    await env.run(1500, toggle)
    env.inputs["track_enable"] = 1
    env.inputs["track_lock"] = 0

    # GATE_THRESHOLD 0 turns off gate steps only
    env.jitter = 0.0
    env.inputs["gate_threshold"] = 0
    await env.drain(40)
    for lane in list(env.center):
        env.center[lane] += 3
    gate_before = sum(count for lane, count in env.steps.items() if lane[2] == GATE)
    read_before = sum(count for lane, count in env.steps.items() if lane[2] == READ)
    await env.run(800)
    await env.drain()
    gate_after = sum(count for lane, count in env.steps.items() if lane[2] == GATE)
    read_after = sum(count for lane, count in env.steps.items() if lane[2] == READ)
    assert gate_after == gate_before, "gate stepped with GATE_THRESHOLD 0"
    assert read_after > read_before, "read steps stopped with GATE_THRESHOLD 0"
    env.finish()


@cocotb.test()
async def test_untracked_requests(dut):
    """Requests of a rank wait behind a slow code channel when the rank stops
    being tracked by CODE_LOCK, by training and by TRACK_EN. The rank sends
    at most the step already presented, and steps again once tracked."""
    rng = random.Random(1809)
    env = TrackEnv(dut, rng, read_threshold=1, gate_threshold=1)
    await env.start()
    ranks = [0, 1]
    codes = random_codes(rng, ranks)
    await env.load_codes(ranks, codes, through_training=True)
    env.read_ranks = ranks

    async def backlog_then(name, value, rank):
        for lane in list(env.center):
            env.center[lane] = phy_value(env, lane[0], lane[1], lane[2]) + 6
        env.ready_rate = 0.05
        await env.run(120)
        waiting = sum(env.model.pending[rank][byte][kind]
                      for byte in range(BYTES) for kind in (READ, GATE))
        saved = env.inputs[name]
        env.inputs[name] = value
        before = sum(count for lane, count in env.steps.items() if lane[0] == rank)
        env.ready_rate = 0.5
        await env.run(200)
        after = sum(count for lane, count in env.steps.items() if lane[0] == rank)
        dut._log.info("%s: %d lanes of rank %d waiting, %d steps after it", name, waiting, rank,
                      after - before)
        if waiting < 4:
            env.error(f"{name}: only {waiting} lanes of rank {rank} waiting, no backlog")
        if after - before > 1:
            env.error(f"{name}: {after - before} steps of untracked rank {rank}")
        env.inputs[name] = saved
        await env.run(400)
        again = sum(count for lane, count in env.steps.items() if lane[0] == rank)
        if again == after:
            env.error(f"{name}: rank {rank} never stepped once tracked again")

    for lane in codes:
        env.center[(lane[0], lane[1], KIND_OF_CODE[lane[2]])] = codes[lane]
    await backlog_then("track_lock", 0b0001, 0)
    await backlog_then("training", 0b0010, 1)
    await backlog_then("track_enable", 0, 0)
    await env.drain()
    env.finish()


# ============================================================================
# Write tracking windows
# ============================================================================
class WindowCheck:
    def __init__(self, env):
        self.env = env

    async def settle(self, actions=None):
        await self.env.run(3, actions)

    def byte_ok(self, rank):
        env = self.env
        expected = env.model.byte_ok(rank, env.inputs)
        seen = [bool(bit) for bit in unpack(int(env.dut.window_byte_ok.value), 1, BYTES)]
        if seen != expected:
            env.error(f"window of rank {rank}: byte ok {seen}, model {expected}")
        return expected

    async def open(self, rank, limit=64):
        """Opens the window and waits for the latch of its centers."""
        env = self.env
        env.dut.window_opened.value = 1
        for _ in range(limit):
            await env.run(1)
            if int(env.dut.window_latched.value):
                break
        else:
            env.error(f"window of rank {rank}: no latch in {limit} cycles")
        env.model.latch(rank)
        self.outputs(rank)

    async def close(self):
        self.env.dut.window_opened.value = 0
        await self.env.run(2)
        self.env.model.latched_rank = None

    async def select(self, rank):
        """Points the window at a rank and returns the bytes it tracks."""
        self.env.dut.window_rank.value = rank
        self.env.model.window_rank = rank
        await self.settle()
        return self.byte_ok(rank)

    async def decide(self, rank, left_pass, right_pass, label):
        """Window result of both probes, with the decided codes checked
        against the model. Returns the decided codes seen and the model's."""
        env = self.env
        dut = env.dut

        def result(inputs):
            if env.cycle == result_at:
                dut.window_result.value = 1
                dut.window_left_pass.value = pack(left_pass, 1)
                dut.window_right_pass.value = pack(right_pass, 1)
            else:
                dut.window_result.value = 0

        result_at = env.cycle + 1
        decided = env.model.decide(rank, left_pass, right_pass)
        await env.run(2, result)
        seen = unpack(int(dut.window_decided.value), 7, BYTES)
        if seen != decided:
            env.error(f"{label}: decided {seen}, model {decided}")
        return seen, decided

    async def restore(self, rank, codes):
        """Restore of the decided centers, then the window closes."""
        for byte in range(BYTES):
            self.env.push_code(rank, CODE_WR_DQ, byte, codes[byte], "restore")
        await self.env.run(BYTES + 2)
        await self.close()

    def outputs(self, rank):
        env = self.env
        dut = env.dut
        seen = (unpack(int(dut.window_center.value), 7, BYTES),
                unpack(int(dut.window_probe_left.value), 7, BYTES),
                unpack(int(dut.window_probe_right.value), 7, BYTES))
        expected = env.model.latched
        if seen != expected:
            env.error(f"window of rank {rank}: center {seen[0]} left {seen[1]} right {seen[2]}, "
                      f"model {expected[0]} {expected[1]} {expected[2]}")
        return seen


@cocotb.test()
async def test_window(dut):
    """Probe codes, decisions, collapse, drift limit and write DQ overrides."""
    rng = random.Random(1805)
    env = TrackEnv(dut, rng, write_limit=3, track_guard=5, write_min_width=30)
    await env.start()
    env.read_rate = 0.0
    check = WindowCheck(env)
    model = env.model

    # Trained centers, some near the field ends
    env.inputs["training"] = 0b0011
    centers = {(rank, byte): rng.randint(20, 100) for rank in (0, 1) for byte in range(BYTES)}
    centers[(0, 0)] = 1
    centers[(0, 1)] = DELAY_MAX - 2
    for (rank, byte), value in centers.items():
        env.push_code(rank, CODE_WR_DQ, byte, value, "override")
    await env.run(len(centers) + 4)
    halves = [rng.randint(3, 40) for _ in range(BYTES)]
    halves[2] = 2    # under the guard

    def trained(inputs):
        if env.cycle == pulse_at:
            dut.window_trained.value = 1
            dut.window_trained_rank.value = 0
            dut.window_trained_half.value = pack(halves, 8)
        else:
            dut.window_trained.value = 0

    pulse_at = env.cycle + 1
    model.trained_half(0, halves)
    env.inputs["training"] = 0
    env.inputs["trackable"] = 0b0011
    await env.run(3, trained)

    decisions = collapses = probe_valued = late = 0
    for round_index in range(60):
        rank = rng.choice((0, 1))
        byte_ok = await check.select(rank)

        # An override presented before the window opens and still waiting for
        # the PHY is counted in the latched centers
        if round_index % 4 == 2:
            byte = rng.randrange(BYTES)
            value = rng.randint(10, 110)
            env.push_code(rank, CODE_WR_DQ, byte, value, "override", delay=rng.randint(4, 14))
            late += 1
            await env.run(2)
        await check.open(rank)
        _, left, right = model.latched

        # Probe codes pass through the PHY without becoming overrides
        for byte in range(BYTES):
            env.push_code(rank, CODE_WR_DQ, byte, left[byte], "probe")
        await env.run(BYTES + 2)
        if round_index % 11 == 5:
            # A lock taken during the window acts after it
            env.inputs["track_lock"] = 1 << rank
        for byte in range(BYTES):
            env.push_code(rank, CODE_WR_DQ, byte, right[byte], "probe")
        await env.run(BYTES + 2)

        left_pass = [rng.random() < 0.6 or not byte_ok[byte] for byte in range(BYTES)]
        right_pass = [rng.random() < 0.6 or not byte_ok[byte] for byte in range(BYTES)]
        if round_index % 7 == 3:
            left_pass = [not byte_ok[byte] for byte in range(BYTES)]

        _, decided = await check.decide(rank, left_pass, right_pass,
                                        f"round {round_index} rank {rank}")
        env.inputs["track_lock"] = 0
        decisions += 1
        collapses += sum(1 for byte in range(BYTES) if byte_ok[byte] and not left_pass[byte]
                         and not right_pass[byte])

        # Restore of the decided centers, then now and then an override
        await check.restore(rank, decided)
        if round_index % 5 == 4:
            byte = rng.randrange(BYTES)
            value = rng.randint(10, 110)
            env.push_code(rank, CODE_WR_DQ, byte, value, "override")
            await env.run(4)
        if round_index % 3 == 1:
            # An override that equals a probe of the rank or its center
            left, right = model.probes(rank)
            byte = rng.randrange(BYTES)
            value = rng.choice((left[byte], right[byte], model.center[rank][byte]))
            env.push_code(rank, CODE_WR_DQ, byte, value, "override")
            probe_valued += 1
            await env.run(4)
        if round_index % 20 == 19:
            def clear(inputs):
                if env.cycle == clear_at:
                    inputs["flag_clear"] = 0b0011

            clear_at = env.cycle + 1
            await env.run(2, clear)
            for rank_cleared in (0, 1):
                model.drift_write[rank_cleared] = [False] * BYTES
                model.collapse[rank_cleared] = [False] * BYTES

    # Locked rank: no byte is tracked
    env.inputs["track_lock"] = 0b0001
    await check.select(0)

    collapse_flags = int(dut.collapse.value)
    dut._log.info("%d decisions, %d collapse pulses, collapse flags %#x, %d probe- or "
                  "center-valued overrides, %d overrides late at the window's opening", decisions,
                  env.collapse_pulses, collapse_flags, probe_valued, late)
    assert env.collapse_pulses == model.collapse_events, \
        f"{env.collapse_pulses} collapse pulses, model {model.collapse_events}"
    assert model.write_drift_events > 0, "no window move reached the drift limit"
    env.finish()


# ============================================================================
# Write DQ overrides told from probes by their source
# ============================================================================
async def load_write_codes(env, rank, value):
    """Every byte's write DQ code set by override, then the rank loaded."""
    for byte in range(BYTES):
        env.push_code(rank, CODE_WR_DQ, byte, value, "override")
    await env.run(BYTES + 4)
    env.inputs["trackable"] |= 1 << rank
    await env.run(4)


async def window_round(env, check, rank, left_pass, right_pass):
    """One window of a rank: latch, probes, decision, restore and close."""
    await check.select(rank)
    await check.open(rank)
    _, left, right = env.model.latched
    for probe in (left, right):
        for byte in range(BYTES):
            env.push_code(rank, CODE_WR_DQ, byte, probe[byte], "probe")
        await env.run(BYTES + 2)
    seen, decided = await check.decide(rank, left_pass, right_pass, f"rank {rank}")
    await check.restore(rank, decided)
    return seen


def window_codes(dut):
    """Center and probes that the window shows."""
    return (unpack(int(dut.window_center.value), 7, BYTES),
            unpack(int(dut.window_probe_left.value), 7, BYTES),
            unpack(int(dut.window_probe_right.value), 7, BYTES))


async def write_bench(dut, seed, **options):
    """Tracker with reads off, for write windows only."""
    env = TrackEnv(dut, random.Random(seed), track_guard=1, write_min_width=16, **options)
    await env.start()
    env.read_rate = 0.0
    return env, WindowCheck(env)


@cocotb.test()
async def test_late_dq_override(dut):
    """An override still waiting for the PHY when a window opens is in its
    centers, and it is the trained value: with WRITE_LIMIT 1, a move of one
    tap up from the last override (62) is decided and the next is flagged."""
    env, check = await write_bench(dut, 1806, write_limit=1)
    await load_write_codes(env, 0, 60)

    # Byte 4 from 60 to 62, presented before the window opens and taken by
    # the PHY 1 to 11 cycles after it
    passing = [True] * BYTES
    byte = 4
    for delay in range(1, 12):
        expected = 62 if delay % 2 else 60
        env.push_code(0, CODE_WR_DQ, byte, expected, "override", delay=delay + 5)
        await env.run(2)
        decided = await window_round(env, check, 0, passing, passing)
        center, left, right = window_codes(dut)
        if (center[byte], left[byte], right[byte], decided[byte]) != \
                (expected, expected - 7, expected + 7, expected):
            env.error(f"override {expected} {delay} cycles late: center {center[byte]}, probes "
                      f"{left[byte]} {right[byte]}, decided {decided[byte]}")
        if env.model.write_trained[0][byte] != expected:
            env.error(f"trained value {env.model.write_trained[0][byte]} in the model")

    # Trained value of the design, through its drift limit
    left_fails = [index != byte for index in range(BYTES)]
    moves = []
    for _ in range(2):
        decided = await window_round(env, check, 0, left_fails, passing)
        moves.append(decided[byte])
    flagged = int(dut.drift_write.value) >> byte & 1
    if moves != [63, 63] or not flagged:
        env.error(f"byte {byte} after the override of 62 with WRITE_LIMIT 1: decided {moves}, "
                  f"drift flag {flagged}, expected 63 twice and the flag")
    env.finish()


@cocotb.test()
async def test_dq_override_value(dut):
    """Overrides equal to a probe or to the center are taken as overrides."""
    env, check = await write_bench(dut, 1807, write_limit=2)
    await load_write_codes(env, 0, 60)
    passing = [True] * BYTES

    # Present value plus or minus the probe offset, between two windows
    await window_round(env, check, 0, passing, passing)
    env.push_code(0, CODE_WR_DQ, 2, 67, "override")
    env.push_code(0, CODE_WR_DQ, 5, 53, "override")
    await env.run(6)
    decided = await window_round(env, check, 0, passing, passing)
    if (decided[2], decided[5]) != (67, 53):
        env.error(f"overrides of 67 and 53 decided as {decided[2]} and {decided[5]}")
    _, left, right = window_codes(dut)
    if (left[2], right[2], left[5], right[5]) != (60, 74, 46, 60):
        env.error(f"probes {left[2]} {right[2]} and {left[5]} {right[5]} around the overrides")

    # Byte 7 moves to the limit, is overridden with its present value, and
    # then follows the eye two taps further without a drift flag
    left_fails = [byte != 7 for byte in range(BYTES)]
    for _ in range(2):
        await window_round(env, check, 0, left_fails, passing)
    env.push_code(0, CODE_WR_DQ, 7, 62, "override")
    await env.run(6)
    for step in range(2):
        decided = await window_round(env, check, 0, left_fails, passing)
        if decided[7] != 63 + step:
            env.error(f"byte 7 decided {decided[7]} after the override of 62, expected "
                      f"{63 + step}")
    flags = int(dut.drift_write.value)
    if flags & 0x1FF:
        env.error(f"drift flags {flags & 0x1FF:#x} of rank 0")
    env.finish()


# ============================================================================
# Write DQ codes of a run transferred after the run ended
# ============================================================================
@cocotb.test()
async def test_late_run_dq(dut):
    """Sweep codes of a run that reach the PHY after TRAINING clears set the
    center and the trained value, as the master copy shows them."""
    env, check = await write_bench(dut, 1808, write_limit=1)
    passing = [True] * BYTES

    async def end_run(trackable):
        await env.run(1)
        env.inputs["training"] = 0
        if trackable:
            env.inputs["trackable"] |= 0b0001

    # Aborted run: point 30 of every byte, then point 31 of bytes 7 and 8
    # taken by the PHY about 15 and 30 cycles after TRAINING clears. The
    # rank is loaded afterwards.
    env.inputs["training"] = 0b0001
    for byte in range(BYTES):
        env.push_code(0, CODE_WR_DQ, byte, 120, "sweep")
    await env.run(BYTES + 4)
    env.push_code(0, CODE_WR_DQ, 7, 124, "sweep", delay=15)
    env.push_code(0, CODE_WR_DQ, 8, 124, "sweep", delay=30)
    await end_run(trackable=False)
    await env.run(40)

    def load(inputs):
        if env.cycle == load_at:
            inputs["load"] = 0b0001

    load_at = env.cycle + 1
    env.inputs["trackable"] = 0b0001
    await env.run(4, load)
    decided = await window_round(env, check, 0, passing, passing)
    center, left, right = window_codes(dut)
    for byte in (7, 8):
        if (center[byte], left[byte], right[byte], decided[byte]) != (124, 117, 127, 124):
            env.error(f"byte {byte} after a late code of 124: center {center[byte]}, probes "
                      f"{left[byte]} {right[byte]}, decided {decided[byte]}")

    # Clean run whose last code of byte 3 reaches the PHY after the rank
    # turned trackable. A move of one tap from it is inside WRITE_LIMIT 1.
    env.inputs["training"] = 0b0001
    env.inputs["trackable"] = 0
    env.push_code(0, CODE_WR_DQ, 3, 100, "sweep", delay=15)
    await end_run(trackable=True)
    await env.run(30)
    left_fails = [byte != 3 for byte in range(BYTES)]
    decided = await window_round(env, check, 0, left_fails, passing)
    center = window_codes(dut)[0]
    if (center[3], decided[3]) != (100, 101):
        env.error(f"byte 3 after a late code of 100: center {center[3]}, decided {decided[3]}")

    # A window that opens while the last code of a run still waits
    env.inputs["training"] = 0b0001
    env.inputs["trackable"] = 0
    env.push_code(0, CODE_WR_DQ, 5, 90, "sweep", delay=12)
    await end_run(trackable=True)
    decided = await window_round(env, check, 0, passing, passing)
    center = window_codes(dut)[0]
    if (center[5], decided[5]) != (90, 90):
        env.error(f"byte 5 with a code of 90 waiting at the window: center {center[5]}, "
                  f"decided {decided[5]}")

    flags = int(dut.drift_write.value)
    if flags & 0x1FF:
        env.error(f"drift flags {flags & 0x1FF:#x} of rank 0")
    env.finish()
