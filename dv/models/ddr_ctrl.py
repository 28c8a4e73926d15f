# ============================================================================
# ddr_ctrl.py : AXI4 DDR4 controller model for the controller port
# ============================================================================

import heapq
import random
from collections import deque

from cocotb.triggers import FallingEdge, RisingEdge

from ow_ref import AddressMap, burst_to_bus, bus_to_burst

BEAT_BYTES = 64
DATA_MASK  = (1 << 512) - 1
CHECK_MASK = (1 << 64) - 1
SOURCES    = 4
LOCAL_BITS = 7

RESP_OKAY   = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3


def burst_addresses(addr, length, size, burst):
    """Byte address of every beat of an AXI burst."""
    count = length + 1
    step = 1 << size
    if burst == 0:
        return [addr] * count
    aligned = addr & ~(step - 1)
    if burst == 2:
        span = step * count
        base = addr & ~(span - 1)
        return [base + ((addr - base + i * step) % span) for i in range(count)]
    return [addr if i == 0 else aligned + i * step for i in range(count)]


# ============================================================================
# Transaction records
# ============================================================================
class ReadTxn:
    __slots__ = ("axi_id", "addr", "length", "size", "burst", "raw", "accept",
                 "ready", "beats", "sent", "resp", "data", "clean", "stray",
                 "user")

    def __init__(self, axi_id, addr, length, size, burst, raw, accept):
        self.axi_id = axi_id
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.raw = raw
        self.accept = accept
        self.ready = 0
        self.beats = burst_addresses(addr, length, size, burst)
        self.sent = 0
        self.resp = RESP_OKAY
        self.data = None
        self.clean = None
        self.stray = False
        self.user = 0


class WriteTxn:
    __slots__ = ("axi_id", "addr", "length", "size", "burst", "raw", "accept",
                 "ready", "beats", "data", "resp", "applied", "stray", "user")

    def __init__(self, axi_id, addr, length, size, burst, raw, accept):
        self.axi_id = axi_id
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.raw = raw
        self.accept = accept
        self.ready = 0
        self.beats = burst_addresses(addr, length, size, burst)
        self.data = []
        self.resp = RESP_OKAY
        self.applied = False
        self.stray = False
        self.user = 0


class Beat:
    """One handshake seen on a channel, passed to the observers."""
    __slots__ = ("cycle", "axi_id", "addr", "length", "size", "burst", "lock",
                 "cache", "prot", "qos", "user", "data", "strb", "last", "resp",
                 "clean", "txn")

    def __init__(self, cycle, **fields):
        self.cycle = cycle
        for name in self.__slots__[1:]:
            setattr(self, name, fields.get(name))


# ============================================================================
# Memory
# ============================================================================
class BurstMemory:
    """Burst words in bus layout (rdata | ruser << 512), keyed by AXI beat address.

    A fault-free shadow copy is kept beside the faulty store, so the ordering
    scoreboard can tell what program order predicts from what the cells hold.
    """

    def __init__(self, address_map=None, faults=None):
        self.map = address_map or AddressMap()
        self.faults = faults
        self.store = {}
        self.shadow = {}
        self.writes = 0

    def key(self, addr):
        return addr & ~(BEAT_BYTES - 1)

    def read(self, addr):
        key = self.key(addr)
        clean = self.shadow.get(key, 0)
        if self.faults is None or not self.faults.active:
            return self.store.get(key, 0), clean
        phys = self.map.decode(key)
        stored_key = self.faults.storage_key(self, key, phys)
        word = self.store.get(stored_key, 0)
        return self.faults.on_read(phys, word), clean

    def write(self, addr, word, byte_mask=None):
        key = self.key(addr)
        self.writes += 1
        if byte_mask is not None:
            old_clean = self.shadow.get(key, 0)
            self.shadow[key] = (old_clean & ~byte_mask) | (word & byte_mask)
        else:
            self.shadow[key] = word
        if self.faults is None or not self.faults.active:
            if byte_mask is not None:
                old = self.store.get(key, 0)
                word = (old & ~byte_mask) | (word & byte_mask)
            self.store[key] = word
            return
        phys = self.map.decode(key)
        stored_key = self.faults.storage_key(self, key, phys)
        old = self.store.get(stored_key, 0)
        if byte_mask is not None:
            word = (old & ~byte_mask) | (word & byte_mask)
        self.store[stored_key] = self.faults.on_write(self, phys, old, word)

    def peek_burst(self, addr):
        """Stored word in burst layout (bit 72*b + d), without faults on read."""
        return bus_to_burst(self.store.get(self.key(addr), 0))

    def poke_burst(self, addr, burst_word):
        word = burst_to_bus(burst_word)
        self.store[self.key(addr)] = word
        self.shadow[self.key(addr)] = word


