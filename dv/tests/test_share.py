# =============================================================================
# test_share.py : ow_share unit tests against a reordering controller
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, with_timeout

OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3
FIXED = 0
INCR = 1
WRAP = 2

MODE_OFFLINE = 0
MODE_ONLINE = 1
MODE_DIAG = 2

SRC_BIST = 0
SRC_TM = 1
SRC_CPU = 2
PORTS = ("tm_axi", "cpu_axi")
PORT_SOURCE = (SRC_TM, SRC_CPU)

READ_IDS = 128
WRITE_IDS = 64
WAIT_BOUND = 12
ERR_STRAY = 7
WATCHDOG_NS = 5000
FRAGMENT_BEATS = 1

RESET_LOW = [
    "tm_axi_awready", "tm_axi_wready", "tm_axi_arready", "tm_axi_bvalid", "tm_axi_rvalid",
    "cpu_axi_awready", "cpu_axi_wready", "cpu_axi_arready", "cpu_axi_bvalid", "cpu_axi_rvalid",
    "ddr_axi_awvalid", "ddr_axi_wvalid", "ddr_axi_arvalid", "ddr_axi_bready", "ddr_axi_rready",
    "bist_ar_ready", "bist_aw_ready", "bist_w_ready", "bist_r_valid", "bist_b_valid",
]


def value(signal):
    return int(signal.value)


def read_data(addr, beat):
    return random.Random(addr * 257 + beat).getrandbits(512)


def read_check(addr, beat):
    return random.Random(addr * 263 + beat + 1).getrandbits(64)


def write_data(addr, beat):
    return random.Random(addr * 269 + beat + 2).getrandbits(512)


class TestFailure(Exception):
    pass


def fragments(request):
    """Fragments of a mission burst as the controller must see them.

    An unlocked INCR burst of more than one beat is cut into one-beat
    fragments. Fragment k after the first starts at the burst address aligned
    down to the beat size plus k beats.
    """
    beats = request["len"] + 1
    if request["burst"] != INCR or request.get("lock") or beats <= FRAGMENT_BEATS:
        return [{"addr": request["addr"], "len": request["len"], "first": 0, "index": 0,
                 "last": True}]
    size = 1 << request["size"]
    aligned = request["addr"] & ~(size - 1)
    pieces = []
    for index, first in enumerate(range(0, beats, FRAGMENT_BEATS)):
        count = min(FRAGMENT_BEATS, beats - first)
        addr = request["addr"] if index == 0 else aligned + first * size
        pieces.append({"addr": addr, "len": count - 1, "first": first, "index": index,
                       "last": first + count == beats})
    return pieces


def fragment_of_beat(request, beat):
    for piece in request["fragments"]:
        if piece["first"] <= beat <= piece["first"] + piece["len"]:
            return piece
    raise ValueError(f"beat {beat} outside the burst")


