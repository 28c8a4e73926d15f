# =============================================================================
# test_share_win.py : ow_share windows, firewall, drain, hold and BIST share
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from test_addr import decode as map_decode
from test_addr import pack_map, random_map

OKAY = 0
SLVERR = 2
DECERR = 3
INCR = 1
WRAP = 2

MODE_OFFLINE = 0
MODE_ONLINE = 1

SRC_BIST = 0
SRC_TM = 1
SRC_CPU = 2
PORTS = ("tm_axi", "cpu_axi")
PORT_SOURCE = (SRC_TM, SRC_CPU)

READ_IDS = 128
WRITE_IDS = 64
WINDOWS = 4
WINDOW_BITS = 37
WAIT_BOUND = 12
ERR_STRAY = 7
ERR_OUTSIDE = 8
FRAGMENT_BEATS = 1
DISPOSE_DEPTH = 4
BEAT_BYTES = 64
AXI_W = 40
LANES = 6
PHYS_ROW_LSB = 7
PHYS_RANK_LSB = 28

# Reset map of the interface specification, section 5.2
AXI_COL = 6
AXI_ROW = 17
AXI_RANK = 34


def value(signal):
    return int(signal.value)


def address(rank, row, col=0):
    return (rank << AXI_RANK) | (row << AXI_ROW) | (col << AXI_COL)


def decode(addr):
    return (addr >> AXI_RANK) & 3, (addr >> AXI_ROW) & 0x1FFFF


def beat_data(addr):
    return random.Random(addr * 257 + 1).getrandbits(512)