def strobe_mask(strb):
    """Bit mask of the data bytes enabled by a 64-bit WSTRB."""
    if strb == (1 << 64) - 1:
        return DATA_MASK
    mask = 0
    byte = 0
    while strb:
        if strb & 1:
            mask |= 0xFF << (8 * byte)
        strb >>= 1
        byte += 1
    return mask


# ============================================================================
# Controller
# ============================================================================
class DdrController:
    """AXI4 slave model of the DDR4 controller on the ddr_axi_* port.

    Construction and start
        ctrl = DdrController(dut, dut.clk, dut.rst_n, seed=1, memory=None)
        ctrl.start()                       # one coroutine runs every channel

    Timing knobs (attributes, change at any time)
        read_latency  = (lo, hi)           cycles from AR accept to first R valid
        write_latency = (lo, hi)           cycles from last W beat (and AW) to B valid
        ready_prob    = {"aw": p, "w": p, "ar": p}   chance that the ready is high
        valid_prob    = {"r": p, "b": p}   chance that a due R or B is offered
        interleave    = False              mix R beats of different IDs
        read_sample   = "random"           read data taken at "accept", "return" or either
        write_commit  = "random"           write lands at "complete", "bresp" or either
        read_queue_limit   = None          AR ready low while this many reads are open
        write_queue_limit  = None          AW ready low while this many writes are open
        hold(channel, cycles)              ready (aw, w, ar) or valid (r, b) low for a time
        hold_on[channel] = True            ready or valid low until cleared
        streaming(on=True)                 every ready high, R after exactly 80
                                           cycles, B 30 cycles after the last W
        randomize(level)                   preset backpressure and latency spread

    Errors and strays
        error_addr[(kind, beat_addr)] = resp   kind "r" or "w", resp 2 or 3
        read_error_prob, write_error_prob      chance of SLVERR on any burst
        inject_stray(kind, source, local_id, resp=0)   one extra R ("r") or B ("b")

    Memory and observers
        memory                             BurstMemory (store, shadow, map, faults)
        memory.poke_burst(addr, word)      preload a burst word (bit 72*b + d)
        memory.peek_burst(addr)            stored burst word, faults not applied
        on_aw, on_w, on_ar, on_r, on_b     lists of callables taking a Beat
        ar_hook                            callables run at each AR accept, after on_ar
        cycle                              clock count since start
        outstanding_reads(), outstanding_writes(), writes_owing_w(), ids_owing_w(),
        unpaired(), idle()
        protocol_errors                    AW, W or AR dropped or changed while waiting

    The Beat of an R handshake carries the data the block sees (data, user)
    and the fault-free shadow word (clean) sampled at the same moment. An R
    beat or B once offered stays valid until taken, whatever the holds say. Responses of
    one ID keep request order, R and B of different IDs leave in any order,
    and reads and writes are unordered with respect to each other.
    """

    CHANNELS = ("aw", "w", "ar", "r", "b")

    def __init__(self, dut, clock, reset_n, seed=1, memory=None, prefix="ddr_axi"):
        self.dut = dut
        self.clock = clock
        self.reset_n = reset_n
        self.rng = random.Random(seed)
        self.memory = memory or BurstMemory()
        self.sig = {}
        for name in ("awvalid", "awready", "awid", "awaddr", "awlen", "awsize",
                     "awburst", "awlock", "awcache", "awprot", "awqos", "awuser",
                     "wvalid", "wready", "wdata", "wstrb", "wlast", "wuser",
                     "bvalid", "bready", "bid", "bresp", "arvalid", "arready",
                     "arid", "araddr", "arlen", "arsize", "arburst", "arlock",
                     "arcache", "arprot", "arqos", "aruser", "rvalid", "rready",
                     "rid", "rdata", "rresp", "rlast", "ruser"):
            self.sig[name] = getattr(dut, f"{prefix}_{name}")

        # timing knobs
        self.read_latency = (10, 40)
        self.write_latency = (5, 30)
        self.ready_prob = {"aw": 1.0, "w": 1.0, "ar": 1.0}
        self.valid_prob = {"r": 1.0, "b": 1.0}
        self.interleave = False
        self.read_sample = "random"
        self.write_commit = "random"
        self.hold_until = {name: 0 for name in self.CHANNELS}
        self.hold_on = {name: False for name in self.CHANNELS}
        self.fixed_read = None
        self.fixed_write = None
        self.read_queue_limit = None
        self.write_queue_limit = None

        # errors
        self.error_addr = {}
        self.read_error_prob = 0.0
        self.write_error_prob = 0.0

        # observers
        self.on_aw, self.on_w, self.on_ar, self.on_r, self.on_b = [], [], [], [], []
        self.ar_hook = []
        self.protocol_errors = []

        self._reset_state()
        self._task = None

    # ------------------------------------------------------------------------
    # Configuration
    # ------------------------------------------------------------------------
    def hold(self, channel, cycles):
        self.hold_until[channel] = max(self.hold_until[channel], self.cycle + cycles)

    def streaming(self, on=True):
        if on:
            self.ready_prob = {"aw": 1.0, "w": 1.0, "ar": 1.0}
            self.valid_prob = {"r": 1.0, "b": 1.0}
            self.fixed_read = 80
            self.fixed_write = 30
            self.interleave = False
        else:
            self.fixed_read = None
            self.fixed_write = None

    def randomize(self, level=0.3):
        """Backpressure on every channel with the given stall chance."""
        self.ready_prob = {name: 1.0 - level for name in ("aw", "w", "ar")}
        self.valid_prob = {name: 1.0 - level for name in ("r", "b")}
        self.read_latency = (4, 60)
        self.write_latency = (2, 50)
        self.fixed_read = None
        self.fixed_write = None

    def inject_stray(self, kind, source, local_id, resp=RESP_OKAY):
        axi_id = (source << LOCAL_BITS) | local_id
        if kind == "r":
            txn = ReadTxn(axi_id, 0, 0, 6, 1, False, self.cycle)
            txn.data = [0]
            txn.clean = [0]
            txn.resp = resp
            txn.stray = True
            self._stray_r.append(txn)
        else:
            txn = WriteTxn(axi_id, 0, 0, 6, 1, False, self.cycle)
            txn.resp = resp
            txn.stray = True
            self._stray_b.append(txn)

    def outstanding_reads(self):
        return sum(len(queue) for queue in self._read_by_id.values())

    def outstanding_writes(self):
        return sum(len(queue) for queue in self._write_by_id.values())

    def writes_owing_w(self):
        """Accepted AWs still waiting for W beats."""
        return len(self._aw_wait)

    def ids_owing_w(self):
        """IDs of the accepted AWs still waiting for W beats, oldest first."""
        return [txn.axi_id for txn in self._aw_wait]

    def unpaired(self):
        """True while an AW waits for W beats or a W beat waits for its AW."""
        return bool(self._aw_wait or self._w_early)

    def idle(self):
        return self.outstanding_reads() == 0 and self.outstanding_writes() == 0 \
            and not self._w_early

    def start(self):
        import cocotb
        self._task = cocotb.start_soon(self._run())
        return self._task

    # ------------------------------------------------------------------------
    # State
    # ------------------------------------------------------------------------
    def _reset_state(self):
        self.cycle = 0 if not hasattr(self, "cycle") else self.cycle
        self._read_by_id = {}
        self._write_by_id = {}
        self._read_due = []
        self._write_due = []
        self._read_ready = []
        self._write_ready = []
        self._aw_wait = deque()
        self._w_early = deque()
        self._current_r = None
        self._stray_r = deque()
        self._stray_b = deque()
        self._drive = {"awready": 0, "wready": 0, "arready": 0, "rvalid": 0, "bvalid": 0}
        self._r_txn = None
        self._b_txn = None
        self._seq = 0
        self._stalled = {}

    def _ready_now(self, channel):
        if self.hold_on[channel] or self.cycle < self.hold_until[channel]:
            return 0

        # A bounded command queue, as a real controller has
        if channel == "ar" and self.read_queue_limit is not None \
                and self.outstanding_reads() >= self.read_queue_limit:
            return 0
        if channel == "aw" and self.write_queue_limit is not None \
                and self.outstanding_writes() >= self.write_queue_limit:
            return 0
        prob = self.ready_prob[channel]
        return 1 if prob >= 1.0 or self.rng.random() < prob else 0

    def _valid_allowed(self, channel):
        if self.hold_on[channel] or self.cycle < self.hold_until[channel]:
            return False
        prob = self.valid_prob[channel]
        return prob >= 1.0 or self.rng.random() < prob

    def _latency(self, fixed, span):
        if fixed is not None:
            return fixed
        return self.rng.randint(span[0], span[1])

    # ------------------------------------------------------------------------
    # Main loop
    # ------------------------------------------------------------------------
    async def _run(self):
        sig = self.sig
        self._drive_idle()
        while True:
            await FallingEdge(self.clock)
            in_reset = not _bit(self.reset_n)
            if in_reset:
                self._sample_reset()
            else:
                self._sample()
            await RisingEdge(self.clock)
            self.cycle += 1
            if in_reset:
                self._reset_state()
                self._drive_idle()
                continue
            self._advance()
            self._drive_outputs(sig)

    def _drive_idle(self):
        for name in ("awready", "wready", "arready", "rvalid", "bvalid", "rlast"):
            self.sig[name].value = 0
        self._drive = {"awready": 0, "wready": 0, "arready": 0, "rvalid": 0, "bvalid": 0}

    def _sample_reset(self):
        self._fired = None

    def _sample(self):
        sig = self.sig
        drive = self._drive
        fired = {}
        if drive["awready"] and _bit(sig["awvalid"]):
            fired["aw"] = Beat(self.cycle, axi_id=int(sig["awid"].value),
                               addr=int(sig["awaddr"].value), length=int(sig["awlen"].value),
                               size=int(sig["awsize"].value), burst=int(sig["awburst"].value),
                               lock=int(sig["awlock"].value), cache=int(sig["awcache"].value),
                               prot=int(sig["awprot"].value), qos=int(sig["awqos"].value),
                               user=int(sig["awuser"].value))
        if drive["wready"] and _bit(sig["wvalid"]):
            fired["w"] = Beat(self.cycle, data=int(sig["wdata"].value),
                              strb=int(sig["wstrb"].value), last=int(sig["wlast"].value),
                              user=int(sig["wuser"].value))
        if drive["arready"] and _bit(sig["arvalid"]):
            fired["ar"] = Beat(self.cycle, axi_id=int(sig["arid"].value),
                               addr=int(sig["araddr"].value), length=int(sig["arlen"].value),
                               size=int(sig["arsize"].value), burst=int(sig["arburst"].value),
                               lock=int(sig["arlock"].value), cache=int(sig["arcache"].value),
                               prot=int(sig["arprot"].value), qos=int(sig["arqos"].value),
                               user=int(sig["aruser"].value))
        self._check_persistency(fired)
        if drive["rvalid"] and _bit(sig["rready"]):
            fired["r"] = True
        if drive["bvalid"] and _bit(sig["bready"]):
            fired["b"] = True
        self._fired = fired

    STALL_FIELDS = {
        "aw": ("awid", "awaddr", "awlen", "awsize", "awburst", "awuser"),
        "w":  ("wdata", "wstrb", "wlast", "wuser"),
        "ar": ("arid", "araddr", "arlen", "arsize", "arburst", "aruser"),
    }

    def _check_persistency(self, fired):
        """A request left waiting must stay valid with the same payload."""
        sig = self.sig
        for channel, fields in self.STALL_FIELDS.items():
            valid = _bit(sig[channel + "valid"])
            before = self._stalled.pop(channel, None)
            payload = None
            if before is not None or (valid and channel not in fired):
                payload = tuple(_value(sig[name]) for name in fields)
            if before is not None and len(self.protocol_errors) < 20:
                if not valid:
                    self.protocol_errors.append(
                        f"cycle {self.cycle}: {channel.upper()} valid dropped while not ready")
                elif payload != before:
                    self.protocol_errors.append(
                        f"cycle {self.cycle}: {channel.upper()} payload changed while not ready")
            if valid and channel not in fired:
                self._stalled[channel] = payload

    def _advance(self):
        fired = self._fired or {}
        now = self.cycle

        # accepted requests
        if "aw" in fired:
            beat = fired["aw"]
            txn = WriteTxn(beat.axi_id, beat.addr, beat.length, beat.size, beat.burst,
                           bool(beat.user), now)
            self._aw_wait.append(txn)
            self._write_by_id.setdefault(txn.axi_id, deque()).append(txn)
            beat.txn = txn
            for observer in self.on_aw:
                observer(beat)
        if "w" in fired:
            beat = fired["w"]
            self._w_early.append(beat)
            for observer in self.on_w:
                observer(beat)
        self._pair_writes(now)
        if "ar" in fired:
            beat = fired["ar"]
            txn = ReadTxn(beat.axi_id, beat.addr, beat.length, beat.size, beat.burst,
                          bool(beat.user), now)
            txn.ready = now + self._latency(self.fixed_read, self.read_latency)
            txn.resp = self._error_for("r", beat.addr)
            self._read_by_id.setdefault(txn.axi_id, deque()).append(txn)
            self._seq += 1
            heapq.heappush(self._read_due, (txn.ready, self._seq, txn))
            beat.txn = txn
            sample_early = self.read_sample == "accept" or (
                self.read_sample == "random" and self.rng.random() < 0.5)
            if sample_early:
                self._take_read_data(txn)
            for observer in self.on_ar:
                observer(beat)
            for hook in self.ar_hook:
                hook(beat)

        # completed responses
        if "r" in fired:
            self._finish_r_beat()
        if "b" in fired:
            self._finish_b()

        # due lists
        while self._read_due and self._read_due[0][0] <= now:
            self._read_ready.append(heapq.heappop(self._read_due)[2])
        while self._write_due and self._write_due[0][0] <= now:
            txn = heapq.heappop(self._write_due)[2]
            if not txn.applied and self.write_commit != "bresp" and self.rng.random() < 0.5:
                self._apply_write(txn)
            self._write_ready.append(txn)

    def _error_for(self, kind, addr):
        resp = self.error_addr.get((kind, addr & ~(BEAT_BYTES - 1)))
        if resp is not None:
            return resp
        prob = self.read_error_prob if kind == "r" else self.write_error_prob
        if prob and self.rng.random() < prob:
            return RESP_SLVERR
        return RESP_OKAY

    def _pair_writes(self, now):
        while self._aw_wait and self._w_early:
            txn = self._aw_wait[0]
            beat = self._w_early.popleft()
            txn.data.append(beat)
            if len(txn.data) == txn.length + 1:
                self._aw_wait.popleft()
                txn.resp = self._error_for("w", txn.addr)
                txn.ready = now + self._latency(self.fixed_write, self.write_latency)
                if self.write_commit == "complete":
                    self._apply_write(txn)
                self._seq += 1
                heapq.heappush(self._write_due, (txn.ready, self._seq, txn))

    def _apply_write(self, txn):
        if txn.applied:
            return
        txn.applied = True
        memory = self.memory
        if txn.resp != RESP_OKAY:
            # the shadow follows program order, so it takes the data even
            # though the cells do not
            for addr, beat in zip(txn.beats, txn.data):
                if txn.raw:
                    word = beat.data | ((beat.user & CHECK_MASK) << 512)
                    memory.shadow[memory.key(addr)] = word
            return
        for addr, beat in zip(txn.beats, txn.data):
            if txn.raw:
                word = beat.data | ((beat.user & CHECK_MASK) << 512)
                mask = None
                if beat.strb != (1 << 64) - 1:
                    mask = strobe_mask(beat.strb) | (CHECK_MASK << 512)
            else:
                word = beat.data
                mask = strobe_mask(beat.strb) | (CHECK_MASK << 512)
            memory.write(addr, word, mask)

    def _take_read_data(self, txn):
        if txn.data is not None:
            return
        words = []
        cleans = []
        for addr in txn.beats:
            if txn.resp == RESP_OKAY:
                word, clean = self.memory.read(addr)
            else:
                word, clean = 0, 0
            words.append(word)
            cleans.append(clean)
        txn.data = words
        txn.clean = cleans

    # ------------------------------------------------------------------------
    # R channel
    # ------------------------------------------------------------------------
    def _eligible_reads(self):
        heads = []
        for txn in self._read_ready:
            queue = self._read_by_id.get(txn.axi_id)
            if queue and queue[0] is txn:
                heads.append(txn)
        return heads

    def _pick_r(self):
        if self._stray_r:
            return self._stray_r[0]
        if self._current_r is not None and not self.interleave:
            return self._current_r
        heads = self._eligible_reads()
        if self._current_r is not None and self._current_r not in heads:
            heads.append(self._current_r)
        if not heads:
            return None
        if self.fixed_read is not None:
            return min(heads, key=lambda txn: txn.ready)
        return self.rng.choice(heads)

    def _finish_r_beat(self):
        txn = self._r_txn
        self._r_txn = None
        index = txn.sent
        txn.sent += 1
        word = txn.data[index]
        last = txn.sent == len(txn.beats)
        beat = Beat(self.cycle - 1, axi_id=txn.axi_id, addr=txn.beats[index] if txn.beats else 0,
                    data=word & DATA_MASK, user=(word >> 512) if txn.raw else 0,
                    resp=txn.resp, last=int(last), clean=txn.clean[index], txn=txn)
        if txn.stray:
            self._stray_r.popleft()
        elif last:
            self._read_by_id[txn.axi_id].popleft()
            self._read_ready.remove(txn)
            self._current_r = None
        else:
            self._current_r = txn
        for observer in self.on_r:
            observer(beat)

    # ------------------------------------------------------------------------
    # B channel
    # ------------------------------------------------------------------------
    def _pick_b(self):
        if self._stray_b:
            return self._stray_b[0]
        heads = []
        for txn in self._write_ready:
            queue = self._write_by_id.get(txn.axi_id)
            if queue and queue[0] is txn:
                heads.append(txn)
        if not heads:
            return None
        if self.fixed_write is not None:
            return min(heads, key=lambda txn: txn.ready)
        return self.rng.choice(heads)

    def _finish_b(self):
        txn = self._b_txn
        self._b_txn = None
        if txn.stray:
            self._stray_b.popleft()
        else:
            self._apply_write(txn)
            self._write_by_id[txn.axi_id].popleft()
            self._write_ready.remove(txn)
        beat = Beat(self.cycle - 1, axi_id=txn.axi_id, addr=txn.addr, resp=txn.resp, txn=txn)
        for observer in self.on_b:
            observer(beat)

    # ------------------------------------------------------------------------
    # Outputs
    # ------------------------------------------------------------------------
    def _drive_outputs(self, sig):
        drive = self._drive
        for channel in ("aw", "w", "ar"):
            value = self._ready_now(channel)
            if value != drive[channel + "ready"]:
                sig[channel + "ready"].value = value
                drive[channel + "ready"] = value

        # R: a beat once offered stays until taken
        if self._r_txn is None:
            txn = self._pick_r() if self._valid_allowed("r") else None
            if txn is not None:
                if txn.data is None:
                    self._take_read_data(txn)
                word = txn.data[txn.sent]
                sig["rid"].value = txn.axi_id
                sig["rdata"].value = word & DATA_MASK
                sig["ruser"].value = (word >> 512) & CHECK_MASK if txn.raw else 0
                sig["rresp"].value = txn.resp
                sig["rlast"].value = int(txn.sent + 1 == len(txn.beats))
                self._r_txn = txn
        rvalid = 1 if self._r_txn is not None else 0
        if rvalid != drive["rvalid"]:
            sig["rvalid"].value = rvalid
            drive["rvalid"] = rvalid

        if self._b_txn is None:
            txn = self._pick_b() if self._valid_allowed("b") else None
            if txn is not None:
                sig["bid"].value = txn.axi_id
                sig["bresp"].value = txn.resp
                self._b_txn = txn
        bvalid = 1 if self._b_txn is not None else 0
        if bvalid != drive["bvalid"]:
            sig["bvalid"].value = bvalid
            drive["bvalid"] = bvalid


def _value(signal):
    try:
        return int(signal.value)
    except ValueError:
        return None


def _bit(signal):
    try:
        return int(signal.value)
    except ValueError:
        return 0