# -----------------------------------------------------------------------------
# Mission master
# -----------------------------------------------------------------------------
class Master:
    """Drives one mission port and checks its responses in AXI same-ID order."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.prefix = PORTS[index]
        self.source = PORT_SOURCE[index]
        self.rng = random.Random(env.seed * 31 + index)
        self.sig = {}
        for name in ["awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst",
                     "awlock", "awcache", "awprot", "awqos", "wvalid", "wready", "wdata",
                     "wstrb", "wlast", "bvalid", "bready", "bid", "bresp", "arvalid",
                     "arready", "arid", "araddr", "arlen", "arsize", "arburst", "arlock",
                     "arcache", "arprot", "arqos", "rvalid", "rready", "rid", "rdata",
                     "rresp", "rlast"]:
            self.sig[name] = getattr(env.dut, f"{self.prefix}_{name}")
        self.read_rate = 0.0
        self.write_rate = 0.0
        self.ids = list(range(16))
        self.w_delay = 0
        self.short = False
        self.burst_types = [FIXED, INCR, INCR, WRAP]
        self.ready_rate = 0.8
        self.w_rate = 0.9
        self.read_script = []
        self.write_script = []
        self.aw_lag = 0
        self.reset()

    def reset(self):
        self.ar_current = None
        self.aw_current = None
        self.w_bursts = []
        self.w_beat = 0
        self.w_current = None
        self.reads = {}
        self.writes = {}
        self.r_beat = {}
        self.w_done = 0
        self.write_index = 0
        self.outstanding = 0
        self.results = {"okay": 0, "slverr": 0, "mixed": 0}
        self.aw_driven = False
        self.bursts_done = []
        self.last_r = None
        self.interleaved = 0  # local and controller beats of two IDs, mid-burst

    def idle(self):
        for name in ["awvalid", "wvalid", "arvalid", "bready", "rready"]:
            self.sig[name].value = 0

    def new_request(self):
        burst = self.rng.choice(self.burst_types)
        draw = self.rng.random()
        if self.short:
            length = self.rng.choice([0, 0, 1]) if burst != WRAP else 1
        elif burst == WRAP:
            length = self.rng.choice([1, 3, 7, 15])
        elif draw < 0.6:
            length = self.rng.randrange(0, 4)
        elif draw < 0.9:
            length = self.rng.randrange(4, 16)
        else:
            length = self.rng.randrange(16, 64)
        size = self.rng.randrange(0, 7)
        offset = self.rng.randrange(0, 8) << size
        if offset + ((length + 1) << size) > 4096:
            offset = 0
        addr = self.env.unique_address() | offset
        return {
            "id": self.rng.choice(self.ids), "addr": addr, "len": length, "size": size,
            "burst": burst, "lock": self.rng.randrange(2), "cache": self.rng.randrange(16),
            "prot": self.rng.randrange(8), "qos": self.rng.randrange(16),
        }

    def start_write(self, cycle, request=None):
        self.aw_current = request if request is not None else self.new_request()
        self.aw_current["index"] = self.write_index
        self.aw_current["aw_start"] = cycle + self.aw_lag
        self.write_index += 1
        if not self.w_delay:
            self.aw_current["w_start"] = cycle + self.rng.randrange(0, 4)
            self.w_bursts.append(self.aw_current)

    def accepted(self, request):
        request["fragments"] = fragments(request)
        request["granted"] = 0
        for piece in request["fragments"]:
            self.env.requests[piece["addr"]] = (self.source, request, piece)

    def drive_request(self, channel, request):
        prefix = channel
        if request is None:
            self.sig[prefix + "valid"].value = 0
            return
        self.sig[prefix + "valid"].value = 1
        for field in ["id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos"]:
            self.sig[prefix + field].value = request[field]

    # Handshakes seen at the edge that just passed
    def sample(self, cycle):
        if self.ar_current is not None and value(self.sig["arready"]):
            request = self.ar_current
            self.reads.setdefault(request["id"], []).append(request)
            self.accepted(request)
            self.ar_current = None
            self.outstanding += 1
        if self.aw_current is not None and self.aw_driven and value(self.sig["awready"]):
            request = self.aw_current
            self.writes.setdefault(request["id"], []).append(request)
            self.accepted(request)
            if self.w_delay:
                request["w_start"] = cycle + self.w_delay
                self.w_bursts.append(request)
            self.aw_current = None
            self.outstanding += 1
        if self.w_current is not None and value(self.sig["wready"]):
            burst = self.w_bursts[0]
            self.w_beat += 1
            if self.w_beat > burst["len"]:
                self.w_bursts.pop(0)
                self.w_beat = 0
                self.w_done += 1
            self.w_current = None
        if value(self.sig["rvalid"]) and self.r_ready:
            self.check_r()
        if value(self.sig["bvalid"]) and self.b_ready:
            self.check_b()

    def check_r(self):
        ident = value(self.sig["rid"])
        queue = self.reads.get(ident)
        if not queue:
            self.env.fail(f"{self.prefix} R for ID {ident} with no read outstanding")
            return
        request = queue[0]
        beat = self.r_beat.get(ident, 0)
        piece = fragment_of_beat(request, beat)
        forwarded = piece["addr"] in self.env.forwarded
        if self.last_r is not None and self.last_r[0] != ident \
                and self.last_r[1] != forwarded and self.r_beat.get(self.last_r[0]):
            self.interleaved += 1
        resp = value(self.sig["rresp"])
        last = value(self.sig["rlast"])
        if forwarded:
            expected = read_data(piece["addr"], beat - piece["first"])
            if resp != self.env.resp.get(piece["addr"], OKAY) \
                    or value(self.sig["rdata"]) != expected:
                self.env.fail(f"{self.prefix} R ID {ident} beat {beat} of 0x{request['addr']:x} "
                              f"resp {resp} or data differs from the controller's")
        elif resp != SLVERR or value(self.sig["rdata"]) != 0:
            self.env.fail(f"{self.prefix} R ID {ident} beat {beat} of refused read resp {resp}")
        if last != (beat == request["len"]):
            self.env.fail(f"{self.prefix} R ID {ident} rlast {last} on beat {beat} of "
                          f"len {request['len']}")
        self.last_r = (ident, forwarded)
        request.setdefault("beat_forwarded", []).append(forwarded)
        if last:
            queue.pop(0)
            self.r_beat[ident] = 0
            self.outstanding -= 1
            self.count_result(request, request["beat_forwarded"])
        else:
            self.r_beat[ident] = beat + 1

    def check_b(self):
        ident = value(self.sig["bid"])
        queue = self.writes.get(ident)
        if not queue:
            self.env.fail(f"{self.prefix} B for ID {ident} with no write outstanding")
            return
        request = queue.pop(0)
        states = [piece["addr"] in self.env.forwarded for piece in request["fragments"]]
        expected = max(self.env.resp.get(piece["addr"], OKAY) if state else SLVERR
                       for piece, state in zip(request["fragments"], states))
        resp = value(self.sig["bresp"])
        if resp != expected:
            self.env.fail(f"{self.prefix} B ID {ident} of 0x{request['addr']:x} resp {resp}, "
                          f"expected {expected} from fragments forwarded {states}")
        if self.w_done <= request["index"]:
            self.env.fail(f"{self.prefix} B ID {ident} before its last W beat")
        self.outstanding -= 1
        self.count_result(request, states)

    def count_result(self, request, states):
        if all(states):
            self.results["okay"] += 1
        elif any(states):
            self.results["mixed"] += 1
        else:
            self.results["slverr"] += 1
        self.bursts_done.append((request, list(states)))

    def drive(self, cycle):
        if self.ar_current is None and self.read_script:
            self.ar_current = self.read_script.pop(0)
        elif self.ar_current is None and self.rng.random() < self.read_rate:
            self.ar_current = self.new_request()
        self.drive_request("ar", self.ar_current)
        if self.aw_current is None and self.write_script:
            self.start_write(cycle, self.write_script.pop(0))
        elif self.aw_current is None and self.rng.random() < self.write_rate:
            self.start_write(cycle)
        self.aw_driven = self.aw_current is not None \
            and (self.aw_driven or cycle >= self.aw_current["aw_start"])
        self.drive_request("aw", self.aw_current if self.aw_driven else None)

        # W may lead its AW, or follow it by w_delay cycles when that is set
        if self.w_current is None and self.w_bursts:
            burst = self.w_bursts[0]
            if cycle >= burst["w_start"] and self.rng.random() < self.w_rate:
                last = int(self.w_beat == burst["len"])
                self.w_current = (write_data(burst["addr"], self.w_beat),
                                  burst.setdefault("strb", self.rng.getrandbits(64)), last)
        if self.w_current is None:
            self.sig["wvalid"].value = 0
        else:
            self.sig["wvalid"].value = 1
            self.sig["wdata"].value = self.w_current[0]
            self.sig["wstrb"].value = self.w_current[1]
            self.sig["wlast"].value = self.w_current[2]
        self.r_ready = int(self.rng.random() < self.ready_rate)
        self.b_ready = int(self.rng.random() < self.ready_rate)
        self.sig["rready"].value = self.r_ready
        self.sig["bready"].value = self.b_ready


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
        self.reset()

    def reset(self):
        self.free_reads = list(range(READ_IDS))
        self.free_writes = list(range(WRITE_IDS))
        self.reads = {}
        self.writes = {}
        self.ar_current = None
        self.aw_current = None
        self.returned = 0

    def idle(self):
        self.dut.bist_ar_valid.value = 0
        self.dut.bist_aw_valid.value = 0
        self.dut.bist_w_valid.value = 0
        self.dut.bist_r_ready.value = 1
        self.dut.bist_b_ready.value = 1

    def forget(self):
        self.reset()

    def sample(self):
        dut = self.dut
        if self.ar_current is not None and value(dut.bist_ar_ready):
            ident, addr = self.ar_current
            self.reads[ident] = addr
            self.env.requests[addr] = (SRC_BIST, {"id": ident, "addr": addr}, None)
            self.ar_current = None
        aw_ready = value(dut.bist_aw_ready)
        if aw_ready != value(dut.bist_w_ready):
            self.env.fail("BIST AW and W ready differ")
        if self.aw_current is not None and aw_ready:
            ident, addr, data, check = self.aw_current
            self.writes[ident] = addr
            self.env.requests[addr] = (SRC_BIST, {"id": ident, "addr": addr, "data": data,
                                                  "check": check}, None)
            self.aw_current = None
        if value(dut.bist_r_valid):
            ident = value(dut.bist_r_id)
            if ident not in self.reads:
                self.env.fail(f"BIST R for ID {ident} not outstanding")
            else:
                addr = self.reads.pop(ident)
                if value(dut.bist_r_data) != read_data(addr, 0) \
                        or value(dut.bist_r_check) != read_check(addr, 0) \
                        or value(dut.bist_r_resp) != OKAY or value(dut.bist_r_last) != 1:
                    self.env.fail(f"BIST R ID {ident} data, check, resp or last differs")
                self.free_reads.append(ident)
                self.returned += 1
        if value(dut.bist_b_valid):
            ident = value(dut.bist_b_id)
            if ident not in self.writes:
                self.env.fail(f"BIST B for ID {ident} not outstanding")
            else:
                self.writes.pop(ident)
                self.free_writes.append(ident)
                self.returned += 1

    def drive(self):
        dut = self.dut
        reads = self.read_only is not False
        writes = self.read_only is not True
        if reads and self.ar_current is None and self.free_reads \
                and self.rng.random() < self.rate:
            ident = self.free_reads.pop(self.rng.randrange(len(self.free_reads)))
            self.ar_current = (ident, self.env.unique_address())
        if writes and self.aw_current is None and self.free_writes \
                and self.rng.random() < self.rate:
            ident = self.free_writes.pop(self.rng.randrange(len(self.free_writes)))
            self.aw_current = (ident, self.env.unique_address(), self.rng.getrandbits(512),
                               self.rng.getrandbits(64))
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
            dut.bist_w_data.value = self.aw_current[2]
            dut.bist_w_check.value = self.aw_current[3]
        dut.bist_r_ready.value = 1
        dut.bist_b_ready.value = 1

    def outstanding(self):
        return len(self.reads) + len(self.writes)


# -----------------------------------------------------------------------------
# Controller
# -----------------------------------------------------------------------------
class Controller:
    """Reorders across IDs, interleaves read beats and stalls every channel."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(env.seed * 41 + 7)
        self.ready_rate = {"ar": 0.7, "aw": 0.7, "w": 0.8}
        self.latency = (4, 40)
        self.write_latency = None
        self.response_rate = 0.8
        self.resp_choices = [OKAY]
        self.reset()

    def reset(self):
        self.reads = {}
        self.writes = {}
        self.aw_waiting = []
        self.w_bursts = []
        self.w_beats = []
        self.r_current = None
        self.b_current = None
        self.strays = []
        self.outstanding_mission = 0
        self.outstanding_bist = 0
        self.accepted = {"read": 0, "write": 0}
        self.accepted_by_source = [0, 0, 0, 0]
        self.w_beat_count = 0
        self.ready = {"ar": 0, "aw": 0, "w": 0}

    def idle(self):
        dut = self.dut
        for name in ["arready", "awready", "wready", "rvalid", "bvalid"]:
            getattr(dut, "ddr_axi_" + name).value = 0

    def check_request(self, kind, ident, fields):
        source = ident >> 7
        local = ident & 0x7F
        addr = fields["addr"]
        if addr not in self.env.requests:
            if not self.env.foreign_masters:
                self.env.fail(f"controller {kind} for unknown address 0x{addr:x}")
            self.env.forwarded.add(addr)
            return None
        origin, request, piece = self.env.requests[addr]
        if origin != source:
            self.env.fail(f"controller {kind} 0x{addr:x} source {source}, sent by {origin}")
        if source == SRC_BIST:
            expected = {"len": 0, "size": 6, "burst": INCR, "lock": 0, "cache": 0, "prot": 0,
                        "qos": 0, "user": 1}
            if local != request["id"]:
                self.env.fail(f"controller {kind} BIST ID {local}, expected {request['id']}")
        else:
            expected = dict(request)
            expected["len"] = piece["len"]
            expected["user"] = 0
            if local != request["id"]:
                self.env.fail(f"controller {kind} local ID {local}, expected {request['id']}")
            if piece["index"] < request["granted"]:
                self.env.fail(f"controller {kind} fragment {piece['index']} of 0x"
                              f"{request['addr']:x} after fragment {request['granted'] - 1}")
            request["granted"] = piece["index"] + 1
        for field, seen in fields.items():
            if field != "addr" and seen != expected[field]:
                self.env.fail(f"controller {kind} 0x{addr:x} field {field} {seen}, "
                              f"expected {expected[field]}")
        self.env.forwarded.add(addr)
        return request

    def request_fields(self, channel):
        dut = self.dut
        fields = {}
        for field in ["addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "user"]:
            fields[field] = value(getattr(dut, f"ddr_axi_{channel}{field}"))
        return value(getattr(dut, f"ddr_axi_{channel}id")), fields

    def sample(self, cycle):
        dut = self.dut
        if self.ready["ar"] and value(dut.ddr_axi_arvalid):
            ident, fields = self.request_fields("ar")
            self.check_request("AR", ident, fields)
            self.accepted["read"] += 1
            self.accepted_by_source[ident >> 7] += 1
            resp = self.choose_resp(ident, fields["addr"])
            self.reads.setdefault(ident, []).append(
                {"addr": fields["addr"], "len": fields["len"], "beat": 0, "resp": resp,
                 "due": cycle + self.rng.randint(*self.latency)})
            self.count(ident, 1)
        if self.ready["aw"] and value(dut.ddr_axi_awvalid):
            ident, fields = self.request_fields("aw")
            self.check_request("AW", ident, fields)
            self.accepted["write"] += 1
            self.accepted_by_source[ident >> 7] += 1
            self.aw_waiting.append({"id": ident, "addr": fields["addr"], "len": fields["len"],
                                    "resp": self.choose_resp(ident, fields["addr"])})
            self.count(ident, 1)
        if self.ready["w"] and value(dut.ddr_axi_wvalid):
            self.w_beat_count += 1
            self.w_beats.append((value(dut.ddr_axi_wdata), value(dut.ddr_axi_wstrb),
                                 value(dut.ddr_axi_wlast), value(dut.ddr_axi_wuser)))
            if self.w_beats[-1][2]:
                self.w_bursts.append(self.w_beats)
                self.w_beats = []
        while self.aw_waiting and self.w_bursts:
            self.complete_write(self.aw_waiting.pop(0), self.w_bursts.pop(0), cycle)
        if self.r_current is not None and value(dut.ddr_axi_rready):
            self.r_done()
        if self.b_current is not None and value(dut.ddr_axi_bready):
            self.b_done()

    def choose_resp(self, ident, addr):
        if ident >> 7 == SRC_BIST:
            return OKAY
        resp = self.rng.choice(self.resp_choices)
        self.env.resp[addr] = resp
        return resp

    def count(self, ident, step):
        if ident >> 7 == SRC_BIST:
            self.outstanding_bist += step
        else:
            self.outstanding_mission += step

    def complete_write(self, write, beats, cycle):
        addr = write["addr"]
        origin, request, piece = self.env.requests.get(addr, (None, None, None))
        if len(beats) != write["len"] + 1:
            self.env.fail(f"controller W burst of 0x{addr:x} has {len(beats)} beats, "
                          f"AW len {write['len']}")
        for beat, (data, strb, last, user) in enumerate(beats):
            if origin == SRC_BIST:
                expected = (request["data"], (1 << 64) - 1, 1, request["check"])
            elif origin is not None:
                expected = (write_data(request["addr"], piece["first"] + beat), request["strb"],
                            int(beat == write["len"]), 0)
            elif self.env.foreign_masters:
                expected = (data, strb, int(beat == write["len"]), 0)
            else:
                expected = None
            if (data, strb, last, user) != expected:
                self.env.fail(f"controller W beat {beat} of 0x{addr:x} differs")
                break
        self.writes.setdefault(write["id"], []).append(
            {"addr": addr, "resp": write["resp"],
             "due": cycle + self.rng.randint(*(self.write_latency or self.latency))})

    def r_done(self):
        ident, entry = self.r_current
        self.r_current = None
        if entry is None:
            return
        if entry["beat"] == entry["len"]:
            self.reads[ident].pop(0)
            if not self.reads[ident]:
                del self.reads[ident]
            self.count(ident, -1)
        else:
            entry["beat"] += 1

    def b_done(self):
        ident, entry = self.b_current
        self.b_current = None
        if entry is None:
            return
        self.writes[ident].pop(0)
        if not self.writes[ident]:
            del self.writes[ident]
        self.count(ident, -1)

    def inject(self, channel, ident):
        self.strays.append((channel, ident))

    def drive(self, cycle):
        dut = self.dut
        for channel in ["ar", "aw", "w"]:
            self.ready[channel] = int(self.rng.random() < self.ready_rate[channel])
        dut.ddr_axi_arready.value = self.ready["ar"]
        dut.ddr_axi_awready.value = self.ready["aw"]
        dut.ddr_axi_wready.value = self.ready["w"]

        # Read beats: any ID whose oldest burst is due, beat by beat
        if self.r_current is None and self.strays and self.strays[0][0] == "r":
            self.r_current = (self.strays.pop(0)[1], None)
        if self.r_current is None and self.rng.random() < self.response_rate:
            due = [i for i, q in self.reads.items() if q[0]["due"] <= cycle]
            if due:
                ident = self.rng.choice(due)
                self.r_current = (ident, self.reads[ident][0])
        if self.r_current is None:
            dut.ddr_axi_rvalid.value = 0
        else:
            ident, entry = self.r_current
            dut.ddr_axi_rvalid.value = 1
            dut.ddr_axi_rid.value = ident
            if entry is None:
                dut.ddr_axi_rdata.value = 0
                dut.ddr_axi_ruser.value = 0
                dut.ddr_axi_rresp.value = OKAY
                dut.ddr_axi_rlast.value = 1
            else:
                dut.ddr_axi_rdata.value = read_data(entry["addr"], entry["beat"])
                dut.ddr_axi_ruser.value = read_check(entry["addr"], entry["beat"])
                dut.ddr_axi_rresp.value = entry["resp"]
                dut.ddr_axi_rlast.value = int(entry["beat"] == entry["len"])

        if self.b_current is None and self.strays and self.strays[0][0] == "b":
            self.b_current = (self.strays.pop(0)[1], None)
        if self.b_current is None and self.rng.random() < self.response_rate:
            due = [i for i, q in self.writes.items() if q[0]["due"] <= cycle]
            if due:
                ident = self.rng.choice(due)
                self.b_current = (ident, self.writes[ident][0])
        if self.b_current is None:
            dut.ddr_axi_bvalid.value = 0
        else:
            dut.ddr_axi_bvalid.value = 1
            dut.ddr_axi_bid.value = self.b_current[0]
            entry = self.b_current[1]
            dut.ddr_axi_bresp.value = OKAY if entry is None else entry["resp"]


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
        self.requests = {}
        self.forwarded = set()
        self.resp = {}
        self.next_page = 1
        self.masters = [Master(self, 0), Master(self, 1)]
        self.bist = Bist(self)
        self.ctrl = Controller(self)
        self.mode = MODE_ONLINE
        self.modes = [MODE_ONLINE, MODE_ONLINE]
        self.held = {}
        self.run_active = 0
        self.soft_reset = 0
        self.waits = {}
        self.wait_max = {}
        self.stray_events = 0
        self.fatal_events = 0
        self.drained_checked = 0
        self.foreign_masters = False

    def fail(self, message):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, message)
        self.errors.append(message)

    def unique_address(self):
        self.next_page += 1
        return (self.next_page << 12) & ((1 << 40) - 1)

    async def start(self, weights=(1, 1)):
        dut = self.dut
        self.modes = [self.mode, self.mode]
        cocotb.start_soon(Clock(dut.clk, 3125, unit="ps", period_high=1562).start())
        dut.cfg_mode.value = self.mode
        dut.cfg_weight_tm.value = weights[0]
        dut.cfg_weight_cpu.value = weights[1]
        dut.cfg_share.value = 32
        dut.windows_driven.value = 0
        dut.run_start.value = 0
        dut.run_active.value = 0
        dut.soft_reset.value = 0
        for master in self.masters:
            master.idle()
            master.r_ready = 0
            master.b_ready = 0
        self.bist.idle()
        self.ctrl.idle()
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def set_weights(self, tm, cpu):
        self.dut.cfg_weight_tm.value = tm
        self.dut.cfg_weight_cpu.value = cpu

    # Waiting heads count the cycles that the bound counts
    def measure_waits(self):
        dut = self.dut
        offline = self.modes[-1] == MODE_OFFLINE
        counted = {
            "ar": value(dut.ddr_axi_arready) or offline,
            "aw": (value(dut.ddr_axi_awready) and value(dut.probe_worder_room)) or offline,
            "aw_any_room": value(dut.ddr_axi_awready) or offline,
        }
        for channel in ["ar", "aw", "aw_any_room"]:
            probe = channel[:2]
            waiting = value(getattr(dut, f"probe_{probe}_waiting"))
            granted = value(getattr(dut, f"probe_{probe}_grant"))
            held = value(getattr(dut, f"probe_{probe}_held"))
            for port in range(2):
                key = (channel, port)
                if (held >> port) & 1 and channel == probe:
                    self.held[key] = self.held.get(key, 0) + 1
                if not (waiting >> port) & 1:
                    self.waits[key] = 0
                    continue
                if (granted >> port) & 1:
                    self.wait_max[key] = max(self.wait_max.get(key, 0), self.waits.get(key, 0))
                    self.waits[key] = 0
                elif counted[channel]:
                    self.waits[key] = self.waits.get(key, 0) + 1

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        for master in self.active_masters():
            master.sample(self.cycle)
        self.bist.sample()
        self.ctrl.sample(self.cycle)
        self.measure_waits()
        if value(dut.ev_stray):
            self.stray_events += 1
        if value(dut.run_fatal):
            self.fatal_events += 1
            if value(dut.run_fatal_code) != ERR_STRAY:
                self.fail(f"fatal code {value(dut.run_fatal_code)}")
        if value(dut.run_mission_drained):
            self.drained_checked += 1
            if self.modes[-2] != MODE_OFFLINE:
                self.fail("mission_drained high outside offline mode")
            if self.ctrl.outstanding_mission or self.mission_requests_at_controller():
                self.fail("mission_drained high with mission transactions at the controller")
        for name in ["violation_count", "ev_violation", "ev_outside", "drain_busy",
                     "windows_closed"]:
            if value(getattr(dut, name)):
                self.fail(f"{name} is not zero")
        dut.soft_reset.value = self.soft_reset
        self.soft_reset = 0
        dut.cfg_mode.value = self.mode
        self.modes = [self.modes[-1], self.mode]
        dut.run_active.value = self.run_active
        for master in self.active_masters():
            master.drive(self.cycle)
        self.bist.drive()
        self.ctrl.drive(self.cycle)

    def active_masters(self):
        return [] if self.foreign_masters else self.masters

    def mission_requests_at_controller(self):
        dut = self.dut
        for channel in ["ar", "aw"]:
            if value(getattr(dut, f"ddr_axi_{channel}valid")) \
                    and value(getattr(dut, f"ddr_axi_{channel}id")) >> 7 != SRC_BIST:
                return True
        return False

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def stop_traffic(self):
        for master in self.masters:
            master.read_rate = 0.0
            master.write_rate = 0.0
        self.bist.rate = 0.0

    async def drain(self, limit=20000):
        self.stop_traffic()
        for _ in range(limit):
            await self.step()
            busy = any(m.outstanding or m.ar_current or m.aw_current or m.w_bursts
                       for m in self.masters)
            if not busy and not self.bist.outstanding() and not self.bist.ar_current \
                    and not self.bist.aw_current and not self.ctrl.outstanding_bist \
                    and not self.ctrl.outstanding_mission:
                await self.run(20)
                return
        state = [(m.prefix, m.outstanding, m.ar_current is not None, m.aw_current is not None,
                  len(m.w_bursts), {k: len(v) for k, v in m.reads.items() if v},
                  {k: len(v) for k, v in m.writes.items() if v}) for m in self.masters]
        self.fail(f"traffic did not drain: masters {state}, BIST {self.bist.outstanding()}, "
                  f"controller reads {self.ctrl.reads} writes {self.ctrl.writes} "
                  f"aw {len(self.ctrl.aw_waiting)} w {len(self.ctrl.w_bursts)}")

    def check_fragments(self):
        """Every fragment of a fully forwarded burst reached the controller."""
        for master in self.active_masters():
            for request, states in master.bursts_done:
                if all(states) and request["granted"] != len(request["fragments"]):
                    self.fail(f"{master.prefix} burst 0x{request['addr']:x} reached the "
                              f"controller as {request['granted']} of "
                              f"{len(request['fragments'])} fragments")

    def finish(self, label):
        self.check_fragments()
        for key, worst in sorted(self.wait_max.items()):
            if key[0] not in ("ar", "aw"):
                continue
            self.dut._log.info("%s: longest %s wait of %s port: %d counted cycles", label,
                               key[0].upper(), PORTS[key[1]], worst)
            if self.held.get(key):
                self.dut._log.info("%s: %s head of %s held for %d cycles by a full local "
                                   "queue or its ID limit", label, key[0].upper(),
                                   PORTS[key[1]], self.held[key])
            if worst > WAIT_BOUND:
                self.fail(f"{key[0].upper()} wait of {PORTS[key[1]]} {worst} > {WAIT_BOUND}")
        for index, master in enumerate(self.masters):
            self.dut._log.info("%s: %s responses %s", label, PORTS[index], master.results)
        if self.errors:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")