def fragments(addr, length, kind=INCR):
    """Fragment start addresses of a burst of 64-byte beats.

    Only INCR bursts are cut, a WRAP burst goes to the controller whole.
    """
    if kind != INCR or length < FRAGMENT_BEATS:
        return [addr]
    return [addr + k * FRAGMENT_BEATS * BEAT_BYTES
            for k in range((length + FRAGMENT_BEATS) // FRAGMENT_BEATS)]


class Window:
    def __init__(self, rank, first, last):
        self.rank = rank
        self.first = first
        self.last = last

    def covers(self, addr):
        rank, row = decode(addr)
        return rank == self.rank and self.first <= row <= self.last

    def key(self):
        return (self.rank, self.first, self.last)


def pack_windows(windows):
    flat = 0
    for index, window in enumerate(windows):
        if window is not None:
            word = (1 << 36) | (window.rank << 34) | (window.first << 17) | window.last
            flat |= word << (WINDOW_BITS * index)
    return flat


class TestFailure(Exception):
    pass


# -----------------------------------------------------------------------------
# Mission master
# -----------------------------------------------------------------------------
class Master:
    """Drives one mission port from a request list and checks same-ID order."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.prefix = PORTS[index]
        self.source = PORT_SOURCE[index]
        self.rng = random.Random(env.seed * 31 + index)
        self.sig = {name: getattr(env.dut, f"{self.prefix}_{name}") for name in [
            "awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst", "awlock",
            "awcache", "awprot", "awqos", "wvalid", "wready", "wdata", "wstrb", "wlast",
            "bvalid", "bready", "bid", "bresp", "arvalid", "arready", "arid", "araddr",
            "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arqos", "rvalid",
            "rready", "rid", "rdata", "rresp", "rlast"]}
        self.reads_planned = []
        self.writes_planned = []
        self.generator = None
        self.ready_rate = 1.0
        self.w_rate = 1.0
        self.ar_current = None
        self.aw_current = None
        self.w_bursts = []
        self.w_beat = 0
        self.w_current = None
        self.reads = {}
        self.writes = {}
        self.r_beat = {}
        self.outstanding = 0
        self.results = {OKAY: 0, DECERR: 0}
        self.r_ready = 0
        self.b_ready = 0

    def idle(self):
        for name in ["awvalid", "wvalid", "arvalid", "bready", "rready"]:
            self.sig[name].value = 0

    def drive_request(self, channel, request):
        if request is None:
            self.sig[channel + "valid"].value = 0
            return
        self.sig[channel + "valid"].value = 1
        fields = {"id": request["id"], "addr": request["addr"], "len": request["len"],
                  "size": 6, "burst": request["burst"], "lock": 0, "cache": 0, "prot": 0,
                  "qos": 0}
        for field, item in fields.items():
            self.sig[channel + field].value = item

    def sample(self):
        env = self.env
        if self.ar_current is not None and value(self.sig["arready"]):
            request = self.ar_current
            request["epoch"] = env.epoch
            self.reads.setdefault(request["id"], []).append(request)
            env.note_request(self.source, request)
            self.ar_current = None
            self.outstanding += 1
        if self.aw_current is not None and value(self.sig["awready"]):
            request = self.aw_current
            request["epoch"] = env.epoch
            self.writes.setdefault(request["id"], []).append(request)
            env.note_request(self.source, request)
            self.aw_current = None
            self.outstanding += 1
        if self.w_current is not None and value(self.sig["wready"]):
            burst = self.w_bursts[0]
            self.w_beat += 1
            if self.w_beat > burst["len"]:
                self.w_bursts.pop(0)
                self.w_beat = 0
            self.w_current = None
        if value(self.sig["rvalid"]) and self.r_ready:
            self.check_r()
        if value(self.sig["bvalid"]) and self.b_ready:
            self.check_b()

    def check_r(self):
        env = self.env
        ident = value(self.sig["rid"])
        queue = self.reads.get(ident)
        if not queue:
            env.fail(f"{self.prefix} R for ID {ident} with no read outstanding")
            return
        request = queue[0]
        beat = self.r_beat.get(ident, 0)
        resp = value(self.sig["rresp"])
        data = value(self.sig["rdata"])
        allowed = env.allowed(request)
        if resp not in allowed:
            env.fail(f"{self.prefix} R ID {ident} beat {beat} of 0x{request['addr']:x} resp "
                     f"{resp}, expected one of {sorted(allowed)}")
        if resp == OKAY and data != beat_data(request["addr"] + beat * BEAT_BYTES):
            env.fail(f"{self.prefix} R ID {ident} beat {beat} data differs")
        if resp == DECERR and data != 0:
            env.fail(f"{self.prefix} R ID {ident} beat {beat} DECERR with data")
        request.setdefault("resps", []).append(resp)
        if value(self.sig["rlast"]) != int(beat == request["len"]):
            env.fail(f"{self.prefix} R ID {ident} rlast on beat {beat} of len {request['len']}")
        if beat == request["len"]:
            queue.pop(0)
            self.r_beat[ident] = 0
            self.outstanding -= 1
            self.results[OKAY if set(request["resps"]) == {OKAY} else DECERR] += 1
            env.completed.append(request)
            env.inflight.discard(request["addr"])
        else:
            self.r_beat[ident] = beat + 1

    def check_b(self):
        env = self.env
        ident = value(self.sig["bid"])
        queue = self.writes.get(ident)
        if not queue:
            env.fail(f"{self.prefix} B for ID {ident} with no write outstanding")
            return
        request = queue.pop(0)
        resp = value(self.sig["bresp"])
        allowed = env.allowed(request)
        if resp not in allowed:
            env.fail(f"{self.prefix} B ID {ident} of 0x{request['addr']:x} resp {resp}, "
                     f"expected one of {sorted(allowed)}")
        request["resps"] = [resp]
        self.outstanding -= 1
        self.results[resp if resp in self.results else DECERR] += 1
        env.completed.append(request)
        env.inflight.discard(request["addr"])

    def drive(self):
        if self.generator is not None:
            if self.ar_current is None and not self.reads_planned:
                request = self.generator("read")
                if request:
                    self.reads_planned.append(request)
            if self.aw_current is None and not self.writes_planned:
                request = self.generator("write")
                if request:
                    self.writes_planned.append(request)
        if self.ar_current is None and self.reads_planned:
            self.ar_current = self.reads_planned.pop(0)
        self.drive_request("ar", self.ar_current)
        if self.aw_current is None and self.writes_planned:
            self.aw_current = self.writes_planned.pop(0)
            self.w_bursts.append(self.aw_current)
        self.drive_request("aw", self.aw_current)

        # W may lead its AW, one burst after another
        if self.w_current is None and self.w_bursts and self.rng.random() < self.w_rate:
            burst = self.w_bursts[0]
            beat_addr = burst["addr"] + self.w_beat * BEAT_BYTES
            self.w_current = (beat_data(beat_addr), int(self.w_beat == burst["len"]))
        if self.w_current is None:
            self.sig["wvalid"].value = 0
        else:
            self.sig["wvalid"].value = 1
            self.sig["wdata"].value = self.w_current[0]
            self.sig["wstrb"].value = (1 << 64) - 1
            self.sig["wlast"].value = self.w_current[1]
        self.r_ready = int(self.rng.random() < self.ready_rate)
        self.b_ready = int(self.rng.random() < self.ready_rate)
        self.sig["rready"].value = self.r_ready
        self.sig["bready"].value = self.b_ready

    def busy(self):
        return bool(self.outstanding or self.ar_current or self.aw_current or self.w_bursts
                    or self.reads_planned or self.writes_planned)


# -----------------------------------------------------------------------------
# BIST port
# -----------------------------------------------------------------------------
class Bist:
    """Stands in for issue: single-beat reads and writes with one ID each."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(env.seed * 37 + 5)
        self.rate = 0.0
        self.read_only = None
        self.target = None
        self.free_reads = list(range(READ_IDS))
        self.free_writes = list(range(WRITE_IDS))
        self.reads = {}
        self.writes = {}
        self.ar_current = None
        self.aw_current = None
        self.planned = []
        self.granted = []

    def idle(self):
        self.dut.bist_ar_valid.value = 0
        self.dut.bist_aw_valid.value = 0
        self.dut.bist_w_valid.value = 0
        self.dut.bist_r_ready.value = 1
        self.dut.bist_b_ready.value = 1

    def forget(self):
        self.free_reads = list(range(READ_IDS))
        self.free_writes = list(range(WRITE_IDS))
        self.reads = {}
        self.writes = {}
        self.ar_current = None
        self.aw_current = None

    def sample(self):
        dut = self.dut
        if self.ar_current is not None and value(dut.bist_ar_ready):
            ident, addr = self.ar_current
            self.reads[ident] = addr
            self.granted.append(("read", addr, self.env.cycle))
            self.env.bist_addrs[addr] = ident
            self.ar_current = None
        if self.aw_current is not None and value(dut.bist_aw_ready):
            ident, addr = self.aw_current
            self.writes[ident] = addr
            self.granted.append(("write", addr, self.env.cycle))
            self.env.bist_addrs[addr] = ident
            self.aw_current = None
        if value(dut.bist_r_valid):
            ident = value(dut.bist_r_id)
            if self.reads.pop(ident, None) is None:
                self.env.fail(f"BIST R for ID {ident} not outstanding")
            else:
                self.free_reads.append(ident)
        if value(dut.bist_b_valid):
            ident = value(dut.bist_b_id)
            if self.writes.pop(ident, None) is None:
                self.env.fail(f"BIST B for ID {ident} not outstanding")
            else:
                self.free_writes.append(ident)

    def new_address(self):
        rank, first, last = self.target
        row = self.rng.randint(first, last)
        return address(rank, row, self.rng.randrange(128))

    def drive(self):
        dut = self.dut
        if self.planned and self.ar_current is None and self.aw_current is None:
            kind, addr = self.planned.pop(0)
            if kind == "read":
                self.ar_current = (self.free_reads.pop(0), addr)
            else:
                self.aw_current = (self.free_writes.pop(0), addr)
        if self.target is not None and self.read_only is not False and self.ar_current is None \
                and self.free_reads and self.rng.random() < self.rate:
            ident = self.free_reads.pop(self.rng.randrange(len(self.free_reads)))
            self.ar_current = (ident, self.new_address())
        if self.target is not None and self.read_only is not True and self.aw_current is None \
                and self.free_writes and self.rng.random() < self.rate:
            ident = self.free_writes.pop(self.rng.randrange(len(self.free_writes)))
            self.aw_current = (ident, self.new_address())
        if self.ar_current is None:
            dut.bist_ar_valid.value = 0
        else:
            dut.bist_ar_valid.value = 1
            dut.bist_ar_id.value = self.ar_current[0]
            dut.bist_ar_addr.value = self.ar_current[1]
        if self.aw_current is None:
            dut.bist_aw_valid.value = 0
            dut.bist_w_valid.value = 0
        else:
            dut.bist_aw_valid.value = 1
            dut.bist_w_valid.value = 1
            dut.bist_aw_id.value = self.aw_current[0]
            dut.bist_aw_addr.value = self.aw_current[1]
            dut.bist_w_data.value = beat_data(self.aw_current[1])
            dut.bist_w_check.value = self.aw_current[1] & ((1 << 64) - 1)
        dut.bist_r_ready.value = 1
        dut.bist_b_ready.value = 1

    def outstanding(self):
        return len(self.reads) + len(self.writes)


# -----------------------------------------------------------------------------
# Controller
# -----------------------------------------------------------------------------
class Controller:
    """Reorders across IDs, interleaves read beats and stalls each channel alone."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(env.seed * 41 + 7)
        self.ready_rate = {"ar": 1.0, "aw": 1.0, "w": 1.0, "r": 1.0, "b": 1.0}
        self.latency = (4, 30)
        self.reads = {}
        self.writes = {}
        self.aw_order = []
        self.w_bursts = []
        self.w_beats = []
        self.r_current = None
        self.b_current = None
        self.ready = {"ar": 0, "aw": 0, "w": 0}
        self.queue_limit = 48
        self.aw_after_w = False
        self.accepted = []
        self.w_sources = []
        self.w_beat_log = []
        self.r_beat_log = []
        self.w_burst_count = 0
        self.completions = []

    def idle(self):
        for name in ["arready", "awready", "wready", "rvalid", "bvalid"]:
            getattr(self.dut, "ddr_axi_" + name).value = 0

    def sample(self, cycle):
        dut = self.dut
        env = self.env
        if self.ready["ar"] and value(dut.ddr_axi_arvalid):
            ident = value(dut.ddr_axi_arid)
            addr = value(dut.ddr_axi_araddr)
            length = value(dut.ddr_axi_arlen)
            env.check_forwarded("AR", ident, addr, cycle)
            entry = {"addr": addr, "len": length, "beat": 0, "id": ident, "channel": "r",
                     "due": cycle + self.rng.randint(*self.latency), "accepted": cycle}
            self.reads.setdefault(ident, []).append(entry)
            self.accepted.append(entry)
        if self.ready["aw"] and value(dut.ddr_axi_awvalid):
            ident = value(dut.ddr_axi_awid)
            addr = value(dut.ddr_axi_awaddr)
            env.check_forwarded("AW", ident, addr, cycle)
            entry = {"addr": addr, "len": value(dut.ddr_axi_awlen), "id": ident,
                     "channel": "b", "accepted": cycle}
            self.aw_order.append(entry)
            self.w_sources.append(ident >> 7)
            self.accepted.append(entry)
        if self.ready["w"] and value(dut.ddr_axi_wvalid):
            self.w_beats.append(value(dut.ddr_axi_wdata))
            self.w_beat_log.append((cycle, self.w_burst_count))
            if value(dut.ddr_axi_wlast):
                self.w_bursts.append(self.w_beats)
                self.w_beats = []
                self.w_burst_count += 1
        while self.aw_order and self.w_bursts:
            write = self.aw_order.pop(0)
            beats = self.w_bursts.pop(0)
            if len(beats) != write["len"] + 1:
                env.fail(f"controller W of 0x{write['addr']:x}: {len(beats)} beats, "
                         f"len {write['len']}")
            elif write["id"] >> 7 != SRC_BIST:
                for beat, data in enumerate(beats):
                    if data != beat_data(write["addr"] + beat * BEAT_BYTES):
                        env.fail(f"controller W beat {beat} of 0x{write['addr']:x} differs")
                        break
            write["due"] = cycle + self.rng.randint(*self.latency)
            self.writes.setdefault(write["id"], []).append(write)
        if self.r_current is not None and value(dut.ddr_axi_rready):
            ident, entry = self.r_current
            self.r_current = None
            self.r_beat_log.append((cycle, ident >> 7))
            if entry["beat"] == entry["len"]:
                self.reads[ident].pop(0)
                if not self.reads[ident]:
                    del self.reads[ident]
                entry["done"] = cycle
                self.completions.append(entry)
            else:
                entry["beat"] += 1
        if self.b_current is not None and value(dut.ddr_axi_bready):
            ident, entry = self.b_current
            self.b_current = None
            self.writes[ident].pop(0)
            if not self.writes[ident]:
                del self.writes[ident]
            entry["done"] = cycle
            self.completions.append(entry)

    def drive(self, cycle):
        dut = self.dut
        for channel in ["ar", "aw", "w"]:
            self.ready[channel] = int(self.rng.random() < self.ready_rate[channel])

        # A command queue of finite depth, as in a real controller
        if sum(len(q) for q in self.reads.values()) >= self.queue_limit:
            self.ready["ar"] = 0
        if sum(len(q) for q in self.writes.values()) + len(self.aw_order) >= self.queue_limit:
            self.ready["aw"] = 0

        # A legal slave may keep AWREADY low until the W beats of earlier AWs are in
        if self.aw_after_w and self.aw_order:
            self.ready["aw"] = 0
        dut.ddr_axi_arready.value = self.ready["ar"]
        dut.ddr_axi_awready.value = self.ready["aw"]
        dut.ddr_axi_wready.value = self.ready["w"]

        if self.r_current is None and self.rng.random() < self.ready_rate["r"]:
            due = [i for i, q in self.reads.items() if q[0]["due"] <= cycle]
            if due:
                ident = self.rng.choice(due)
                self.r_current = (ident, self.reads[ident][0])
        if self.r_current is None:
            dut.ddr_axi_rvalid.value = 0
        else:
            ident, entry = self.r_current
            beat_addr = entry["addr"] + entry["beat"] * BEAT_BYTES
            dut.ddr_axi_rvalid.value = 1
            dut.ddr_axi_rid.value = ident
            dut.ddr_axi_rdata.value = beat_data(beat_addr)
            dut.ddr_axi_ruser.value = beat_addr & ((1 << 64) - 1)
            dut.ddr_axi_rresp.value = OKAY
            dut.ddr_axi_rlast.value = int(entry["beat"] == entry["len"])

        if self.b_current is None and self.rng.random() < self.ready_rate["b"]:
            due = [i for i, q in self.writes.items() if q[0]["due"] <= cycle]
            if due:
                ident = self.rng.choice(due)
                self.b_current = (ident, self.writes[ident][0])
        if self.b_current is None:
            dut.ddr_axi_bvalid.value = 0
        else:
            dut.ddr_axi_bvalid.value = 1
            dut.ddr_axi_bid.value = self.b_current[0]
            dut.ddr_axi_bresp.value = OKAY

    def outstanding(self):
        return sum(len(q) for q in self.reads.values()) + sum(
            len(q) for q in self.writes.values()) + len(self.aw_order)

    def bist_outstanding(self):
        entries = [e for q in self.reads.values() for e in q]
        entries += [e for q in self.writes.values() for e in q] + self.aw_order
        return any(e["id"] >> 7 == SRC_BIST for e in entries)


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.masters = [Master(self, 0), Master(self, 1)]
        self.bist = Bist(self)
        self.ctrl = Controller(self)
        self.mode = MODE_ONLINE
        self.share = 32
        self.engine_idle = 1
        self.windows_busy = None
        self.driven = {"busy": 0, "idle": 1, "reset": 0}
        self.sampled = dict(self.driven)
        self.reset_busy_seen = 0
        self.soft_reset = 0
        self.active = [None] * WINDOWS
        self.held = [None] * WINDOWS
        self.draining = set()
        self.pending = None
        self.announced = None
        self.epoch = 0
        self.commits = []
        self.requests = {}
        self.bist_addrs = {}
        self.completed = []
        self.violations = 0
        self.violation_addrs = []
        self.outside_events = 0
        self.fatal = []
        self.drain_log = []
        self.drain_busy = 0
        self.waits = {}
        self.wait_max = {}
        self.next_row = 1000
        self.forward_grants = (0, 0)
        self.share_start = 0
        self.inflight = set()
        self.engine_auto = False
        self.on_announce = None

    def unique_row(self):
        self.next_row = self.next_row + 1 if self.next_row < 0x1FFFF else 1000
        return self.next_row

    def fail(self, message):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, message)
        self.errors.append(message)

    async def start(self, windows=None, weights=(1, 1)):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3125, unit="ps", period_high=1562).start())
        if windows:
            self.active = list(windows)
        dut.windows_driven.value = 1
        dut.cfg_windows.value = pack_windows(self.active)
        dut.cfg_window_commit.value = 0
        dut.cfg_window_changed.value = 0
        dut.cfg_window_new.value = 0
        dut.cfg_mode.value = self.mode
        dut.cfg_weight_tm.value = weights[0]
        dut.cfg_weight_cpu.value = weights[1]
        dut.cfg_share.value = self.share
        dut.run_start.value = 0
        dut.run_active.value = 0
        dut.run_engine_idle.value = 1
        dut.run_windows_busy.value = 0
        dut.soft_reset.value = 0
        for master in self.masters:
            master.idle()
        self.bist.idle()
        self.ctrl.idle()
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    # Firewall model: the closed windows are the valid active ones and the held
    def closed(self, addr):
        return any(w is not None and w.covers(addr) for w in self.active + self.held)

    def bist_set(self, addr):
        active = [w for i, w in enumerate(self.active) if i not in self.draining]
        return any(w is not None and w.covers(addr) for w in active + self.held)

    def allowed(self, request):
        if request["epoch"] != self.epoch or request.get("cut"):
            return {OKAY, DECERR}
        return {DECERR} if self.closed(request["addr"]) else {OKAY}

    def bist_sent(self, addr):
        """A BIST request for this address reached the controller."""
        return any(e["id"] >> 7 == SRC_BIST and e["addr"] == addr for e in self.ctrl.accepted)

    def note_request(self, source, request):
        for fragment in fragments(request["addr"], request["len"], request["burst"]):
            self.requests[fragment] = (source, request)

    def check_forwarded(self, kind, ident, addr, cycle):
        source = ident >> 7
        if source == SRC_BIST:
            if addr not in self.bist_addrs:
                self.fail(f"controller {kind} BIST 0x{addr:x} never requested")
            elif self.mode != MODE_OFFLINE and not self.bist_set(addr):
                self.fail(f"controller {kind} BIST 0x{addr:x} outside the BIST set")
            return
        origin = self.requests.get(addr)
        if origin is None:
            self.fail(f"controller {kind} 0x{addr:x} is no fragment of a mission burst")
            return
        if origin[0] != source:
            self.fail(f"controller {kind} 0x{addr:x} source {source}, sent by {origin[0]}")
        request = origin[1]
        request.setdefault("forwarded", []).append(addr)
        # Accepted by the port after the last change, so every fragment grant
        # saw the present windows.
        if request["epoch"] == self.epoch and self.closed(addr):
            self.fail(f"controller {kind} 0x{addr:x} inside a closed window")

    # Registers' side of a commit: wait for the drain and the held windows,
    # announce the change for one cycle, then make the new set active
    def commit(self, windows):
        self.pending = list(windows)

    def committing(self):
        return self.pending is not None or self.announced is not None

    def try_commit(self):
        dut = self.dut
        dut.cfg_window_commit.value = 0
        dut.cfg_window_changed.value = 0
        dut.cfg_window_new.value = 0
        if self.announced is not None:
            windows, changed, added = self.announced
            self.announced = None
            for index in range(WINDOWS):
                if (changed >> index) & 1:
                    self.held[index] = self.active[index]
            self.active = windows
            if added:
                self.draining = {i for i in range(WINDOWS) if (added >> i) & 1}
            self.epoch += 1
            self.commits.append({"cycle": self.cycle + 1, "changed": changed, "added": added,
                                 "forwarded": list(self.forward_grants)})
            dut.cfg_windows.value = pack_windows(self.active)
            return
        if self.pending is None:
            return
        changed = 0
        added = 0
        for index in range(WINDOWS):
            old = self.active[index]
            new = self.pending[index]
            differs = (old is None) != (new is None) or (
                old is not None and old.key() != new.key())
            if old is not None and differs:
                changed |= 1 << index
            if new is not None and (old is None or differs):
                added |= 1 << index
        held_mask = value(dut.windows_closed)
        if value(dut.drain_busy) or (held_mask & changed):
            return
        self.announced = (self.pending, changed, added)
        self.pending = None
        if self.on_announce is not None:
            self.on_announce()
        dut.cfg_window_commit.value = 1
        dut.cfg_window_changed.value = changed
        dut.cfg_window_new.value = added

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        for master in self.masters:
            master.sample()
        self.bist.sample()
        self.ctrl.sample(self.cycle)
        self.observe()
        self.try_commit()
        # Signals read after an edge are those of the cycle before it, so
        # the release seen now was decided on the inputs driven a step earlier.
        self.sampled = self.driven
        self.driven = {"reset": self.soft_reset}
        dut.soft_reset.value = self.soft_reset
        self.soft_reset = 0
        dut.cfg_mode.value = self.mode
        dut.cfg_share.value = self.share
        if self.engine_auto:
            bist = self.bist
            self.engine_idle = int(bist.rate == 0 and bist.ar_current is None
                                   and bist.aw_current is None and not bist.planned)
        dut.run_engine_idle.value = self.engine_idle
        self.driven["idle"] = self.engine_idle
        self.driven["busy"] = self.busy_mask()
        dut.run_windows_busy.value = self.driven["busy"]
        for master in self.masters:
            master.drive()
        self.bist.drive()
        self.ctrl.drive(self.cycle)

    # Unless a test drives it, every window counts as busy while the engine
    # or the BIST model holds an op, as the sequencer keeps its mask.
    def busy_mask(self):
        if self.windows_busy is not None:
            return self.windows_busy
        bist = self.bist
        quiet = self.engine_idle and not bist.outstanding() and bist.ar_current is None \
            and bist.aw_current is None and not bist.planned
        return 0 if quiet else (1 << WINDOWS) - 1

    def release_allowed(self, index):
        inputs = self.sampled
        window_free = not (inputs["busy"] >> index) & 1 and not inputs["reset"] \
            and not self.reset_busy_seen
        return window_free or (inputs["idle"] and not self.ctrl.bist_outstanding())

    def observe(self):
        dut = self.dut
        self.forward_grants = (
            self.forward_grants[0] + bin(value(dut.probe_ar_forward)).count("1"),
            self.forward_grants[1] + bin(value(dut.probe_aw_forward)).count("1"))
        if value(dut.ev_violation):
            self.violation_addrs.append(value(dut.violation_addr))
        if value(dut.ev_outside):
            self.outside_events += 1
        if value(dut.run_fatal):
            self.fatal.append((self.cycle, value(dut.run_fatal_code)))
        busy = value(dut.drain_busy)
        if busy != self.drain_busy:
            self.drain_log.append((self.cycle, busy))
            self.drain_busy = busy
            if not busy:
                self.draining = set()
        if value(dut.run_drain_busy) != busy:
            self.fail("run and control drain_busy differ")
        # A held slot is released when its window is not busy outside a soft
        # reset, or with the engine idle and no BIST request at the controller
        held_mask = value(dut.windows_closed)
        released = False
        for index in range(WINDOWS):
            expected = self.held[index] is not None
            seen = bool((held_mask >> index) & 1)
            if seen == expected:
                continue
            if expected and self.release_allowed(index):
                self.held[index] = None
                released = True
            else:
                self.fail(f"windows_closed {held_mask:04b}, slot {index} expected "
                          f"{int(expected)}")
                self.held[index] = self.active[index] if seen else None
        if released:
            self.epoch += 1
        self.reset_busy_seen = value(dut.soft_reset_busy)
        self.measure_waits()

    def measure_waits(self):
        dut = self.dut
        counted = {"ar": value(dut.ddr_axi_arready),
                   "aw": value(dut.ddr_axi_awready) and value(dut.probe_worder_room)}
        for channel in ["ar", "aw"]:
            waiting = value(getattr(dut, f"probe_{channel}_waiting"))
            granted = value(getattr(dut, f"probe_{channel}_grant"))
            for port in range(2):
                key = (channel, port)
                if not (waiting >> port) & 1:
                    self.waits[key] = 0
                    continue
                if (granted >> port) & 1:
                    self.wait_max[key] = max(self.wait_max.get(key, 0), self.waits.get(key, 0))
                    self.waits[key] = 0
                elif counted[channel]:
                    self.waits[key] = self.waits.get(key, 0) + 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        for master in self.masters:
            master.generator = None
        self.bist.rate = 0.0
        for _ in range(limit):
            await self.step()
            if not any(m.busy() for m in self.masters) and not self.bist.outstanding() \
                    and self.bist.ar_current is None and self.bist.aw_current is None \
                    and not self.ctrl.outstanding():
                await self.run(20)
                return
        self.fail("traffic did not drain")

    def finish(self, label):
        for key, worst in sorted(self.wait_max.items()):
            self.dut._log.info("%s: longest %s wait of %s: %d counted cycles", label,
                               key[0].upper(), PORTS[key[1]], worst)
            if worst > WAIT_BOUND:
                self.fail(f"{key[0].upper()} wait of {PORTS[key[1]]} {worst} > {WAIT_BOUND}")
        if self.errors:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")


def burst(ident, addr, length, kind=INCR):
    return {"id": ident, "addr": addr, "len": length, "burst": kind}


def bist_accepted(env, channel, first, last):
    """BIST requests the controller took on a channel in cycles first to last."""
    return sum(1 for e in env.ctrl.accepted if e["id"] >> 7 == SRC_BIST
               and e["channel"] == channel and first < e["accepted"] <= last)


def refused_fragments(requests):
    count = 0
    for request in requests:
        total = len(fragments(request["addr"], request["len"], request["burst"]))
        count += total - len(request.get("forwarded", []))
    return count


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def firewall_order(dut):
    """DECERR inside a window in per-ID order beside forwarded bursts of the same ID."""
    env = Env(dut, seed=31)
    window = Window(0, 100, 199)
    await env.start(windows=[window, None, None, None])
    env.ctrl.latency = (10, 60)
    rng = random.Random(5)
    used = set()
    for master in env.masters:
        for _ in range(60):
            inside = rng.random() < 0.5
            while True:
                row = rng.randint(100, 199) if inside else rng.randint(200, 400)
                col = rng.randrange(3) * 16
                if (row, col) not in used:
                    used.add((row, col))
                    break
            request = burst(rng.choice([3, 7]), address(0, row, col),
                            rng.choice([0, 1, 3, 4, 7, 15]))
            if rng.random() < 0.5:
                master.reads_planned.append(request)
            else:
                master.writes_planned.append(dict(request))
        master.ready_rate = 0.7
    await env.run(3000)
    await env.drain()
    requests = list(env.completed)
    refused = [r for r in requests if set(r["resps"]) == {DECERR}]
    forwarded = [r for r in requests if set(r["resps"]) == {OKAY}]
    if len(requests) != 120:
        env.fail(f"{len(requests)} of 120 bursts completed")
    if len(refused) < 40 or len(forwarded) < 40:
        env.fail(f"{len(refused)} refused and {len(forwarded)} forwarded bursts")
    expected = refused_fragments(requests)
    if value(dut.violation_count) != expected:
        env.fail(f"violation_count {value(dut.violation_count)}, expected {expected}")
    fragment_addrs = {f for r in refused for f in fragments(r["addr"], r["len"], r["burst"])}
    stray = [a for a in env.violation_addrs if a not in fragment_addrs]
    if stray or not env.violation_addrs:
        env.fail(f"violation_addr outside the refused fragments: {stray[:3]}")
    if env.fatal:
        env.fail(f"fatal raised: {env.fatal[:3]}")
    dut._log.info("firewall_order: %d refused, %d forwarded bursts, %d fragments refused, "
                  "%d violation events", len(refused), len(forwarded), expected,
                  len(env.violation_addrs))
    env.finish("firewall_order")


@cocotb.test()
async def firewall_random_maps(dut):
    """The firewall lanes decode rank and row through random valid address maps."""
    env = Env(dut, seed=73)
    await env.start(windows=[None] * WINDOWS)
    rng = random.Random(env.seed + 5)

    def generator(kind):
        return burst(rng.randrange(16), rng.getrandbits(AXI_W) & ~(BEAT_BYTES - 1), 0)
    for master in env.masters:
        master.generator = generator
    checked = 0
    addresses = set()
    for trial in range(8):
        selects = random_map(rng)
        dut.map_driven.value = 1
        dut.cfg_map.value = pack_map(selects)
        await env.step()
        for _ in range(100):
            # BIST lanes decode the port address whatever its valid
            dut.bist_ar_addr.value = rng.getrandbits(AXI_W)
            dut.bist_aw_addr.value = rng.getrandbits(AXI_W)
            await env.step()
            lane_addr = value(dut.probe_lane_addr)
            lane_rank = value(dut.probe_lane_rank)
            lane_row = value(dut.probe_lane_row)
            for lane in range(LANES):
                addr = (lane_addr >> (AXI_W * lane)) & ((1 << AXI_W) - 1)
                phys = map_decode(selects, addr)
                rank = (lane_rank >> (2 * lane)) & 3
                row = (lane_row >> (17 * lane)) & 0x1FFFF
                expected = ((phys >> PHYS_RANK_LSB) & 3, (phys >> PHYS_ROW_LSB) & 0x1FFFF)
                if (rank, row) != expected:
                    env.fail(f"map {trial} lane {lane} 0x{addr:x}: rank {rank} row 0x{row:x}, "
                             f"expected rank {expected[0]} row 0x{expected[1]:x}")
                checked += 1
                addresses.add((lane, addr))
    dut._log.info("firewall_random_maps: %d lane decodes checked, %d distinct lane addresses",
                  checked, len(addresses))
    await env.drain()
    dut.map_driven.value = 0
    env.finish("firewall_random_maps")


@cocotb.test()
async def commit_mid_write(dut):
    """A commit in the middle of a 64-beat write refuses its later fragments."""
    env = Env(dut, seed=32)
    await env.start()
    tm = env.masters[0]
    tm.w_rate = 0.25
    long_write = burst(2, address(0, 300), 63)
    tm.writes_planned.append(long_write)
    # Wait for three fragments at the controller
    for _ in range(2000):
        await env.step()
        if len(long_write.get("forwarded", [])) >= 3:
            break
    env.commit([Window(0, 250, 350), None, None, None])
    await env.run(5)
    before = len(long_write.get("forwarded", []))
    long_write["cut"] = True
    await env.drain()
    forwarded = long_write.get("forwarded", [])
    total = len(fragments(long_write["addr"], 63))
    if not 3 <= len(forwarded) < total:
        env.fail(f"{len(forwarded)} of {total} fragments forwarded")
    if forwarded != fragments(long_write["addr"], 63)[:len(forwarded)]:
        env.fail("forwarded fragments are not the first ones in order")
    if long_write.get("resps") != [DECERR]:
        env.fail(f"write response {long_write.get('resps')}, expected DECERR")
    if value(dut.violation_count) != total - len(forwarded):
        env.fail(f"violation_count {value(dut.violation_count)}, expected "
                 f"{total - len(forwarded)}")
    beats = len(env.ctrl.w_beat_log)
    if beats != FRAGMENT_BEATS * len(forwarded):
        env.fail(f"controller took {beats} W beats for {len(forwarded)} fragments")
    if not env.drain_log or env.drain_log[0][1] != 1:
        env.fail("no drain after the commit")
    dut._log.info("commit_mid_write: %d fragments forwarded (%d at the commit), %d refused",
                  len(forwarded), before, total - len(forwarded))
    env.finish("commit_mid_write")


async def drain_case(env, windows, label):
    """Commit with mission traffic in flight and check when the drain ends."""
    dut = env.dut
    env.commit(windows)
    while env.committing():
        await env.step()
    commit = env.commits[-1]
    grants_before = commit["forwarded"]
    await env.step()
    start = env.cycle
    if not value(dut.drain_busy):
        env.fail(f"{label}: drain not busy after the commit")
    end = None
    for _ in range(5000):
        await env.step()
        if not value(dut.drain_busy):
            end = env.cycle
            break
    if end is None:
        env.fail(f"{label}: drain never ended")
        return
    # The fragments forwarded before the commit are the first mission
    # fragments the controller took on each channel.
    mission = [e for e in env.ctrl.accepted if e["id"] >> 7 != SRC_BIST]
    reads = [e for e in mission if e["channel"] == "r"][:grants_before[0]]
    writes = [e for e in mission if e["channel"] == "b"][:grants_before[1]]
    owed = reads + writes
    missing = [e for e in owed if "done" not in e]
    if missing:
        env.fail(f"{label}: drain ended with {len(missing)} earlier fragments outstanding")
        return
    last_done = max((e["done"] for e in owed), default=start)
    if end > max(last_done, start) + 12:
        env.fail(f"{label}: drain ended {end - last_done} cycles after the last fragment")
    dut._log.info("%s: %d fragments drained, drain %d cycles, ended %d cycles after the last",
                  label, len(owed), end - start, end - last_done)
    return len(owed)


@cocotb.test()
async def drain_counts(dut):
    """Drains with mission fragments in flight, then a second commit."""
    env = Env(dut, seed=33)
    await env.start()
    env.ctrl.latency = (60, 160)
    rng = random.Random(9)

    def generator(kind):
        if rng.random() < 0.5:
            return None
        return burst(rng.randrange(16), address(1, env.unique_row()), rng.choice([0, 3, 7, 15]))
    for master in env.masters:
        master.generator = generator
    await env.run(400)
    first = await drain_case(env, [None, Window(2, 0, 99), None, None], "first commit")
    await env.run(300)
    second = await drain_case(env, [Window(3, 5, 9), Window(2, 0, 99), None, None],
                              "second commit")
    if not first or not second:
        env.fail(f"drains owed {first} and {second} fragments")

    # A commit that only removes a window starts no drain
    env.commit([Window(3, 5, 9), None, None, None])
    while env.committing():
        await env.step()
    for _ in range(3):
        await env.step()
        if value(dut.drain_busy):
            env.fail("drain after a commit without a new window")
    await env.drain()
    env.finish("drain_counts")


@cocotb.test()
async def hold_release(dut):
    """A shrunk window stays closed until the BIST is idle with nothing in flight."""
    env = Env(dut, seed=34)
    await env.start(windows=[Window(0, 100, 199), None, None, None])
    env.ctrl.latency = (200, 300)
    env.bist.target = (0, 150, 199)
    env.bist.rate = 0.5
    env.engine_idle = 0
    await env.run(60)
    if not env.bist.outstanding():
        env.fail("no BIST request in flight at the commit")
    env.commit([Window(0, 100, 149), None, None, None])
    env.bist.rate = 0.0
    await env.run(10)
    if value(dut.windows_closed) != 1:
        env.fail(f"windows_closed {value(dut.windows_closed):04b} after shrinking window 0")

    # A held window admits the BIST and refuses mission traffic
    env.bist.planned.append(("write", address(0, 170, 3)))
    probe = burst(4, address(0, 180), 0)
    env.masters[1].reads_planned.append(probe)
    await env.run(100)
    if not env.bist_sent(address(0, 170, 3)):
        env.fail("BIST write into the held window not granted")
    if probe.get("resps") != [DECERR]:
        env.fail(f"mission read of the held rows answered {probe.get('resps')}")
    for _ in range(1000):
        await env.step()
        if not env.bist.outstanding() and not env.ctrl.outstanding():
            break
    await env.run(20)
    if value(dut.windows_closed) != 1:
        env.fail("held window released while the engine was busy")
    env.engine_idle = 1
    await env.run(5)
    if value(dut.windows_closed) != 0:
        env.fail("held window not released with the engine idle")
    after = burst(4, address(0, 181), 0)
    env.masters[1].reads_planned.append(after)
    await env.drain()
    if after.get("resps") != [OKAY]:
        env.fail(f"mission read after the release answered {after.get('resps')}")
    if env.fatal:
        env.fail(f"fatal raised: {env.fatal}")
    env.finish("hold_release")


@cocotb.test()
async def bist_outside(dut):
    """BIST requests outside the BIST set stop the BIST with ERROR 8."""
    env = Env(dut, seed=35)
    await env.start(windows=[Window(1, 10, 20), None, None, None])
    cases = [("read", address(1, 21)), ("write", address(0, 15))]
    for kind, addr in cases:
        env.bist.planned.append((kind, addr))
        await env.run(20)
        if env.outside_events != 1 or [code for _, code in env.fatal] != [ERR_OUTSIDE]:
            env.fail(f"{kind} outside: {env.outside_events} events, fatal {env.fatal}")
        if env.bist_sent(addr):
            env.fail(f"BIST {kind} outside the windows was granted")
        env.soft_reset = 1
        await env.step()
        env.bist.forget()
        env.outside_events = 0
        env.fatal = []
        await env.run(5)

    # Inside again after the soft reset
    env.bist.planned.append(("read", address(1, 12)))
    await env.run(40)
    if not env.bist_sent(address(1, 12)) or env.fatal:
        env.fail("BIST read inside the window after the soft reset not served")

    # A new window is outside the BIST set until its drain ends
    env.ctrl.latency = (300, 300)
    env.masters[0].reads_planned.append(burst(1, address(2, 500), 3))
    await env.run(30)
    env.commit([Window(1, 10, 20), Window(2, 0, 50), None, None])
    await env.run(3)
    if not value(dut.drain_busy):
        env.fail("no drain with a mission read in flight")
    env.bist.planned.append(("read", address(2, 40)))
    await env.run(20)
    if [code for _, code in env.fatal] != [ERR_OUTSIDE]:
        env.fail(f"BIST read into a draining window: fatal {env.fatal}")
    if env.bist_sent(address(2, 40)):
        env.fail("BIST read into a draining window granted")
    env.soft_reset = 1
    await env.step()
    env.bist.forget()
    await env.drain()
    env.finish("bist_outside")


def share_windows(env, label, window=4096, step=512):
    """BIST fraction of the controller's data beats in every window of cycles."""
    beats = []
    sources = env.ctrl.w_sources
    for cycle, index in env.ctrl.w_beat_log:
        if index < len(sources):
            beats.append((cycle, sources[index] == SRC_BIST))
    beats += [(cycle, source == SRC_BIST) for cycle, source in env.ctrl.r_beat_log]
    beats.sort()
    first = env.share_start
    last = env.cycle - window
    fractions = []
    for start in range(first, last + 1, step):
        inside = [b for c, b in beats if start <= c < start + window]
        if inside:
            fractions.append(sum(inside) / len(inside))
    if not fractions:
        env.fail(f"{label}: no window measured")
        return
    low, high = min(fractions), max(fractions)
    env.dut._log.info("%s: BIST share of data beats over %d windows: %.4f to %.4f",
                      label, len(fractions), low, high)
    if low < 0.115 or high > 0.135:
        env.fail(f"{label}: BIST share {low:.4f} to {high:.4f} outside 11.5% to 13.5%")


async def start_share(dut, seed):
    """Env with window 1 open to the BIST, the other windows closed."""
    env = Env(dut, seed=seed)
    await env.start(windows=[None, Window(1, 0, 1000), None, None])
    return env


def bist_full_rate(env, read_only=True):
    env.bist.target = (1, 0, 1000)
    env.bist.read_only = read_only
    env.bist.rate = 1.0


def single_beat_generator(env, rng, skip, master=None, limit=16):
    """One-beat bursts to fresh rows, none of kind skip, at most limit outstanding."""
    def generator(kind):
        if kind == skip or (master is not None and master.outstanding >= limit):
            return None
        return burst(rng.randrange(16), address(0, env.unique_row()), 0)
    return generator


async def hold_after_first_beat(env, master, length, cycles):
    """One WRAP write whose W stops after its first beat.

    A WRAP burst is not cut, so once granted its single fragment owes the
    beats after the first."""
    write = burst(3, address(0, 3000), length, WRAP)
    master.writes_planned = [write]
    await env.run(1)
    master.w_rate = 0.0
    await env.run(cycles)
    return write


def waits_for_w(env, write):
    """The write's AW is at the controller, its W beats not all in."""
    return any(entry["addr"] == write["addr"] for entry in env.ctrl.aw_order)


async def bist_grants(env, channel, cycles, label, low=None, high=None, reason=""):
    """BIST at full rate, reads only for channel r, and its requests granted on that
    channel over cycles, failed outside low to high."""
    what = "reads" if channel == "r" else "writes"
    bist_full_rate(env, read_only=channel == "r")
    start = env.cycle
    await env.run(cycles)
    count = bist_accepted(env, channel, start, env.cycle)
    env.dut._log.info("%s: %d BIST %s granted in %d cycles", label, count, what, cycles)
    if low is not None and count < low:
        env.fail(f"only {count} BIST {what} granted {reason}")
    if high is not None and count > high:
        env.fail(f"{count} BIST {what} granted {reason}")


async def saturate(env, label, stalls, cycles, ids=16):
    rng = random.Random(env.seed + 3)

    def generator(kind):
        return burst(rng.randrange(ids), address(0, env.unique_row()), rng.choice([3, 7, 15]))
    for master in env.masters:
        master.generator = generator
    env.bist.target = (1, 0, 1000)
    env.bist.rate = 1.0
    env.ctrl.ready_rate.update(stalls)
    await env.run(1000)
    env.share_start = env.cycle
    await env.run(cycles)
    share_windows(env, label)
    await env.drain()


@cocotb.test()
async def share_saturated(dut):
    """Share 32/256 with both ports saturating, BIST 11.5% to 13.5% of data beats."""
    env = Env(dut, seed=36)
    await env.start(windows=[None, Window(1, 0, 1000), None, None])
    env.ctrl.latency = (10, 40)
    await saturate(env, "share_saturated", {}, 5 * 4096)
    env.finish("share_saturated")


@cocotb.test()
async def share_stalled(dut):
    """Share 32/256 with the controller stalling AR, AW, W, R and B independently."""
    env = Env(dut, seed=37)
    await env.start(windows=[None, Window(1, 0, 1000), None, None])
    env.ctrl.latency = (10, 40)
    stalls = {"ar": 0.8, "aw": 0.75, "w": 0.85, "r": 0.8, "b": 0.7}
    await saturate(env, "share_stalled", stalls, 5 * 4096)
    env.finish("share_stalled")


@cocotb.test()
async def share_unlimited_queue(dut):
    """Share 32/256 with no controller queue limit and a slow return, ports at their ID limits."""
    env = Env(dut, seed=42)
    await env.start(windows=[None, Window(1, 0, 1000), None, None])
    env.ctrl.latency = (300, 600)
    env.ctrl.queue_limit = 1 << 30
    stalls = {"ar": 0.8, "aw": 0.75, "w": 0.85, "r": 0.5, "b": 0.5}
    await saturate(env, "share_unlimited_queue", stalls, 5 * 4096, ids=4)
    env.finish("share_unlimited_queue")


@cocotb.test()
async def share_untaken_responses(dut):
    """An initiator that leaves R untaken at its ID limit does not starve BIST writes."""
    env = await start_share(dut, 43)
    env.ctrl.latency = (4, 20)
    env.ctrl.queue_limit = 1 << 30
    master = env.masters[0]
    master.ready_rate = 0.0
    master.reads_planned = [burst(5, address(0, 2000 + k), 1) for k in range(80)]
    await env.run(400)
    if master.ar_current is None:
        env.fail("read port not held at its ID limit")

    await bist_grants(env, "b", 2000, "share_untaken_responses", low=500,
                      reason="with R left untaken")
    master.ready_rate = 1.0
    await env.drain()
    env.finish("share_untaken_responses")


def write_generator(env, master, rng, limit=16):
    """INCR writes only, half of them one or two beats, at most limit outstanding."""
    def generator(kind):
        if kind == "read" or master.outstanding >= limit:
            return None
        # Up to 64 beats, so a burst from column 0 stays inside its 4 KB page
        length = rng.choice([0, 1]) if rng.random() < 0.5 else rng.randrange(64)
        return burst(rng.randrange(16), address(0, env.unique_row()), length)
    return generator


@cocotb.test()
async def share_write_backpressure(dut):
    """Share 32/256 with both ports writing at full rate and W held back by the controller."""
    env = Env(dut, seed=44)
    await env.start(windows=[None, Window(1, 0, 1000), None, None], weights=(2, 3))
    env.ctrl.latency = (10, 30)
    env.ctrl.queue_limit = 32
    rng = random.Random(env.seed + 5)
    for master in env.masters:
        master.generator = write_generator(env, master, rng)
    env.bist.target = (1, 0, 1000)
    env.bist.rate = 1.0
    env.ctrl.ready_rate.update({"aw": 0.8, "w": 0.8, "b": 0.8})
    await env.run(1000)
    env.share_start = env.cycle
    await env.run(5 * 4096)
    share_windows(env, "share_write_backpressure")
    await env.drain()
    env.finish("share_write_backpressure")


@cocotb.test()
async def share_withheld_write_data(dut):
    """A port that holds back W of a granted write does not starve BIST reads.

    The held write is a 16-beat WRAP burst, which goes to the controller whole.
    It is granted with its first W beat and owes the other 15, so it heads the
    write order with its W beats held back by the initiator while the other
    port writes at full rate behind it."""
    env = await start_share(dut, 45)
    env.ctrl.latency = (4, 20)
    rng = random.Random(env.seed + 5)
    slow, fast = env.masters
    fast.generator = write_generator(env, fast, rng)

    held = await hold_after_first_beat(env, slow, 15, 400)
    if not slow.w_bursts:
        env.fail("held write finished before the measurement")
    if not waits_for_w(env, held):
        env.fail("held write not taken by the controller")

    await bist_grants(env, "r", 2000, "share_withheld_write_data", low=500,
                      reason="with W held back")
    slow.w_rate = 1.0
    await env.drain()
    env.finish("share_withheld_write_data")


@cocotb.test()
async def share_withheld_stage_full(dut):
    """Held back W at the head of the write order does not starve BIST reads through AW.

    The held write is a 2-beat WRAP burst, which goes to the controller whole,
    granted with its first W beat and the second held back. The controller
    takes no AW before the W beats of earlier AWs, so the other port's 1-beat
    writes fill the controller AW stage behind the W beats due next."""
    env = await start_share(dut, 47)
    env.ctrl.latency = (20, 20)
    env.ctrl.aw_after_w = True
    rng = random.Random(env.seed + 5)
    slow, fast = env.masters
    held = await hold_after_first_beat(env, slow, 1, 100)
    if not waits_for_w(env, held):
        env.fail("held write not taken by the controller")

    fast.generator = single_beat_generator(env, rng, "read")
    granted = env.forward_grants[1]
    await env.run(300)
    await bist_grants(env, "r", 2000, "share_withheld_stage_full", low=500,
                      reason="with W held back behind a full AW stage")
    # The two-slot stage fills and the controller takes nothing from it
    staged = env.forward_grants[1] - granted
    if staged != 2 or len(env.ctrl.aw_order) != 1:
        env.fail(f"{staged} writes granted into the AW stage behind the held write, "
                 f"{len(env.ctrl.aw_order)} AWs at the controller")
    slow.w_rate = 1.0
    await env.drain()
    env.finish("share_withheld_stage_full")


@cocotb.test()
async def share_untaken_other_port(dut):
    """R left untaken at one port does not starve BIST writes through the other port's reads."""
    env = await start_share(dut, 48)
    env.ctrl.latency = (20, 60)
    env.ctrl.queue_limit = 32
    rng = random.Random(env.seed + 5)
    stalled, busy = env.masters
    stalled.ready_rate = 0.0
    stalled.reads_planned = [burst(1, address(0, 2000 + k), 1) for k in range(8)]
    await env.run(200)

    busy.generator = single_beat_generator(env, rng, "write")
    await env.run(400)
    await bist_grants(env, "b", 2000, "share_untaken_other_port", low=500,
                      reason="with R left untaken at the other port")
    stalled.ready_rate = 1.0
    await env.drain()
    env.finish("share_untaken_other_port")


@cocotb.test()
async def share_limit_first_beat(dut):
    """A write head at its ID limit with its first W beat in the port holds back the refill."""
    env = await start_share(dut, 49)
    env.ctrl.latency = (1500, 1500)
    env.ctrl.queue_limit = 1 << 30
    master = env.masters[0]
    master.writes_planned = [burst(4, address(0, 3000 + k), 0) for k in range(63)]
    master.writes_planned.append(burst(4, address(0, 3100), 1))
    # Only the first beat of the last write, then WVALID low with WREADY high
    last = master.writes_planned[-1]
    for _ in range(400):
        if master.w_bursts and master.w_bursts[0] is last and master.w_current is not None:
            master.w_rate = 0.0
        await env.run(1)
    if not (master.w_bursts and master.w_bursts[0] is last and master.w_beat == 1):
        env.fail("last write not held after its first W beat")

    # The bucket holds at most eight tokens, and no data beat refills it
    await bist_grants(env, "r", 600, "share_limit_first_beat", high=8,
                      reason="while the head waited for B of its ID")
    master.w_rate = 1.0
    await env.drain()
    env.finish("share_limit_first_beat")


@cocotb.test()
async def share_local_waiting(dut):
    """Refused reads queued behind a slow controller read of their ID hold back the refill."""
    env = await start_share(dut, 46)
    env.ctrl.latency = (900, 900)
    env.ctrl.queue_limit = 1 << 30
    master = env.masters[0]
    master.reads_planned = [burst(2, address(0, 3000), 0)]
    master.reads_planned += [burst(2, address(1, 10 + k), 0) for k in range(9)]
    await env.run(100)
    if master.ar_current is None:
        env.fail("refused read not held behind a full local responder")

    # The bucket holds at most eight tokens, and no data beat refills it
    await bist_grants(env, "r", 600, "share_local_waiting", high=8,
                      reason="while the refused reads waited")
    await env.drain()
    env.finish("share_local_waiting")


def holds_back_granted_w(master):
    """WVALID low while a fragment that may be granted lacks W beats.

    A fragment joins arbitration only with its first beat in the port, so with
    the next beat at a fragment start no granted fragment waits for W."""
    if master.w_current is not None or not master.w_bursts:
        return False
    write = master.w_bursts[0]
    beats = FRAGMENT_BEATS if write["burst"] == INCR else write["len"] + 1
    return master.w_beat % beats != 0


async def watch_stage_refill(env, cycles, label, before_step, focus):
    """Cycles in which a CPU write head is kept out only by a full controller AW
    stage that the controller side holds (section 10.6). In such a cycle with no
    data beat the bucket must not gain. Only the cycles in which focus() holds
    are counted."""
    dut = env.dut
    cpu = PORTS.index("cpu_axi")
    stage = 0
    held_cycles = 0
    gains = []
    pending = None
    for _ in range(cycles):
        before_step()
        withheld = any(holds_back_granted_w(m) for m in env.masters)
        counted = focus()
        responses_taken = all(m.r_ready and m.b_ready for m in env.masters)
        await env.step()
        level = value(dut.probe_bucket_level)
        if pending is not None:
            if level > pending:
                gains.append((env.cycle - 1, pending, level))
            pending = None

        # Values of the cycle that just ended
        full = stage == 2
        aw_taken = value(dut.ddr_axi_awvalid) and value(dut.ddr_axi_awready)
        stage += bin(value(dut.probe_aw_forward)).count("1") - int(aw_taken)
        w_beat = value(dut.ddr_axi_wvalid) and value(dut.ddr_axi_wready)
        r_beat = value(dut.ddr_axi_rvalid) and value(dut.ddr_axi_rready)
        ctrl_w_held = value(dut.ddr_axi_wvalid) and not value(dut.ddr_axi_wready)
        head_waits = (value(dut.probe_aw_waiting) >> cpu) & 1 \
            and value(dut.probe_worder_room) \
            and (value(dut.u_dut.dispose_count) >> (3 * cpu)) % 8 < DISPOSE_DEPTH
        if counted and head_waits and full and not ctrl_w_held and not withheld \
                and responses_taken and not w_beat and not r_beat:
            held_cycles += 1
            pending = level
    env.dut._log.info("%s: %d idle cycles with the refill held by the CPU write head, "
                      "%d of them gained a token", label, held_cycles, len(gains))
    for cycle, before, after in gains[:8]:
        env.dut._log.info("%s: cycle %d level 0x%03x to 0x%03x", label, cycle, before, after)
    if held_cycles < 10:
        env.fail(f"{label}: only {held_cycles} cycles with the refill held")
    if gains:
        env.fail(f"{label}: bucket gained in {len(gains)} idle cycles with the refill held")


def stage_refill_setup(env, seed):
    """CPU writes of one beat behind a controller that takes AW in a quarter of
    the cycles, BIST reads at full rate."""
    env.ctrl.latency = (10, 20)
    env.ctrl.ready_rate.update({"aw": 0.25})
    rng = random.Random(seed)
    cpu = env.masters[1]
    cpu.generator = single_beat_generator(env, rng, "read", master=cpu)
    bist_full_rate(env)


@cocotb.test()
async def share_worder_sent(dut):
    """W beats due next that are already in the port are not held back by TM."""
    env = await start_share(dut, 71)
    stage_refill_setup(env, 5)
    tm = env.masters[0]

    # A two-beat TM write every 40 cycles, its W sent at once
    def plan():
        if env.cycle % 40 == 0 and not tm.busy():
            tm.writes_planned.append(burst(1, address(0, env.unique_row()), 1))
    # TM owes no W beat
    await watch_stage_refill(env, 1000, "share_worder_sent", plan, lambda: not tm.w_bursts)
    await env.drain()
    env.finish("share_worder_sent")


@cocotb.test()
async def share_worder_newer_head(dut):
    """A newer TM write head without its beat does not hold back the W beats due next."""
    env = await start_share(dut, 72)
    stage_refill_setup(env, 6)
    tm = env.masters[0]
    episode = {}

    # A two-beat write with its W, then a write whose W waits 40 cycles
    def plan():
        if env.cycle % 60 == 0 and not tm.busy():
            second = burst(2, address(0, env.unique_row()), 0)
            tm.writes_planned += [burst(1, address(0, env.unique_row()), 1), second]
            episode.update(second=second, start=env.cycle)

    # The rate is set as the beat is chosen, once the first write has all its beats
    drive = tm.drive

    def held_drive():
        late = tm.w_bursts and tm.w_bursts[0] is episode.get("second")
        tm.w_rate = 0.0 if late and env.cycle - episode["start"] < 40 else 1.0
        drive()
    tm.drive = held_drive
    # TM holds back W of the newer write only
    def newer_waits():
        return tm.w_current is None and bool(tm.w_bursts) and tm.w_bursts[0] is episode.get("second")
    await watch_stage_refill(env, 1000, "share_worder_newer_head", plan, newer_waits)
    tm.drive = drive
    tm.w_rate = 1.0
    await env.drain()
    env.finish("share_worder_newer_head")


async def worder_held_case(env, label, slow_writes, settle, slow_message, next_writes,
                           held_message, reason):
    """CPU writes kept at the controller by a slow B, a 2-beat TM WRAP write,
    which goes to the controller whole, granted with its second W beat held
    back, then the next CPU writes, one of them held behind TM. BIST reads must
    still be granted."""
    env.ctrl.queue_limit = 1 << 30
    tm, cpu = env.masters

    env.ctrl.latency = (3000, 3000)
    cpu.writes_planned = slow_writes
    await env.run(settle)
    if env.ctrl.aw_order or cpu.w_bursts:
        env.fail(slow_message)
    env.ctrl.latency = (4, 20)

    # TM write granted with its first W beat, the second held back
    held = await hold_after_first_beat(env, tm, 1, 50)
    if not waits_for_w(env, held) or not tm.w_bursts:
        env.fail("held TM write not taken by the controller")

    cpu.writes_planned += next_writes
    await env.run(100)
    cpu_index = PORTS.index("cpu_axi")
    if len(env.ctrl.aw_order) != 2 or cpu.w_bursts \
            or not (value(env.dut.probe_aw_held) >> cpu_index) & 1:
        env.fail(held_message)

    await bist_grants(env, "r", 2000, label, low=500, reason=reason)
    tm.w_rate = 1.0
    await env.drain()
    env.finish(label)


@cocotb.test()
async def share_limit_worder_held(dut):
    """A CPU write head at its ID limit, whose earlier write waits for W behind a TM
    write that TM holds back, does not starve BIST reads.

    The TM write is a 2-beat WRAP burst, which goes to the controller whole and
    is granted with its first W beat, so it heads the write order owing its
    second beat."""
    env = await start_share(dut, 73)

    # 62 CPU writes of one ID, their B kept back past the measurement. The 63rd
    # queues its beat behind TM, the 64th waits at the ID limit.
    await worder_held_case(
        env, "share_limit_worder_held",
        [burst(4, address(0, 3000 + k), 0) for k in range(62)], 300,
        "CPU writes not all at the controller",
        [burst(4, address(0, 3100), 0), burst(4, address(0, 3101), 0)],
        "CPU write head not held at its ID limit with its W beat in the port",
        "with the ID-limited head's W behind held back W")


@cocotb.test()
async def share_local_worder_held(dut):
    """A refused CPU write behind a full local responder, whose slot waits for a
    write held behind a TM write that TM holds back, does not starve BIST reads.

    The TM write is a 2-beat WRAP burst, which goes to the controller whole and
    is granted with its first W beat, so it heads the write order owing its
    second beat."""
    env = await start_share(dut, 74)

    # A slow CPU write and three refused writes of its ID behind it. A write of
    # the ID whose beat waits behind TM fills the responder's last slot with
    # the next refused write, and a third waits for a slot.
    slow_writes = [burst(5, address(0, 3000), 0)]
    slow_writes += [burst(5, address(1, 10 + k), 0) for k in range(3)]
    await worder_held_case(
        env, "share_local_worder_held", slow_writes, 100,
        "slow CPU write not at the controller",
        [burst(5, address(0, 3001), 0), burst(5, address(1, 13), 0), burst(5, address(1, 14), 0)],
        "refused CPU write not held behind a full local responder",
        "with the refused head's responder behind held back W")


@cocotb.test()
async def bucket_wait_bound(dut):
    """Wait bound with the BIST saturating at share 255/256 and 32/256."""
    env = Env(dut, seed=38)
    await env.start(windows=[None, Window(1, 0, 1000), None, None], weights=(4, 1))
    env.ctrl.latency = (4, 20)
    env.ctrl.ready_rate.update({"ar": 0.7, "aw": 0.7, "w": 0.9})
    rng = random.Random(77)

    def generator(kind):
        return burst(rng.randrange(16), address(0, env.unique_row()), rng.choice([0, 3, 7]))
    for master in env.masters:
        master.generator = generator
    env.bist.target = (1, 0, 1000)
    env.bist.rate = 1.0
    for share in [255, 32]:
        env.share = share
        for weights in [(4, 1), (1, 4), (4, 4)]:
            dut.cfg_weight_tm.value = weights[0]
            dut.cfg_weight_cpu.value = weights[1]
            await env.run(1500)
        granted = len(env.bist.granted)
        dut._log.info("bucket_wait_bound: share %d, %d BIST grants so far", share, granted)
    await env.drain()
    for channel in ["ar", "aw"]:
        for port in range(2):
            if (channel, port) not in env.wait_max:
                env.fail(f"no {channel.upper()} wait measured on {PORTS[port]}")
    env.finish("bucket_wait_bound")


@cocotb.test()
async def window_moves(dut):
    """Windows moved, shrunk, removed and added under mission and BIST traffic."""
    env = Env(dut, seed=39)
    await env.start(windows=[Window(0, 100, 199), Window(0, 500, 520), None, None])
    env.ctrl.latency = (10, 80)
    rng = random.Random(13)

    # Bursts of rows 0 to 400 with no two of one address in flight. Rows 500
    # to 520 stay in window 1, so the BIST always has a place to run.
    def mission(kind):
        addr = address(0, rng.randint(0, 400), rng.randrange(4) * 16)
        if addr in env.inflight:
            return None
        env.inflight.add(addr)
        return burst(rng.randrange(16), addr, rng.choice([0, 3, 7, 15]))
    for master in env.masters:
        master.generator = mission
        master.ready_rate = 0.8
    env.bist.target = (0, 500, 520)
    env.engine_auto = True
    layouts = [
        [Window(0, 100, 199), Window(0, 500, 520), None, None],
        [Window(0, 150, 249), Window(0, 500, 520), Window(0, 0, 20), None],
        [None, Window(0, 500, 520), Window(0, 0, 40), Window(0, 300, 301)],
        [Window(0, 120, 130), Window(0, 500, 520), None, Window(0, 300, 380)],
        [None, Window(0, 500, 520), None, None],
    ]
    # A commit held back by a hold is let through by stopping the BIST
    for round_index in range(12):
        env.bist.rate = 0.3
        env.commit(layouts[(round_index + 1) % len(layouts)])
        for wait in range(3000):
            await env.step()
            if not env.committing():
                break
            if wait == 200:
                env.bist.rate = 0.0
        await env.run(rng.randint(30, 200))
    await env.drain()
    okay = sum(m.results[OKAY] for m in env.masters)
    refused = sum(m.results[DECERR] for m in env.masters)
    dut._log.info("window_moves: %d commits applied, %d bursts forwarded, %d refused",
                  len(env.commits), okay, refused)
    if len(env.commits) != 12 or okay < 100 or refused < 50:
        env.fail(f"{len(env.commits)} commits, {okay} forwarded, {refused} refused")
    if env.fatal:
        env.fail(f"fatal raised: {env.fatal[:3]}")
    env.finish("window_moves")


@cocotb.test()
async def hold_after_soft_reset(dut):
    """A removed window stays closed after a soft reset until the old BIST writes return."""
    env = Env(dut, seed=40)
    await env.start(windows=[Window(2, 0, 63), None, None, None])
    env.ctrl.latency = (300, 400)
    env.bist.target = (2, 0, 63)
    env.bist.read_only = False
    env.bist.rate = 0.6
    env.engine_idle = 0
    await env.run(80)
    in_flight = len(env.bist.writes)
    env.bist.rate = 0.0
    await env.step()
    env.soft_reset = 1
    await env.step()
    env.bist.forget()
    env.engine_idle = 1
    env.commit([None, None, None, None])
    await env.run(5)
    if value(dut.windows_closed) != 1:
        env.fail("removed window not held with BIST writes in flight")
    early = burst(9, address(2, 10, 64), 3)
    env.masters[0].writes_planned.append(early)
    await env.run(60)
    if early.get("resps") != [DECERR]:
        env.fail(f"mission write to the held rows answered {early.get('resps')}")
    for _ in range(2000):
        await env.step()
        if not value(dut.windows_closed):
            break
    if env.ctrl.bist_outstanding():
        env.fail("held window released with BIST writes at the controller")
    late = burst(9, address(2, 11, 64), 3)
    env.masters[0].writes_planned.append(late)
    await env.drain()
    if late.get("resps") != [OKAY]:
        env.fail(f"mission write after the release answered {late.get('resps')}")
    dut._log.info("hold_after_soft_reset: %d BIST writes in flight at the soft reset",
                  in_flight)
    if in_flight < 5:
        env.fail(f"only {in_flight} BIST writes in flight")
    env.finish("hold_after_soft_reset")


async def commit_now(env, windows):
    env.commit(windows)
    while env.committing():
        await env.step()


@cocotb.test()
async def hold_per_window(dut):
    """Held slots released one by one as their windows leave the busy mask."""
    env = Env(dut, seed=41)
    await env.start(windows=[Window(0, 100, 199), Window(0, 500, 599), None, None])
    env.ctrl.latency = (150, 250)
    env.engine_idle = 0
    env.windows_busy = 0b10
    env.bist.target = (0, 500, 549)
    env.bist.read_only = False
    env.bist.rate = 0.4
    await env.run(40)

    # Window 0 not busy: its old version closes for exactly one cycle
    await commit_now(env, [Window(0, 100, 149), Window(0, 500, 549), None, None])
    seen = []
    for _ in range(4):
        await env.step()
        seen.append(value(dut.windows_closed))
    if seen[:2] != [0b11, 0b10]:
        env.fail(f"windows_closed after the commit {[f'{m:04b}' for m in seen]}, "
                 f"expected 0011 then 0010")

    # Window 1 busy: its old rows stay refused until the mask clears
    probe = burst(3, address(0, 590), 0)
    env.masters[0].reads_planned.append(probe)
    await env.run(200)
    if value(dut.windows_closed) != 0b10:
        env.fail(f"windows_closed {value(dut.windows_closed):04b} with window 1 busy")
    if probe.get("resps") != [DECERR]:
        env.fail(f"mission read of busy held rows answered {probe.get('resps')}")
    if not env.bist.outstanding():
        env.fail("no BIST request in flight while window 1 is busy")
    env.windows_busy = 0
    await env.run(3)
    if value(dut.windows_closed) != 0:
        env.fail(f"windows_closed {value(dut.windows_closed):04b} after the mask cleared")
    after = burst(3, address(0, 591), 0)
    env.masters[0].reads_planned.append(after)
    await env.run(400)
    if after.get("resps") != [OKAY]:
        env.fail(f"mission read after the release answered {after.get('resps')}")

    # A soft reset keeps every hold until the old BIST IDs are retired
    env.windows_busy = 0b11
    await commit_now(env, [Window(0, 100, 120), Window(0, 500, 520), None, None])
    await env.run(3)
    if value(dut.windows_closed) != 0b11:
        env.fail(f"windows_closed {value(dut.windows_closed):04b} after the second commit")
    env.bist.rate = 0.0
    await env.step()
    if not env.ctrl.bist_outstanding():
        env.fail("no BIST request at the controller at the soft reset")
    env.soft_reset = 1
    await env.run(2)
    env.bist.forget()
    env.windows_busy = 0
    env.engine_idle = 1
    await env.step()
    cycles = 0
    while value(dut.soft_reset_busy) and cycles < 2000:
        if value(dut.windows_closed) != 0b11:
            env.fail(f"windows_closed {value(dut.windows_closed):04b} during the soft reset")
            break
        await env.step()
        cycles += 1
    await env.run(3)
    if value(dut.windows_closed) != 0:
        env.fail("holds not released after the soft reset ended")
    dut._log.info("hold_per_window: soft reset busy for %d cycles", cycles)
    if cycles < 20:
        env.fail(f"soft reset busy for only {cycles} cycles")
    await env.drain()
    if env.fatal:
        env.fail(f"fatal raised: {env.fatal}")
    env.finish("hold_per_window")


@cocotb.test()
async def bist_back_to_back(dut):
    """One BIST channel granted on consecutive cycles online while tokens last."""
    env = Env(dut, seed=44)
    env.share = 255
    await env.start(windows=[None, Window(1, 0, 1000), None, None])
    env.ctrl.latency = (10, 40)
    env.bist.target = (1, 0, 1000)
    env.bist.rate = 1.0
    for channel, read_only in [("r", True), ("b", False)]:
        env.bist.read_only = read_only
        await env.run(300)
        start = env.cycle
        await env.run(2000)
        rate = bist_accepted(env, channel, start, env.cycle) / 2000
        dut._log.info("bist_back_to_back: %s BIST grants per cycle: %.3f",
                      "AR" if read_only else "AW", rate)
        if rate < 0.9:
            env.fail(f"BIST {'AR' if read_only else 'AW'} at {rate:.3f} grants a cycle")
        env.bist.rate = 0.0
        await env.run(100)
        env.bist.rate = 1.0
    await env.drain()
    if env.fatal:
        env.fail(f"fatal raised: {env.fatal}")
    env.finish("bist_back_to_back")


@cocotb.test()
async def stage_commit_remap(dut):
    """BIST requests taken into the stage on and before the activation edge keep their window."""
    env = Env(dut, seed=45)
    await env.start(windows=[Window(0, 100, 199), Window(1, 0, 1000), None, None])
    env.ctrl.latency = (20, 40)

    # A request taken on the activation edge of a set that moves its window
    loaded = {}

    def present():
        loaded["cycle"] = env.cycle
        env.bist.planned.append(("read", address(0, 150, 1)))
    env.on_announce = present
    await commit_now(env, [Window(0, 300, 399), Window(1, 0, 1000), None, None])
    env.on_announce = None
    await env.run(40)
    taken = [c for kind, a, c in env.bist.granted if a == address(0, 150, 1)]
    if taken != [loaded.get("cycle", -2) + 1]:
        env.fail(f"request taken in cycle {taken}, the commit was announced in "
                 f"{loaded.get('cycle')}")
    if not env.bist_sent(address(0, 150, 1)):
        env.fail("request taken on the activation edge not granted")
    await env.run(100)

    # A request waiting in the stage across the activation edge
    env.ctrl.ready_rate["ar"] = 0.0
    waiting = [address(1, 20 + k) for k in range(2)] + [address(1, 500)]
    env.bist.planned += [("read", a) for a in waiting]
    await env.run(20)
    if len(env.bist.reads) != 3 or env.bist_sent(address(1, 500)):
        env.fail(f"{len(env.bist.reads)} BIST reads taken before the commit, expected 3")
    await commit_now(env, [Window(0, 300, 399), Window(1, 400, 600), None, None])
    await env.run(5)
    env.ctrl.ready_rate["ar"] = 1.0
    await env.run(60)
    for addr in waiting:
        if not env.bist_sent(addr):
            env.fail(f"BIST read 0x{addr:x} not granted after the commit")
    await env.drain()
    if env.fatal:
        env.fail(f"fatal raised: {env.fatal}")
    env.finish("stage_commit_remap")


@cocotb.test()
async def stage_outside(dut):
    """A head outside the BIST set stops the BIST with a request queued behind it."""
    env = Env(dut, seed=46)
    await env.start(windows=[None, Window(1, 0, 1000), None, None])
    env.ctrl.latency = (20, 40)
    env.ctrl.ready_rate["ar"] = 0.0
    inside = [address(1, 10), address(1, 11)]
    outside = address(2, 10)
    behind = address(1, 12)
    env.bist.planned += [("read", a) for a in inside + [outside, behind]]
    await env.run(30)
    if len(env.bist.reads) != 4:
        env.fail(f"{len(env.bist.reads)} BIST reads taken, expected 4")
    if env.outside_events != 1 or [code for _, code in env.fatal] != [ERR_OUTSIDE]:
        env.fail(f"outside head: {env.outside_events} events, fatal {env.fatal}")
    env.ctrl.ready_rate["ar"] = 1.0
    await env.run(200)
    for addr in inside:
        if not env.bist_sent(addr):
            env.fail(f"BIST read 0x{addr:x} granted before the outside head not sent")
    for addr in [outside, behind]:
        if env.bist_sent(addr):
            env.fail(f"BIST read 0x{addr:x} sent after the outside head")
    if env.ctrl.bist_outstanding() or not value(dut.bist_outstanding):
        env.fail("stage entries not counted as presented")
    env.soft_reset = 1
    await env.run(2)
    env.bist.forget()
    await env.run(10)
    if value(dut.bist_outstanding):
        env.fail("BIST still presented after the soft reset")
    env.fatal = []
    env.outside_events = 0
    env.bist.planned.append(("read", address(1, 13)))
    await env.run(60)
    if not env.bist_sent(address(1, 13)) or env.fatal:
        env.fail("BIST read after the soft reset not served")
    await env.drain()
    env.finish("stage_outside")


@cocotb.test()
async def stage_soft_reset_full(dut):
    """Soft reset with the stage full: its requests are dropped, a push in the pulse cycle is refused."""
    env = Env(dut, seed=47)
    await env.start(windows=[None, Window(1, 0, 1000), None, None])
    env.ctrl.latency = (20, 40)
    env.ctrl.ready_rate["ar"] = 0.0
    reads = [address(1, 30 + k) for k in range(5)]
    env.bist.planned += [("read", a) for a in reads]
    await env.run(30)
    if len(env.bist.reads) != 4 or env.bist.ar_current is None:
        env.fail(f"{len(env.bist.reads)} BIST reads taken with the stage full, expected 4")
    if value(dut.bist_ar_ready):
        env.fail("stage ready while full")
    env.ctrl.ready_rate["ar"] = 1.0

    # The fifth read is offered in the pulse cycle, when the stage drains too
    env.soft_reset = 1
    await env.step()
    await env.step()
    if len(env.bist.reads) != 4 or env.bist.ar_current is None:
        env.fail("stage took a request in the soft reset cycle")
    env.bist.forget()
    cycles = 0
    await env.step()
    while value(dut.soft_reset_busy) and cycles < 1000:
        await env.step()
        cycles += 1
    await env.run(20)
    sent = [a for a in reads if env.bist_sent(a)]
    if sent != reads[:2]:
        env.fail(f"controller took {[hex(a) for a in sent]}, expected the two granted reads")
    if value(dut.bist_outstanding) or value(dut.stray_count):
        env.fail("BIST presented or stray responses after the soft reset")
    env.bist.planned.append(("read", address(1, 40)))
    await env.run(60)
    if not env.bist_sent(address(1, 40)):
        env.fail("BIST read after the soft reset not served")
    await env.drain()
    env.finish("stage_soft_reset_full")