# -----------------------------------------------------------------------------
# Hold-back reference model
# -----------------------------------------------------------------------------
CHANNELS = ("ar", "aw")
HOLD_LIMIT = 11
DEADLINE = 10
GRANT_BY = 12
PORT_WAIT_BOUND = 12
TOKEN = 256
ID_LIMIT = 63
LOCAL_ANSWERS = 4
BIST_STAGE_SLOTS = 2
CONTROLLER_SLOTS = 2
WORDER_DEPTH = 16
WEIGHT_CHANGES = 300
MODE_NAMES = {MODE_OFFLINE: "offline", MODE_ONLINE: "online", MODE_DIAG: "diagnostic"}


def either(first, second):
    """Either of two conditions, None standing for one that cannot be seen."""
    if first or second:
        return True
    if first is None or second is None:
        return None
    return False


def grants_ahead(balance, port, weights):
    """Grants of the other port before the balance crosses to this port's side."""
    if port == 0 and balance > 0:
        return -(-balance // weights[0])
    if port == 1 and balance <= 0:
        return -(-(1 - balance) // weights[1])
    return 0


class HoldBackChannel:
    def __init__(self):
        self.queue = [deque(), deque()]
        self.last_grant = [None, None]
        self.counted = [1, 1]
        self.in_stage = [0, 0]
        self.port_wait = [1, 1]
        self.balance = 0
        self.bist_stage = 0
        self.granted = deque()
        self.stage_used = 0
        self.port_busy = False
        self.last_take = None
        self.local_grants = [0, 0]
        self.local_last = [0, 0]
        self.answers = [0, 0]
        self.merging = [0, 0]
        self.bursts = [{}, {}]
        self.read_beat = [{}, {}]
        self.outstanding = [{}, {}]
        self.run = 0


class HoldBack:
    """Reference arbiter for the BIST hold-back rule, fed from the unit's ports."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.active = False
        self.all_figures = {}
        self.figures = None

    def start(self, mode, phase, weights):
        self.mode = mode
        self.weights = tuple(weights)
        self.channels = {channel: HoldBackChannel() for channel in CHANNELS}
        self.write_beats = [[], []]
        self.write_base = [0, 0]
        self.write_order = deque()
        self.previous = None
        self.active = True
        self.figures = self.all_figures.setdefault((mode, phase), {
            "run": {channel: 0 for channel in CHANNELS},
            "wait": {(channel, port): 0 for channel in CHANNELS for port in range(2)},
            "port_wait": {(channel, port): 0 for channel in CHANNELS for port in range(2)},
            "moved": {channel: 0 for channel in CHANNELS},
            "bist_grants": 0, "grants_past_head": 0, "refusals_judged": 0, "held_back": 0,
            "held_by_ahead": 0, "held_by_port_wait": 0, "turns_judged": 0, "probe_decided": 0,
            "heads_held": 0, "deadline_grants": 0,
            "worder_full": 0, "worder_peak": 0, "weight_changes": 0, "cycles": 0,
        })

    def stop(self):
        self.active = False

    # Port and probe values of the cycle that just ended
    def capture(self):
        dut = self.dut
        now = {"cycle": self.env.cycle, "worder_room": value(dut.probe_worder_room),
               "level": value(dut.probe_bucket_level),
               "weights": (value(dut.cfg_weight_tm), value(dut.cfg_weight_cpu)),
               "w_offered": value(dut.ddr_axi_wvalid),
               "w_taken": value(dut.ddr_axi_wvalid) and value(dut.ddr_axi_wready)}
        for channel in CHANNELS:
            now[channel] = {
                "bist_valid": value(getattr(dut, f"bist_{channel}_valid")),
                "bist_ready": value(getattr(dut, f"bist_{channel}_ready")),
                "valid": value(getattr(dut, f"ddr_axi_{channel}valid")),
                "ready": value(getattr(dut, f"ddr_axi_{channel}ready")),
                "source": value(getattr(dut, f"ddr_axi_{channel}id")) >> 7,
                "grant": value(getattr(dut, f"probe_{channel}_grant")),
                "forward": value(getattr(dut, f"probe_{channel}_forward")),
                "waiting": value(getattr(dut, f"probe_{channel}_waiting")),
                "held": value(getattr(dut, f"probe_{channel}_held")),
            }
        now["ports"] = []
        for master in self.env.masters:
            sig = master.sig
            port = {"w": value(sig["wvalid"]) and value(sig["wready"])}
            for channel in CHANNELS:
                port[channel] = None
                if value(sig[channel + "valid"]) and value(sig[channel + "ready"]):
                    port[channel] = {field: value(sig[channel + field]) for field in
                                     ["id", "addr", "len", "size", "burst", "lock"]}
            port["r"] = None
            if value(sig["rvalid"]) and value(sig["rready"]):
                port["r"] = (value(sig["rid"]), value(sig["rlast"]))
            port["b"] = value(sig["bid"]) if value(sig["bvalid"]) and value(sig["bready"]) \
                else None
            now["ports"].append(port)
        return now

    # A cycle is judged once the next one shows whether the BIST was granted
    def observe(self):
        if not self.active:
            return
        now = self.capture()
        if self.previous is not None:
            self.judge(self.previous, now)
        self.previous = now

    def judge(self, now, after):
        self.figures["cycles"] += 1
        answered = {channel: [0, 0] for channel in CHANNELS}
        for port, signals in enumerate(now["ports"]):
            state = self.channels["ar"]
            if signals["r"] is not None:
                ident = signals["r"][0]
                bursts = state.bursts[port].get(ident)
                if bursts:
                    beat = state.read_beat[port].get(ident, 0)
                    answered["ar"][port] = int(beat + 1 in bursts[0]["ends"])
            bursts = self.channels["aw"].bursts[port].get(signals["b"])
            if bursts:
                answered["aw"][port] = len(bursts[0]["ends"])

        for channel in CHANNELS:
            state = self.channels[channel]
            bist, staged = self.bist_grant(state, channel, now, after)
            heads = [self.head(state, channel, port, now, answered[channel][port])
                     for port in range(2)]
            granted = [(now[channel]["grant"] >> port) & 1 for port in range(2)]
            self.check_rule(state, channel, now, heads, granted, bist, staged)
            self.follow_port_waits(state, channel, now, heads)
            self.take_grants(state, channel, now, heads, granted, bist)
        self.take_handshakes(now, answered)
        if now["weights"] != self.weights:
            self.change_weights(now["weights"])

    # -------------------------------------------------------------------------
    # BIST request stage
    # -------------------------------------------------------------------------
    # With a request offered in every cycle the two-slot stage refills at once,
    # so its ready is high exactly in the cycle after a grant.
    def bist_grant(self, state, channel, now, after):
        signals = now[channel]
        cycle = now["cycle"]
        staged = state.bist_stage
        if signals["bist_valid"] and signals["bist_ready"] != int(staged < BIST_STAGE_SLOTS):
            self.env.fail(f"BIST {channel.upper()} ready {signals['bist_ready']} with "
                          f"{staged} requests in its stage in cycle {cycle}")
        pushed = signals["bist_valid"] and signals["bist_ready"]
        if staged == 0:
            granted = 0
        elif staged + pushed == BIST_STAGE_SLOTS and after[channel]["bist_valid"]:
            granted = after[channel]["bist_ready"]
        else:
            self.env.fail(f"BIST {channel.upper()} grant of cycle {cycle} cannot be read, "
                          "no request offered")
            granted = 0
        state.bist_stage = staged + pushed - granted
        return granted, staged

    # -------------------------------------------------------------------------
    # Mission heads
    # -------------------------------------------------------------------------
    def head(self, state, channel, port, now, answered):
        cycle = now["cycle"]
        signals = now[channel]
        fragment = state.queue[port][0] if state.queue[port] else None
        start = None
        if fragment is not None:
            start = fragment["handshake"] + 2
            if state.last_grant[port] is not None:
                start = max(start, state.last_grant[port] + 1)
            if channel == "aw":
                beats = self.write_beats[port]
                first = fragment["first_beat"]
                start = max(start, beats[first] + 1) if first < len(beats) else None
        present = start is not None and cycle >= start
        seen = bool(((signals["waiting"] | signals["held"]) >> port) & 1)
        if present != seen:
            self.env.fail(f"{channel.upper()} head of {PORTS[port]} in cycle {cycle}: model "
                          f"{'present' if present else 'absent'}, unit "
                          f"{'present' if seen else 'absent'}")
        if not present:
            return None

        # Outstanding limit and full local responder, open in a boundary cycle
        others = state.outstanding[port].get(fragment["id"], 0) - 1
        at_limit = False if others < ID_LIMIT else None
        full = False
        if self.mode == MODE_OFFLINE:
            most = state.local_grants[port] - state.answers[port]
            least = most - state.local_last[port] - answered - state.merging[port]
            full = True if least >= LOCAL_ANSWERS else (False if most < LOCAL_ANSWERS else None)
        blocked = either(at_limit, full)
        probe = bool((signals["waiting"] >> port) & 1)
        if blocked is None:
            eligible = probe
            self.figures["probe_decided"] += 1
        else:
            eligible = not blocked
            if eligible != probe:
                self.env.fail(f"{channel.upper()} head of {PORTS[port]} in cycle {cycle}: model "
                              f"{'eligible' if eligible else 'held'}, unit "
                              f"{'eligible' if probe else 'held'}")

        if not eligible:
            self.figures["heads_held"] += 1
        return {"fragment": fragment, "eligible": eligible,
                "refused": self.mode == MODE_OFFLINE,
                "ahead": grants_ahead(state.balance, port, self.weights)}

    # -------------------------------------------------------------------------
    # Rule checks
    # -------------------------------------------------------------------------
    # Second sum of the hold-back rule, for a forwarded head with no fragment of
    # its port in the controller stage. An empty stage counts as one request.
    def port_sum(self, state, port, head):
        if self.mode == MODE_OFFLINE or state.in_stage[port]:
            return None
        return state.port_wait[port] + head["ahead"] + max(state.stage_used, 1)

    # First sum of the hold-back rule. A refused head reaches it a cycle early,
    # and is then at its deadline.
    def wait_limit(self, head):
        return DEADLINE if head["refused"] else HOLD_LIMIT

    def at_deadline(self, state, port, head):
        return head["refused"] and state.counted[port] + head["ahead"] >= DEADLINE

    def check_rule(self, state, channel, now, heads, granted, bist, staged):
        cycle = now["cycle"]
        label = channel.upper()
        figures = self.figures
        waiting = [port for port in range(2) if heads[port] and heads[port]["eligible"]]
        by_wait = [port for port in waiting
                   if state.counted[port] + heads[port]["ahead"] >= self.wait_limit(heads[port])]
        by_port = []
        for port in waiting:
            total = self.port_sum(state, port, heads[port])
            if total is not None and total >= HOLD_LIMIT:
                by_port.append(port)
        blocking = sorted(set(by_wait) | set(by_port))
        room = state.stage_used < CONTROLLER_SLOTS
        if channel == "aw":
            room = room and now["worder_room"]
        asks = [port in waiting and (heads[port]["refused"] or room) for port in range(2)]
        first = 0 if state.balance <= 0 else 1
        # A refused head at its deadline goes before the port that goes first,
        # unless that port's head blocks the BIST
        second = 1 - first
        overtakes = asks[second] and self.at_deadline(state, second, heads[second]) \
            and first not in blocking
        leader = second if overtakes else first

        # Write-order queue against the writes owing W beats. The unit can free a
        # slot before the controller takes the last beat, so more than 16 writes
        # may owe beats with room left, but only while a W beat is offered.
        if channel == "aw":
            owing = len(self.write_order)
            if not now["worder_room"] and owing < WORDER_DEPTH:
                self.env.fail(f"write-order queue full in cycle {cycle} with {owing} writes "
                              "owing W beats")
            if now["worder_room"] and owing >= WORDER_DEPTH and not now["w_offered"]:
                self.env.fail(f"write-order room in cycle {cycle} with {owing} writes owing "
                              "W beats and none offered to the controller")
            if not now["worder_room"]:
                figures["worder_full"] += 1
            figures["worder_peak"] = max(figures["worder_peak"], owing)

        # One grant a cycle, only with room, mission grants in the order of the balance
        if sum(granted) + bist > 1:
            self.env.fail(f"{label} granted {granted} and BIST {bist} in cycle {cycle}")
        if (bist or (any(granted) and self.mode != MODE_OFFLINE)) and not room:
            self.env.fail(f"{label} granted in cycle {cycle} with {state.stage_used} requests "
                          f"in the controller stage and write-order room {now['worder_room']}")
        if granted[1 - leader] and asks[leader]:
            if overtakes:
                self.env.fail(f"{label} granted {PORTS[first]} in cycle {cycle} at balance "
                              f"{state.balance}, where the refused {PORTS[second]} head is at "
                              f"its deadline with {state.counted[second]} counted cycles and "
                              f"{heads[second]['ahead']} grants ahead")
            else:
                self.env.fail(f"{label} granted {PORTS[1 - first]} in cycle {cycle} at balance "
                              f"{state.balance}, where {PORTS[first]} goes first and asks")
        if overtakes and granted[second] and asks[first]:
            figures["deadline_grants"] += 1
        if any(granted) and all(asks):
            figures["turns_judged"] += 1
        if not bist and not any(granted) and any(asks):
            self.env.fail(f"{label} granted nothing in cycle {cycle} with a mission head asking")

        # Every head passed by a BIST grant is below the limit
        if bist:
            figures["bist_grants"] += 1
            if waiting:
                figures["grants_past_head"] += 1
            for port in blocking:
                self.env.fail(f"BIST {label} granted in cycle {cycle} past the {PORTS[port]} "
                              f"head with {state.counted[port]} counted cycles, "
                              f"{state.port_wait[port]} cycles of wait to the controller "
                              f"port, {heads[port]['ahead']} grants ahead and "
                              f"{state.stage_used} requests in the controller stage")

        # No refusal while the BIST may be granted and no head blocks it
        may = staged > 0 and room
        # Below two tokens a BIST read that may go keeps the write out, so AW is
        # judged only with two.
        if self.mode != MODE_OFFLINE:
            may = may and now["level"] >= (TOKEN if channel == "ar" else 2 * TOKEN)
        if may and blocking:
            figures["held_back"] += 1
            if not by_wait:
                figures["held_by_port_wait"] += 1
            elif all(state.counted[port] < self.wait_limit(heads[port]) for port in by_wait):
                figures["held_by_ahead"] += 1
        elif may:
            figures["refusals_judged"] += 1
            if not bist:
                below = ", ".join(f"{PORTS[port]} {state.counted[port]} counted, "
                                  f"{state.port_wait[port]} to the controller port, "
                                  f"{state.in_stage[port]} in the stage and "
                                  f"{heads[port]['ahead']} ahead" for port in waiting)
                self.env.fail(f"BIST {label} refused in cycle {cycle} with "
                              f"{state.stage_used} requests in the controller stage, balance "
                              f"{state.balance}, heads: {below or 'none'}")

        # Runs of BIST grants past a waiting head
        if any(granted):
            state.run = 0
        if bist:
            state.run = state.run + 1 if waiting else 0
            figures["run"][channel] = max(figures["run"][channel], state.run)

    # -------------------------------------------------------------------------
    # Grants, balance and controller stage
    # -------------------------------------------------------------------------
    def take_grants(self, state, channel, now, heads, granted, bist):
        cycle = now["cycle"]
        label = channel.upper()
        signals = now[channel]
        figures = self.figures

        # Controller port order and timing of the grants before this cycle
        if signals["valid"] and not state.port_busy:
            if not state.granted:
                self.env.fail(f"{label} request at the controller in cycle {cycle} with no "
                              "grant before it")
            else:
                source, grant_cycle = state.granted.popleft()
                due = grant_cycle + 1
                if state.last_take is not None:
                    due = max(due, state.last_take + 1)
                if signals["source"] != source or cycle != due:
                    self.env.fail(f"{label} request of source {signals['source']} at the "
                                  f"controller in cycle {cycle}, expected source {source} in "
                                  f"cycle {due}")
        state.port_busy = signals["valid"] and not signals["ready"]
        if signals["valid"] and signals["ready"]:
            state.last_take = cycle
            state.stage_used -= 1
            if signals["source"] in PORT_SOURCE:
                taken = PORT_SOURCE.index(signals["source"])
                if not state.in_stage[taken]:
                    self.env.fail(f"{label} request of {PORTS[taken]} taken by the controller "
                                  f"in cycle {cycle} with none of that port in the stage")
                else:
                    state.in_stage[taken] -= 1
        if channel == "aw" and now["w_taken"]:
            if not self.write_order:
                self.env.fail(f"W beat at the controller in cycle {cycle} with no write granted")
            else:
                self.write_order[0][1] -= 1
                if not self.write_order[0][1]:
                    self.write_order.popleft()

        # Counted cycles of the heads left waiting
        forwarded = self.mode != MODE_OFFLINE
        counts = not forwarded or (signals["ready"] and (channel == "ar" or now["worder_room"]))
        first = 0 if state.balance <= 0 else 1
        for port in range(2):
            head = heads[port]
            state.local_last[port] = 0
            if not granted[port]:
                # A cycle with no head counts as the first of the next head's wait
                if head is None:
                    state.counted[port] = 1
                elif head["eligible"] and counts:
                    state.counted[port] += 1
                    if state.counted[port] == GRANT_BY:
                        self.env.fail(f"{label} head of {PORTS[port]} not granted by its "
                                      f"{GRANT_BY}th counted cycle, cycle {cycle}")
                continue
            if head is None:
                self.env.fail(f"{label} grant of {PORTS[port]} in cycle {cycle} with no head")
                continue
            key = (channel, port)
            figures["wait"][key] = max(figures["wait"][key], state.counted[port])
            state.queue[port].popleft()
            state.last_grant[port] = cycle
            state.counted[port] = 0

            if port == first:
                state.balance += self.weights[1] if port == 0 else -self.weights[0]
            if (signals["forward"] >> port) & 1 != forwarded:
                self.env.fail(f"{label} grant of {PORTS[port]} in cycle {cycle} "
                              f"{'not ' if forwarded else ''}forwarded in "
                              f"{MODE_NAMES[self.mode]} mode")
            if forwarded:
                state.granted.append((PORT_SOURCE[port], cycle))
                state.stage_used += 1
                state.in_stage[port] += 1
                if channel == "aw":
                    self.write_order.append([PORT_SOURCE[port], head["fragment"]["beats"]])
            else:
                state.local_grants[port] += 1
                state.local_last[port] = 1
                if channel == "aw" and not head["fragment"]["last"]:
                    state.merging[port] += 1
        if bist:
            state.granted.append((SRC_BIST, cycle))
            state.stage_used += 1
            if channel == "aw":
                self.write_order.append([SRC_BIST, 1])

    # Wait to the controller port of the oldest forwarded fragment of each port
    # not yet taken. It restarts from zero after each take, and from one when
    # the port had nothing waiting or in the stage in the cycle before.
    def follow_port_waits(self, state, channel, now, heads):
        if self.mode == MODE_OFFLINE:
            return
        signals = now[channel]
        cycle = now["cycle"]
        counts = int(bool(signals["ready"] and (channel == "ar" or now["worder_room"])))
        taken = None
        if signals["valid"] and signals["ready"] and signals["source"] in PORT_SOURCE:
            taken = PORT_SOURCE.index(signals["source"])
        for port in range(2):
            head = heads[port]
            if port == taken:
                total = state.port_wait[port] + counts
                key = (channel, port)
                self.figures["port_wait"][key] = max(self.figures["port_wait"][key], total)
                if total > PORT_WAIT_BOUND:
                    self.env.fail(f"{channel.upper()} fragment of {PORTS[port]} taken by the "
                                  f"controller in cycle {cycle} after {total} counted cycles "
                                  "of its wait to the controller port")
                state.port_wait[port] = 0
            elif state.in_stage[port]:
                state.port_wait[port] += counts
            elif head is not None:
                state.port_wait[port] += counts if head["eligible"] else 0
            else:
                state.port_wait[port] = 1

    # PORT_WEIGHT reaches the arbiter in the cycle after it changes. The cycle of
    # the change still runs on the weights before it, and the balance that its
    # grant leaves is what is set to 1 or 0.
    def change_weights(self, weights):
        self.figures["weight_changes"] += 1
        for channel in CHANNELS:
            state = self.channels[channel]
            if state.balance not in (0, 1):
                self.figures["moved"][channel] += 1
            state.balance = 1 if state.balance > 0 else 0
        self.weights = weights

    # -------------------------------------------------------------------------
    # Port handshakes
    # -------------------------------------------------------------------------
    def take_handshakes(self, now, answered):
        cycle = now["cycle"]
        for port, signals in enumerate(now["ports"]):
            if signals["w"]:
                self.write_beats[port].append(cycle)
            for channel, key in (("ar", "r"), ("aw", "b")):
                state = self.channels[channel]
                ident, last = signals[key], True
                if channel == "ar":
                    ident, last = signals[key] if signals[key] is not None else (None, False)
                if self.mode == MODE_OFFLINE:
                    state.answers[port] += answered[channel][port]
                    if channel == "aw" and answered[channel][port]:
                        state.merging[port] -= answered[channel][port] - 1
                if ident is not None and state.bursts[port].get(ident):
                    if channel == "ar":
                        state.read_beat[port][ident] = state.read_beat[port].get(ident, 0) + 1
                    if last:
                        burst = state.bursts[port][ident].popleft()
                        state.outstanding[port][ident] -= len(burst["ends"])
                        state.read_beat[port][ident] = 0
                request = signals[channel]
                if request is None:
                    continue
                pieces = fragments(request)
                for piece in pieces:
                    fragment = {"handshake": cycle, "id": request["id"],
                                "beats": piece["len"] + 1, "last": piece["last"]}
                    if channel == "aw":
                        fragment["first_beat"] = self.write_base[port] + piece["first"]
                    state.queue[port].append(fragment)
                if channel == "aw":
                    self.write_base[port] += request["len"] + 1
                ends = [piece["first"] + piece["len"] + 1 for piece in pieces]
                state.bursts[port].setdefault(request["id"], deque()).append({"ends": ends})
                state.outstanding[port][request["id"]] = \
                    state.outstanding[port].get(request["id"], 0) + len(pieces)

    def report(self, label):
        for (mode, phase), figures in sorted(self.all_figures.items()):
            name = f"{MODE_NAMES[mode]} {phase}"
            self.dut._log.info("%s: %s, %d cycles, %d BIST grants, %d of them past a waiting "
                               "head, %d cycles judged for refusal, %d held back (%d of them "
                               "by grants ahead, %d by the wait to the controller port alone), "
                               "%d mission grants judged for turn, %d head cycles held by the "
                               "ID limit or a full local responder, %d head cycles decided by "
                               "the probe", label, name, figures["cycles"],
                               figures["bist_grants"], figures["grants_past_head"],
                               figures["refusals_judged"], figures["held_back"],
                               figures["held_by_ahead"], figures["held_by_port_wait"],
                               figures["turns_judged"], figures["heads_held"],
                               figures["probe_decided"])
            self.dut._log.info("%s: %s, %d mission grants to a refused head at its deadline "
                               "ahead of the port that goes first", label, name,
                               figures["deadline_grants"])
            self.dut._log.info("%s: %s, write-order queue full in %d cycles, at most %d "
                               "writes owing W beats", label, name, figures["worder_full"],
                               figures["worder_peak"])
            if figures["weight_changes"]:
                self.dut._log.info("%s: %s, %d PORT_WEIGHT changes, balance set from "
                                   "outside 0 and 1 by %d on AR and %d on AW", label, name,
                                   figures["weight_changes"], figures["moved"]["ar"],
                                   figures["moved"]["aw"])
            for channel in CHANNELS:
                self.dut._log.info("%s: %s, longest run of BIST %s grants past a waiting "
                                   "head: %d", label, name, channel.upper(),
                                   figures["run"][channel])
                for port in range(2):
                    self.dut._log.info("%s: %s, longest %s wait of %s: %d counted cycles, "
                                       "%d to the controller port", label, name,
                                       channel.upper(), PORTS[port],
                                       figures["wait"][(channel, port)],
                                       figures["port_wait"][(channel, port)])


class HoldBackEnv(Env):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.model = HoldBack(self)

    def measure_waits(self):
        super().measure_waits()
        self.model.observe()

    # Block reset, so that each case starts with the balance cleared
    async def restart(self, mode, weights, share):
        dut = self.dut
        self.mode = mode
        self.modes = [mode, mode]
        self.run_active = int(mode == MODE_OFFLINE)
        dut.cfg_mode.value = mode
        dut.cfg_share.value = share
        dut.run_active.value = self.run_active
        self.set_weights(*weights)
        dut.rst_n.value = 0
        for master in self.masters:
            master.idle()
        self.bist.idle()
        self.ctrl.idle()
        for _ in range(4):
            await RisingEdge(dut.clk)
        for master in self.masters:
            master.reset()
        self.bist.reset()
        self.ctrl.reset()
        self.requests.clear()
        self.forwarded.clear()
        self.resp.clear()
        self.waits.clear()
        dut.rst_n.value = 1

    # Both ports and the BIST saturating, the model following from the first cycle
    async def saturate(self, mode, phase, weights, ready, write_ready):
        await self.restart(mode, weights, share=255)
        self.ctrl.ready_rate = {"ar": ready, "aw": ready, "w": write_ready}
        self.ctrl.latency = (4, 20)
        # Responses at full rate, so that the BIST keeps an ID free to offer
        self.ctrl.response_rate = 1.0
        for master in self.masters:
            master.read_rate = 1.0
            master.write_rate = 1.0
            master.short = True
            master.ready_rate = 1.0
        self.bist.rate = 1.0
        self.model.start(mode, phase, weights)

    async def settle(self):
        self.model.stop()
        await self.drain()


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def pass_through(dut):
    """Online traffic of every burst type and length with BIST traffic mixed in."""
    env = Env(dut, seed=11)
    await env.start(weights=(2, 3))
    for master in env.masters:
        master.read_rate = 0.05
        master.write_rate = 0.05
    env.bist.rate = 0.1
    await env.run(4000)
    await env.drain()
    for master in env.masters:
        if master.results["okay"] < 100 or master.results["slverr"]:
            env.fail(f"{master.prefix} results {master.results}")
    if env.stray_events or value(dut.stray_count):
        env.fail("stray responses counted without strays")
    env.finish("pass_through")


@cocotb.test()
async def offline_drain(dut):
    """Switch to offline with mission transactions in flight.

    The ports send FIXED and WRAP bursts only. These are not cut into
    fragments, so the controller returns several beats of one burst and a
    refused read gets a local answer of several beats, and the two must be
    seen interleaved at each port while the reads of the online phase drain.
    """
    env = Env(dut, seed=12)
    await env.start()
    env.ctrl.latency = (60, 120)
    for master in env.masters:
        master.read_rate = 0.08
        master.write_rate = 0.08
        master.burst_types = [FIXED, WRAP]
    await env.run(300)
    if env.ctrl.outstanding_mission == 0:
        env.fail("no mission transaction in flight at the mode switch")
    env.mode = MODE_OFFLINE
    await env.run(4)

    # Offline, the BIST waits for run_active
    env.bist.rate = 1.0
    for _ in range(100):
        await env.step()
        if value(dut.bist_ar_ready) or value(dut.bist_aw_ready):
            env.fail("BIST granted offline without run_active")
            break
    env.bist.rate = 0.0
    drained_at = None
    for _ in range(2000):
        await env.step()
        if value(dut.run_mission_drained):
            drained_at = env.cycle
            break
    if drained_at is None:
        env.fail("mission_drained never rose in offline mode")
    # BIST owns the channel once run_active is set, missions keep getting SLVERR
    env.run_active = 1
    env.bist.rate = 0.6
    await env.run(1000)

    # A BIST request still waiting when run_active drops would never be granted
    env.bist.rate = 0.0
    for _ in range(200):
        if env.bist.ar_current is None and env.bist.aw_current is None:
            break
        await env.step()
    env.run_active = 0
    await env.drain()
    if not env.bist.returned:
        env.fail("no BIST traffic in offline mode")
    for master in env.masters:
        if master.results["slverr"] < 20:
            env.fail(f"{master.prefix} saw only {master.results['slverr']} SLVERR")
    if env.drained_checked < 100:
        env.fail("mission_drained was hardly high")
    for master in env.masters:
        dut._log.info("offline_drain: %s local and controller R beats interleaved: %d",
                      master.prefix, master.interleaved)
        if not master.interleaved:
            env.fail(f"{master.prefix} never saw local and controller R beats interleaved")
    env.finish("offline_drain")


@cocotb.test()
async def mixed_errors_one_id(dut):
    """Local SLVERR and forwarded responses interleaved on one ID of each port."""
    env = Env(dut, seed=13)
    await env.start(weights=(4, 1))
    env.ctrl.latency = (20, 90)
    for master in env.masters:
        master.ids = [5]
        master.read_rate = 0.5
        master.write_rate = 0.5
        master.short = True
    for _ in range(40):
        if env.mode == MODE_OFFLINE:
            env.mode = env.rng.choice([MODE_ONLINE, MODE_DIAG])
        else:
            env.mode = MODE_OFFLINE
        await env.run(env.rng.randint(10, 60))
    env.mode = MODE_ONLINE
    await env.drain()
    for master in env.masters:
        if master.results["okay"] < 30 or master.results["slverr"] < 30:
            env.fail(f"{master.prefix} results {master.results}")
    env.finish("mixed_errors_one_id")


@cocotb.test()
async def stray_responses(dut):
    """Responses with unused sources or IDs not outstanding, on every source."""
    env = Env(dut, seed=14)
    await env.start()
    env.bist.rate = 0.2
    for master in env.masters:
        master.ids = [1, 2]
        master.read_rate = 0.2
        master.write_rate = 0.2
        master.short = True
    env.bist.free_reads.remove(127)
    env.bist.free_writes.remove(63)
    await env.run(200)

    # The first stray stops every BIST grant, so the BIST is drained first
    env.bist.rate = 0.0
    await env.drain()
    strays = [
        ("r", (SRC_BIST << 7) | 127), ("b", (SRC_BIST << 7) | 100),
        ("b", (SRC_BIST << 7) | 63), ("r", (SRC_TM << 7) | 9),
        ("b", (SRC_TM << 7) | 0x10 | 1), ("r", (SRC_CPU << 7) | 12),
        ("b", (SRC_CPU << 7) | 3), ("r", (3 << 7) | 1), ("b", (3 << 7) | 2),
    ]
    for channel, ident in strays:
        env.ctrl.inject(channel, ident)
        await env.run(30)
    await env.drain()
    if value(dut.stray_count) != len(strays):
        env.fail(f"stray_count {value(dut.stray_count)}, expected {len(strays)}")
    if env.stray_events != len(strays) or env.fatal_events != len(strays):
        env.fail(f"stray events {env.stray_events}, fatal pulses {env.fatal_events}")
    env.finish("stray_responses")


@cocotb.test()
async def bist_soft_reset(dut):
    """Soft reset with BIST reads and writes in flight under mission traffic."""
    env = Env(dut, seed=15)
    await env.start()
    dut.cfg_share.value = 255
    env.ctrl.latency = (40, 100)
    env.bist.rate = 0.7
    for master in env.masters:
        master.read_rate = 0.2
        master.write_rate = 0.2
        master.short = True
    await env.run(300)
    in_flight = env.bist.outstanding()
    if in_flight < 20:
        env.fail(f"only {in_flight} BIST IDs in flight before the soft reset")
    env.soft_reset = 1
    await env.step()
    env.bist.rate = 0.0
    await env.step()
    env.bist.forget()
    busy_cycles = 0
    for _ in range(3000):
        await env.step()
        busy = value(dut.soft_reset_busy)
        if busy:
            busy_cycles += 1
            if value(dut.bist_ar_ready) or value(dut.bist_aw_ready):
                env.fail("BIST port ready during soft reset busy")
        elif env.ctrl.outstanding_bist:
            env.fail("soft reset busy dropped with BIST responses outstanding")
            break
        else:
            break
        env.bist.rate = 0.7 if env.rng.random() < 0.5 else 0.0
    if busy_cycles < 10:
        env.fail(f"soft reset busy for only {busy_cycles} cycles")
    env.bist.rate = 0.5
    await env.run(600)
    await env.drain()
    if value(dut.stray_count):
        env.fail("responses after the soft reset counted as stray")
    for master in env.masters:
        if master.results["okay"] < 20:
            env.fail(f"{master.prefix} mission traffic stalled: {master.results}")
    env.finish("bist_soft_reset")


@cocotb.test()
async def block_reset(dut):
    """Block reset in mid-traffic, then a transfer on every port in the first cycle."""
    env = Env(dut, seed=16)
    await env.start()
    env.bist.rate = 0.5
    for master in env.masters:
        master.read_rate = 0.4
        master.write_rate = 0.4
        master.short = True
    await env.run(400)

    # The token bucket is empty after a reset, so the BIST can transfer in the
    # first cycle only offline with run_active. The reset is entered that way.
    env.mode = MODE_OFFLINE
    env.run_active = 1
    env.modes = [MODE_OFFLINE, MODE_OFFLINE]
    dut.cfg_mode.value = MODE_OFFLINE
    dut.run_active.value = 1
    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
        for name in RESET_LOW:
            if value(getattr(dut, name)):
                env.fail(f"{name} high during reset")
    for master in env.masters:
        master.reset()
    env.bist.reset()
    env.ctrl.reset()
    env.requests.clear()
    env.forwarded.clear()
    env.resp.clear()

    # First cycle after reset: requests on every input, responses offered
    for master in env.masters:
        request = master.new_request()
        master.ar_current = request
        master.drive_request("ar", request)
        master.start_write(env.cycle + 10)
        master.drive_request("aw", master.aw_current)
        master.aw_driven = True
        master.sig["wvalid"].value = 0
    env.bist.rate = 1.0
    env.bist.drive()
    env.ctrl.idle()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    for name in ["tm_axi_arready", "tm_axi_awready", "tm_axi_wready", "cpu_axi_arready",
                 "cpu_axi_awready", "cpu_axi_wready", "ddr_axi_rready", "ddr_axi_bready",
                 "bist_ar_ready", "bist_aw_ready", "bist_w_ready"]:
        if not value(getattr(dut, name)):
            env.fail(f"{name} low in the first cycle after reset")
    env.mode = MODE_ONLINE
    env.run_active = 0
    env.cycle += 1
    for master in env.masters:
        master.sample(env.cycle)
        master.read_rate = 0.4
        master.write_rate = 0.4
        master.short = True
    env.bist.sample()
    env.bist.rate = 0.5
    for master in env.masters:
        master.drive(env.cycle)
    env.bist.drive()
    env.ctrl.drive(env.cycle)
    await env.run(800)
    await env.drain()
    for master in env.masters:
        if master.results["okay"] < 20:
            env.fail(f"{master.prefix} traffic after reset: {master.results}")
    env.finish("block_reset")


@cocotb.test()
async def stray_into_reset(dut):
    """Block reset during a run of stray responses, then no stray event after it."""
    env = Env(dut, seed=24)
    await env.start()
    await env.run(20)

    # Back-to-back strays keep the stray event high when the reset comes
    for _ in range(12):
        env.ctrl.inject("r", (3 << 7) | 1)
    high = 0
    for _ in range(100):
        await env.step()
        high = high + 1 if value(dut.ev_stray) else 0
        if high == 3:
            break
    if high < 3:
        env.fail("no run of stray events before the reset")

    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    for master in env.masters:
        master.reset()
    env.bist.reset()
    env.ctrl.reset()
    env.ctrl.idle()
    dut.rst_n.value = 1

    # Reset values from the first cycle on
    events = env.stray_events
    fatals = env.fatal_events
    await env.run(40)
    if env.stray_events != events or env.fatal_events != fatals:
        env.fail(f"{env.stray_events - events} stray events and {env.fatal_events - fatals} "
                 "fatal pulses after the reset")
    if value(dut.stray_count) != 0:
        env.fail(f"stray_count {value(dut.stray_count)} after the reset")
    env.finish("stray_into_reset")


@cocotb.test()
async def delayed_write_data(dut):
    """Traffic manager holds W back after AW while the CPU writes."""
    env = Env(dut, seed=17)
    await env.start(weights=(4, 4))
    env.ctrl.ready_rate = {"ar": 0.9, "aw": 0.9, "w": 0.9}
    tm, cpu = env.masters
    tm.write_rate = 0.3
    tm.w_delay = 60
    tm.short = True
    cpu.short = True
    cpu.write_rate = 1.0
    cpu.read_rate = 0.5
    env.bist.rate = 0.8
    await env.run(2500)
    await env.drain()
    if ("aw", 1) not in env.wait_max:
        env.fail("no CPU AW wait measured")

    # Held-back W beats of the traffic manager must not fill the write-order
    # queue, so the CPU bound holds even counting cycles without queue room.
    worst = env.wait_max.get(("aw_any_room", 1), 0)
    dut._log.info("delayed_write_data: longest CPU AW wait with any queue state: %d", worst)
    if worst > WAIT_BOUND:
        env.fail(f"CPU AW waited {worst} cycles with the controller ready")
    env.finish("delayed_write_data")


@cocotb.test()
async def grant_wait_bound(dut):
    """Both ports and the BIST saturating, longest grant wait against the bound."""
    env = Env(dut, seed=18)
    await env.start(weights=(4, 1))
    env.ctrl.ready_rate = {"ar": 0.6, "aw": 0.6, "w": 0.9}
    env.ctrl.latency = (4, 20)
    for master in env.masters:
        master.read_rate = 1.0
        master.write_rate = 1.0
        master.short = True
        master.ready_rate = 1.0
    env.bist.rate = 1.0
    for weights in [(4, 1), (1, 4), (4, 4), (3, 2)]:
        env.set_weights(*weights)
        await env.run(800)
    await env.drain()
    for channel in ["ar", "aw"]:
        for port in range(2):
            if (channel, port) not in env.wait_max:
                env.fail(f"no {channel.upper()} wait measured on {PORTS[port]}")
    env.finish("grant_wait_bound")


@cocotb.test()
async def bist_streaming(dut):
    """Offline BIST reads, then writes, against a controller that is always ready."""
    env = Env(dut, seed=19)
    env.mode = MODE_OFFLINE
    await env.start()
    env.run_active = 1
    env.ctrl.ready_rate = {"ar": 1.0, "aw": 1.0, "w": 1.0}
    env.ctrl.latency = (80, 80)
    env.ctrl.write_latency = (40, 40)
    env.ctrl.response_rate = 1.0
    env.bist.rate = 1.0
    for channel in ["read", "write"]:
        env.bist.read_only = channel == "read"
        await env.run(200)
        before = dict(env.ctrl.accepted)
        await env.run(2000)
        rate = (env.ctrl.accepted[channel] - before[channel]) / 2000
        dut._log.info("bist_streaming: %s bursts accepted per cycle: %.3f", channel, rate)
        if rate < 0.9:
            env.fail(f"BIST {channel} rate {rate:.3f} below 0.9 bursts a cycle")
    env.run_active = 0
    await env.drain()
    env.finish("bist_streaming")


@cocotb.test()
async def axi_master_ports(dut):
    """cocotbext-axi masters on both mission ports, reads checked against the controller."""
    from cocotbext.axi import AxiBus, AxiMaster

    env = Env(dut, seed=20)
    await env.start()
    env.foreign_masters = True
    axi = [AxiMaster(AxiBus.from_prefix(dut, prefix), dut.clk, dut.rst_n, reset_active_level=False)
           for prefix in PORTS]

    async def clocked():
        while True:
            await env.step()

    ticker = cocotb.start_soon(clocked())
    checked = 0
    for index, port in enumerate(axi):
        for burst in range(4):
            addr = (0x100000 * (index + 1)) + burst * 0x1000
            length = 64 * (burst + 1)
            # Cycle watchdog: a lost response must fail the test, not hang it
            write = await with_timeout(port.write(addr, bytes(range(256)) * (length // 256 + 1)),
                                       WATCHDOG_NS, "ns")
            if write.resp != OKAY:
                env.fail(f"{PORTS[index]} write resp {write.resp}")
            read = await with_timeout(port.read(addr, length), WATCHDOG_NS, "ns")
            burst = {"addr": addr, "len": length // 64 - 1, "size": 6, "burst": INCR, "lock": 0}
            expected = b"".join(read_data(piece["addr"], beat).to_bytes(64, "little")
                                for piece in fragments(burst) for beat in range(piece["len"] + 1))
            if read.resp != OKAY or read.data != expected:
                env.fail(f"{PORTS[index]} read of 0x{addr:x} differs from the controller's data")
            checked += 1
    ticker.cancel()
    dut._log.info("axi_master_ports: %d writes and reads through cocotbext-axi", checked)
    if checked != 8:
        env.fail(f"only {checked} of 8 bursts checked")
    env.finish("axi_master_ports")


@cocotb.test()
async def grant_hold_back(dut):
    """BIST and mission grants against a reference of the arbitration rule, cycle by cycle.

    Offline, and online with no window at share 255, both ports saturate AR and
    AW with one- and two-beat bursts, the two-beat INCR bursts going out as two
    one-beat fragments, the BIST always offers a read and a write and the
    controller's ready toggles at random. Each mode runs four fixed weight
    pairs, then PORT_WEIGHT changed at random cycles, then the controller's W
    ready held low for long stretches so that the write-order queue fills. The
    model follows the heads, their counted cycles, the balance, the requests in
    the controller stage and each port's wait to the controller port from the
    ports and the grant probes. A head that arrives after a cycle in which its
    port had no head starts its counted wait at one, and one that arrives in
    the cycle after its port's grant starts at zero. A BIST grant past a head
    whose counted wait with its grants ahead reaches 11, or 10 for a refused
    head, or whose wait to the controller port with its grants ahead and the
    stage count reaches 11, fails, and so does a refusal of the BIST with no
    such head. A refused head at 10 is at its deadline and must be granted
    ahead of the port that goes first, unless that port's head blocks the
    BIST, and such a grant must leave the balance alone. The run must see at
    least one such grant. Every head must be granted by its twelfth counted
    cycle and every forwarded fragment taken by the controller within 12
    counted cycles of its wait to the controller port. The longest BIST run
    past a waiting head is reported for each mode and channel. The BIST grant is read from the BIST
    port, where the ready of the two-slot stage rises in the cycle after each
    grant, and is checked against the order and timing of the requests at the
    controller port.

    Not seen at the ports and taken from the probes instead: the write-order
    queue room, checked against the model's own count of writes owing W beats,
    the token level, and whether a head is held by its ID limit or a full
    local responder in a cycle in which an answer is taken or in which the
    answer of a refused write fragment before the last of its burst may
    already be merged.
    """
    env = HoldBackEnv(dut, seed=25)
    await env.start()
    rng = random.Random(env.seed * 43 + 11)
    cases = [((4, 4), 0.85, 0.9), ((1, 4), 0.6, 0.5), ((4, 1), 0.85, 0.3), ((2, 3), 0.6, 0.9)]
    pairs = [(tm, cpu) for tm in range(1, 5) for cpu in range(1, 5)]
    for mode in (MODE_OFFLINE, MODE_ONLINE):
        for weights, ready, write_ready in cases:
            await env.saturate(mode, "fixed", weights, ready, write_ready)
            await env.run(1500)
            await env.settle()

        # PORT_WEIGHT changes, some in consecutive cycles
        weights = (2, 3)
        await env.saturate(mode, "weights", weights, 0.75, 0.8)
        for _ in range(WEIGHT_CHANGES):
            await env.run(rng.randint(1, 3) if rng.random() < 0.25 else rng.randint(4, 24))
            weights = rng.choice([pair for pair in pairs if pair != weights])
            env.set_weights(*weights)
        await env.run(20)
        await env.settle()

        # Controller W ready low for long stretches
        await env.saturate(mode, "w_stalled", (3, 2), 0.6, 0.0)
        for _ in range(16):
            env.ctrl.ready_rate["w"] = 0.0
            await env.run(rng.randint(60, 200))
            env.ctrl.ready_rate["w"] = 0.9
            await env.run(rng.randint(10, 50))
        await env.settle()

    env.model.report("grant_hold_back")
    for (mode, phase), figures in env.model.all_figures.items():
        name = f"{MODE_NAMES[mode]} {phase}"
        if phase == "weights" and (figures["weight_changes"] != WEIGHT_CHANGES
                                   or not all(figures["moved"].values())):
            env.fail(f"{name}: {figures['weight_changes']} of {WEIGHT_CHANGES} weight changes "
                     f"seen, balance set from outside 0 and 1 {figures['moved']}")
        if phase == "w_stalled" and (not figures["worder_full"]
                                     or figures["worder_peak"] < WORDER_DEPTH):
            env.fail(f"{name}: write-order queue did not fill")
    for mode in (MODE_OFFLINE, MODE_ONLINE):
        phases = [figures for (phase_mode, _), figures in env.model.all_figures.items()
                  if phase_mode == mode]
        for channel in CHANNELS:
            run = max(figures["run"][channel] for figures in phases)
            dut._log.info("grant_hold_back: %s, longest run of BIST %s grants past a waiting "
                          "head: %d", MODE_NAMES[mode], channel.upper(), run)
            if run < 2:
                env.fail(f"{MODE_NAMES[mode]}: no two BIST {channel.upper()} grants in a row "
                         "past a waiting head")

    overtaken = sum(figures["deadline_grants"] for figures in env.model.all_figures.values())
    dut._log.info("grant_hold_back: %d grants to a refused head at its deadline ahead of the "
                  "port that goes first", overtaken)
    if not overtaken:
        env.fail("no refused head at its deadline was granted ahead of the port that goes first")

    # Online every head is forwarded, so the second sum must have held the BIST
    # back and every port must have had requests taken by the controller
    online = [figures for (mode, _), figures in env.model.all_figures.items()
              if mode == MODE_ONLINE]
    if not sum(figures["held_by_port_wait"] for figures in online):
        env.fail("online: the wait to the controller port never held the BIST back alone")
    for channel in CHANNELS:
        for port in range(2):
            worst = max(figures["port_wait"][(channel, port)] for figures in online)
            dut._log.info("grant_hold_back: online, longest %s wait of %s to the controller "
                          "port: %d counted cycles", channel.upper(), PORTS[port], worst)
            if not worst:
                env.fail(f"online: no {channel.upper()} request of {PORTS[port]} taken by "
                         "the controller")
    env.finish("grant_hold_back")
