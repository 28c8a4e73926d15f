# =============================================================================
# axi_checkers.py : mission port order, completion, wait and data checks
# =============================================================================

import random
from collections import defaultdict, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBurstType, AxiBus, AxiMaster

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
FIXED = 0
INCR = 1
WRAP = 2

OKAY = 0
SLVERR = 2
DECERR = 3

DATA_BYTES = 64
LOCAL_ID_BITS = 7
SOURCE_BIST = 0
SOURCE_TM = 1
SOURCE_CPU = 2
PORT_SOURCE = {"tm_axi": SOURCE_TM, "cpu_axi": SOURCE_CPU}

WAIT_BOUND = 12
WRITE_ORDER_DEPTH = 16
MODE_SETTLE = 2

ADDRESS_FIELDS = ("addr", "len", "size", "burst", "lock", "cache", "prot", "qos")


# -----------------------------------------------------------------------------
# Signal helpers
# -----------------------------------------------------------------------------
def sample(signal):
    """Integer value of a signal, or None when any bit is X or Z."""
    value = signal.value
    try:
        return int(value)
    except ValueError:
        return None


def split_downstream_id(value):
    return value >> LOCAL_ID_BITS, value & ((1 << LOCAL_ID_BITS) - 1)


# -----------------------------------------------------------------------------
# AXI burst arithmetic
# -----------------------------------------------------------------------------
def beat_addresses(addr, length, size, burst):
    """Start address of every beat of a burst, as AXI4 defines it."""
    nbytes = 1 << size
    beats = length + 1
    aligned = addr & ~(nbytes - 1)
    if burst == FIXED:
        return [addr] * beats
    if burst == WRAP:
        container = nbytes * beats
        lower = addr & ~(container - 1)
        return [lower + ((addr - lower + k * nbytes) % container) for k in range(beats)]
    return [addr] + [aligned + k * nbytes for k in range(1, beats)]


def beat_lanes(beat_addr, size):
    """Byte lanes of the data bus that a beat carries."""
    nbytes = 1 << size
    first = beat_addr % DATA_BYTES
    last = ((beat_addr & ~(nbytes - 1)) % DATA_BYTES) + nbytes
    return range(first, last)


# -----------------------------------------------------------------------------
# Transactions
# -----------------------------------------------------------------------------
@dataclass
class Request:
    port: str
    kind: str
    id: int
    addr: int
    len: int
    size: int
    burst: int
    lock: int = 0
    cache: int = 0
    prot: int = 0
    qos: int = 0
    user: int = 0
    cycle: int = 0
    serial: int = 0
    wdata: list = field(default_factory=list)
    rdata: list = field(default_factory=list)
    resp: list = field(default_factory=list)
    done_cycle: int = -1
    forwarded: object = None

    def fields(self):
        return tuple(getattr(self, name) for name in ADDRESS_FIELDS)


def read_request(port, bus, prefix, cycle):
    return Request(
        port=port,
        kind=prefix,
        id=sample(bus[prefix + "id"]),
        addr=sample(bus[prefix + "addr"]),
        len=sample(bus[prefix + "len"]),
        size=sample(bus[prefix + "size"]),
        burst=sample(bus[prefix + "burst"]),
        lock=sample(bus[prefix + "lock"]),
        cache=sample(bus[prefix + "cache"]),
        prot=sample(bus[prefix + "prot"]),
        qos=sample(bus[prefix + "qos"]),
        user=sample(bus[prefix + "user"]) if prefix + "user" in bus else 0,
        cycle=cycle,
    )


# -----------------------------------------------------------------------------
# Port sampler
# -----------------------------------------------------------------------------
class AxiPort:
    """Handshakes of one AXI port, sampled at each rising clock edge."""

    SIGNALS = (
        "awvalid awready awid awaddr awlen awsize awburst awlock awcache awprot awqos awuser "
        "wvalid wready wdata wstrb wlast wuser bvalid bready bid bresp "
        "arvalid arready arid araddr arlen arsize arburst arlock arcache arprot arqos aruser "
        "rvalid rready rid rdata rresp rlast ruser"
    ).split()

    def __init__(self, dut, prefix):
        self.name = prefix
        self.bus = {}
        for name in self.SIGNALS:
            handle = getattr(dut, f"{prefix}_{name}", None)
            if handle is not None:
                self.bus[name] = handle
        self.valid = {}
        self.ready = {}
        self.fire = {}

    def capture(self):
        for channel in ("aw", "w", "b", "ar", "r"):
            valid = sample(self.bus[channel + "valid"])
            ready = sample(self.bus[channel + "ready"])
            self.valid[channel] = valid
            self.ready[channel] = ready
            self.fire[channel] = valid == 1 and ready == 1


class Sampler:
    """Samples every registered port in one coroutine and calls the checkers."""

    def __init__(self, dut, clock, reset=None):
        self.dut = dut
        self.clock = clock
        self.reset = reset
        self.ports = {}
        self.checkers = []
        self.cycle = 0
        self.in_reset = False
        self.reset_cycle = False
        self.first_after_reset = False
        self.second_after_reset = False
        self.history = [1, 1, 1]
        self.errors = []
        self._task = None

    def port(self, prefix):
        if prefix not in self.ports:
            self.ports[prefix] = AxiPort(self.dut, prefix)
        return self.ports[prefix]

    def attach(self, checker):
        self.checkers.append(checker)
        return checker

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.errors.append(message)
        self.dut._log.error(message)

    async def _run(self):
        # history[0] is rst_n during the cycle that this edge closes, [1] and [2] the cycles before
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            level = 1 if self.reset is None else sample(self.reset)
            self.history = [level] + self.history[:2]
            self.reset_cycle = self.history[0] != 1
            self.first_after_reset = self.history[0] == 1 and self.history[1] != 1
            self.second_after_reset = self.history[0] == 1 and self.history[1] == 1 and self.history[2] != 1
            self.in_reset = self.reset_cycle
            for port in self.ports.values():
                port.capture()
            for checker in self.checkers:
                checker.on_cycle(self)


# -----------------------------------------------------------------------------
# Mission port order and completion
# -----------------------------------------------------------------------------
class MissionPortChecker:
    """Same-ID response order, one complete answer per request, and no stray."""

    def __init__(self, sampler, prefix):
        self.sampler = sampler
        self.port = sampler.port(prefix)
        self.name = prefix
        self.reads = defaultdict(deque)
        self.writes = defaultdict(deque)
        self.write_data_owner = deque()
        self.early_w = deque()
        self.completed = []
        self.serial = 0
        self.listeners = []
        self.interleaved = 0
        self.reordered = 0
        self.same_id_depth = 0

    def reset(self):
        self.reads.clear()
        self.writes.clear()
        self.write_data_owner.clear()
        self.early_w.clear()

    def outstanding(self):
        return sum(len(q) for q in self.reads.values()) + sum(len(q) for q in self.writes.values())

    def on_cycle(self, sampler):
        if sampler.in_reset:
            self.reset()
            return
        port = self.port
        bus = port.bus
        cycle = sampler.cycle

        # Requests
        if port.fire["ar"]:
            request = read_request(self.name, bus, "ar", cycle)
            request.serial = self._next_serial()
            self.reads[request.id].append(request)
            self.same_id_depth = max(self.same_id_depth, len(self.reads[request.id]))
            self._notify("request", request)
        if port.fire["aw"]:
            request = read_request(self.name, bus, "aw", cycle)
            request.serial = self._next_serial()
            self.writes[request.id].append(request)
            self.same_id_depth = max(self.same_id_depth, len(self.writes[request.id]))
            self.write_data_owner.append(request)
            while self.early_w and len(request.wdata) <= request.len:
                request.wdata.append(self.early_w.popleft())
            self._notify("request", request)

        # Write data, in AW order
        if port.fire["w"]:
            beat = (sample(bus["wdata"]), sample(bus["wstrb"]), sample(bus["wlast"]))
            owner = next((r for r in self.write_data_owner if len(r.wdata) <= r.len), None)
            if owner is None:
                self.early_w.append(beat)
            else:
                last_expected = len(owner.wdata) == owner.len
                if bool(beat[2]) != last_expected:
                    sampler.error(f"{self.name}: master wlast {beat[2]} on beat {len(owner.wdata)} of len {owner.len}")
                owner.wdata.append(beat)

        # Write responses
        if port.fire["b"]:
            bid = sample(bus["bid"])
            resp = sample(bus["bresp"])
            queue = self.writes.get(bid)
            if not queue:
                sampler.error(f"{self.name}: B with ID {bid} and no write outstanding")
            else:
                if any(q and q[0].serial < queue[0].serial for q in self.writes.values()):
                    self.reordered += 1
                request = queue.popleft()
                if len(request.wdata) <= request.len:
                    sampler.error(f"{self.name}: B for ID {bid} before the last W beat of its burst")
                request.resp.append(resp)
                request.done_cycle = cycle
                if request in self.write_data_owner:
                    self.write_data_owner.remove(request)
                self.completed.append(request)
                self._notify("complete", request)

        # Read data
        if port.fire["r"]:
            rid = sample(bus["rid"])
            queue = self.reads.get(rid)
            if not queue:
                sampler.error(f"{self.name}: R with ID {rid} and no read outstanding")
            else:
                request = queue[0]
                if any(q and q[0] is not request and q[0].rdata for q in self.reads.values()):
                    self.interleaved += 1
                if not request.rdata and any(q and q[0].serial < request.serial for q in self.reads.values()):
                    self.reordered += 1
                request.rdata.append(sample(bus["rdata"]))
                request.resp.append(sample(bus["rresp"]))
                last = sample(bus["rlast"])
                expected_last = len(request.rdata) == request.len + 1
                if bool(last) != expected_last:
                    sampler.error(
                        f"{self.name}: ID {rid} rlast {last} on beat {len(request.rdata) - 1} of len {request.len}"
                    )
                if expected_last or last:
                    queue.popleft()
                    request.done_cycle = cycle
                    self.completed.append(request)
                    self._notify("complete", request)

    def _next_serial(self):
        self.serial += 1
        return self.serial

    def _notify(self, event, request):
        for listener in self.listeners:
            listener(event, request)

    def check_idle(self):
        """Every request has had its one complete answer."""
        left = [r for q in list(self.reads.values()) + list(self.writes.values()) for r in q]
        for request in left:
            self.sampler.error(
                f"{self.name}: {request.kind} ID {request.id} addr 0x{request.addr:x} from cycle "
                f"{request.cycle} has no complete response"
            )
        return not left


# -----------------------------------------------------------------------------
# Forwarding between mission ports and the controller port
# -----------------------------------------------------------------------------
class ForwardChecker:
    """Links each mission request to its controller request and compares them.

    A mission request that never reaches the controller port must have been
    answered locally, so its answer must be an error. A forwarded request
    must come back with exactly the controller's data and responses. Attach
    it after the mission port checkers, because answers are checked once the
    controller port of the same cycle has been read.
    """

    def __init__(self, sampler, mission, ddr_prefix="ddr_axi"):
        self.sampler = sampler
        self.mission = {checker.name: checker for checker in mission}
        self.ddr = sampler.port(ddr_prefix)
        self.pending = {name: {"ar": [], "aw": []} for name in self.mission}
        self.answered = []
        self.downstream = {"ar": defaultdict(deque), "aw": defaultdict(deque)}
        self.ddr_w_owner = deque()
        self.ddr_early_w = deque()
        self.bist_reads = 0
        self.bist_writes = 0
        self.bist_read_errors = 0
        self.first_bist_cycle = None
        self.last_bist_response = None
        self.mission_response_cycles = []
        self.forwarded = 0
        self.local_resp = {SLVERR, DECERR}
        self.stray_seen = []
        for checker in mission:
            checker.listeners.append(self._mission_event)

    def reset(self):
        for queues in self.pending.values():
            queues["ar"].clear()
            queues["aw"].clear()
        self.answered.clear()
        self.downstream["ar"].clear()
        self.downstream["aw"].clear()
        self.ddr_w_owner.clear()
        self.ddr_early_w.clear()

    def _mission_event(self, event, request):
        if event == "request":
            self.pending[request.port][request.kind].append(request)
        elif event == "complete":
            self.answered.append(request)

    def on_cycle(self, sampler):
        if sampler.in_reset:
            self.reset()
            return
        ddr = self.ddr
        bus = ddr.bus
        cycle = sampler.cycle

        # Requests
        for kind in ("ar", "aw"):
            if ddr.fire[kind]:
                request = read_request("ddr_axi", bus, kind, cycle)
                source, local = split_downstream_id(request.id)
                if source == SOURCE_BIST:
                    if kind == "ar":
                        self.bist_reads += 1
                    else:
                        self.bist_writes += 1
                    if self.first_bist_cycle is None:
                        self.first_bist_cycle = cycle
                else:
                    self._match(kind, source, local, request)
                self.downstream[kind][request.id].append(request)
                if kind == "aw":
                    self.ddr_w_owner.append(request)
                    while self.ddr_early_w and len(request.wdata) <= request.len:
                        request.wdata.append(self.ddr_early_w.popleft())
                        self._compare_w(request)

        # Write data
        if ddr.fire["w"]:
            beat = (sample(bus["wdata"]), sample(bus["wstrb"]), sample(bus["wlast"]), sample(bus["wuser"]))
            owner = next((r for r in self.ddr_w_owner if len(r.wdata) <= r.len), None)
            if owner is None:
                self.ddr_early_w.append(beat)
            else:
                owner.wdata.append(beat)
                self._compare_w(owner)

        # Responses
        if ddr.fire["b"]:
            bid = sample(bus["bid"])
            queue = self.downstream["aw"].get(bid)
            if not queue:
                self.stray_seen.append(("b", bid, cycle))
            else:
                request = queue.popleft()
                request.resp.append(sample(bus["bresp"]))
                request.done_cycle = cycle
                if split_downstream_id(bid)[0] != SOURCE_BIST:
                    self.mission_response_cycles.append(cycle)
                if request in self.ddr_w_owner:
                    self.ddr_w_owner.remove(request)
        if ddr.fire["r"]:
            rid = sample(bus["rid"])
            queue = self.downstream["ar"].get(rid)
            if not queue:
                self.stray_seen.append(("r", rid, cycle))
            else:
                request = queue[0]
                request.rdata.append(sample(bus["rdata"]))
                request.resp.append(sample(bus["rresp"]))
                if len(request.rdata) == request.len + 1 or sample(bus["rlast"]) == 1:
                    queue.popleft()
                    request.done_cycle = cycle
                    if split_downstream_id(rid)[0] != SOURCE_BIST:
                        self.mission_response_cycles.append(cycle)
                    else:
                        self.last_bist_response = cycle
                        if request.resp[-1] != OKAY:
                            self.bist_read_errors += 1

        # Mission answers of this cycle
        for request in self.answered:
            self._check_answer(request)
        self.answered.clear()

    def last_mission_response_before(self, cycle):
        return max((c for c in self.mission_response_cycles if c <= cycle), default=0)

    def _match(self, kind, source, local, request):
        name = next((n for n in self.mission if PORT_SOURCE[n] == source), None)
        if name is None:
            self.sampler.error(f"ddr_axi: {kind} with unused source {source}")
            return
        if local >> 4:
            self.sampler.error(f"ddr_axi: {kind} local ID 0x{local:x} has upper bits set")
        if request.user != 0:
            self.sampler.error(f"ddr_axi: mission {kind} with raw flag set")
        pending = self.pending[name][kind]
        same_id = [r for r in pending if r.id == (local & 0xF)]
        index = next((i for i, r in enumerate(same_id) if r.fields() == request.fields()), None)
        if index is None:
            self.sampler.error(
                f"ddr_axi: {kind} ID 0x{request.id:x} addr 0x{request.addr:x} len {request.len} matches no "
                f"waiting {name} request"
            )
            return
        mission = same_id[index]
        pending.remove(mission)
        mission.forwarded = request
        request.forwarded = mission
        self.forwarded += 1

    def _compare_w(self, request):
        beat_index = len(request.wdata) - 1
        data, strb, last, user = request.wdata[beat_index]
        source, _ = split_downstream_id(request.id)
        if source == SOURCE_BIST:
            return
        if user != 0:
            self.sampler.error(f"ddr_axi: mission W beat with wuser 0x{user:x}")
        mission = request.forwarded
        if mission is None:
            return
        if beat_index >= len(mission.wdata):
            self.sampler.error(f"ddr_axi: W beat {beat_index} of {mission.port} ID {mission.id} sent before the port took it")
            return
        port_data, port_strb, port_last = mission.wdata[beat_index]
        if (data, strb, last) != (port_data, port_strb, port_last):
            self.sampler.error(
                f"ddr_axi: W beat {beat_index} of {mission.port} ID {mission.id} addr 0x{mission.addr:x} changed "
                f"(strb 0x{strb:x} vs 0x{port_strb:x}, last {last} vs {port_last}, data equal {data == port_data})"
            )

    def _check_answer(self, mission):
        expected_beats = 1 if mission.kind == "aw" else mission.len + 1
        if len(mission.resp) != expected_beats:
            self.sampler.error(f"{mission.port}: {mission.kind} ID {mission.id} got {len(mission.resp)} responses")
        downstream = mission.forwarded
        if downstream is None:
            pending = self.pending[mission.port][mission.kind]
            if mission in pending:
                pending.remove(mission)
            if any(resp not in self.local_resp for resp in mission.resp):
                self.sampler.error(
                    f"{mission.port}: {mission.kind} ID {mission.id} addr 0x{mission.addr:x} answered with "
                    f"{mission.resp} but never reached the controller"
                )
            return
        if downstream.done_cycle < 0:
            self.sampler.error(f"{mission.port}: {mission.kind} ID {mission.id} answered before the controller answered")
            return
        if mission.resp != downstream.resp:
            self.sampler.error(
                f"{mission.port}: {mission.kind} ID {mission.id} addr 0x{mission.addr:x} responses {mission.resp} "
                f"differ from the controller's {downstream.resp}"
            )
        if mission.kind == "ar" and mission.rdata != downstream.rdata:
            first = next((i for i, (a, b) in enumerate(zip(mission.rdata, downstream.rdata)) if a != b), 0)
            self.sampler.error(
                f"{mission.port}: read ID {mission.id} addr 0x{mission.addr:x} data differs from the controller's "
                f"from beat {first}"
            )

    def check_idle(self):
        ok = True
        for kind in ("ar", "aw"):
            for queue in self.downstream[kind].values():
                for request in queue:
                    ok = False
                    self.sampler.error(f"ddr_axi: {kind} ID 0x{request.id:x} still has no controller response")
        return ok


# -----------------------------------------------------------------------------
# Wait bound
# -----------------------------------------------------------------------------
class WaitMonitor:
    """Longest wait of a mission request for a grant, measured two ways.

    The port wait counts cycles in which a request is valid and not ready at
    its port. The head wait counts cycles from the point where a request is
    the oldest one taken by its port until it appears on the controller port.
    Either counts a cycle only while the controller's ready on that channel
    is high and, for AW, a W beat of the burst is at the port and fewer than
    16 granted mission bursts still owe W beats to the controller. The last
    term is an outside estimate of the write-order queue. Attach it before
    the mission port checkers, so it sees the W beats taken before this cycle.
    """

    def __init__(self, sampler, port_checkers, forward=None, ddr_prefix="ddr_axi", bound=WAIT_BOUND):
        self.sampler = sampler
        self.checkers = port_checkers
        self.forward = forward
        self.ddr = sampler.port(ddr_prefix)
        self.bound = bound
        keys = [(c.name, kind) for c in port_checkers for kind in ("ar", "aw")]
        self.count = dict.fromkeys(keys, 0)
        self.longest = dict.fromkeys(keys, 0)
        self.head = dict.fromkeys(keys)
        self.head_count = dict.fromkeys(keys, 0)
        self.head_longest = dict.fromkeys(keys, 0)
        self.aw_sources = deque()

    def reset(self):
        for key in self.count:
            self.count[key] = 0
            self.head[key] = None
            self.head_count[key] = 0
        self.aw_sources.clear()

    def clear_longest(self):
        for key in self.longest:
            self.longest[key] = 0
            self.head_longest[key] = 0

    def on_cycle(self, sampler):
        if sampler.in_reset:
            self.reset()
            return
        ddr = self.ddr
        owing = sum(1 for source in self.aw_sources if source != SOURCE_BIST)
        for checker in self.checkers:
            port = checker.port
            for kind in ("ar", "aw"):
                key = (checker.name, kind)
                counts = ddr.ready[kind] == 1
                if kind == "aw":
                    counts = counts and self._first_w_at_port(checker) and owing < WRITE_ORDER_DEPTH
                if port.valid[kind] == 1 and port.ready[kind] != 1 and counts:
                    self.count[key] += 1
                if port.fire[kind] or port.valid[kind] != 1:
                    value = self.count[key]
                    self.longest[key] = max(self.longest[key], value)
                    if value > self.bound:
                        sampler.error(f"{checker.name} {kind} waited {value} counted cycles, bound {self.bound}")
                    self.count[key] = 0

        if self.forward is not None:
            self._head_wait(sampler, owing)

        # Write-order queue estimate
        if ddr.fire["aw"]:
            self.aw_sources.append(split_downstream_id(sample(ddr.bus["awid"]))[0])
        if ddr.fire["w"] and sample(ddr.bus["wlast"]) == 1 and self.aw_sources:
            self.aw_sources.popleft()

    def _head_wait(self, sampler, owing):
        """Oldest request taken by a port and not yet on the controller port."""
        ddr = self.ddr
        for checker in self.checkers:
            for kind in ("ar", "aw"):
                key = (checker.name, kind)
                pending = self.forward.pending[checker.name][kind]
                head = pending[0] if pending else None
                if head is not self.head[key]:
                    # A local answer takes the request at an unseen cycle, so only forwarded heads are judged
                    old = self.head[key]
                    value = self.head_count[key] if old is not None and old.forwarded is not None else 0
                    self.head_longest[key] = max(self.head_longest[key], value)
                    if value > self.bound:
                        sampler.error(f"{checker.name} {kind} head waited {value} counted cycles for its grant, "
                                      f"bound {self.bound}")
                    self.head[key] = head
                    self.head_count[key] = 0
                if head is None or head.cycle >= sampler.cycle:
                    continue
                counts = ddr.ready[kind] == 1
                if kind == "aw":
                    counts = counts and owing < WRITE_ORDER_DEPTH and len(head.wdata) > 0
                if counts:
                    self.head_count[key] += 1

    @staticmethod
    def _first_w_at_port(checker):
        # A W beat belongs to the waiting AW only once every earlier burst has all its beats
        if any(len(request.wdata) <= request.len for request in checker.write_data_owner):
            return False
        return checker.port.valid["w"] == 1 or bool(checker.early_w)

    def report(self):
        port = {f"{name}.{kind}": value for (name, kind), value in self.longest.items()}
        head = {f"{name}.{kind}": value for (name, kind), value in self.head_longest.items()}
        return {"port": port, "head": head}


# -----------------------------------------------------------------------------
# Reference memory for mission data
# -----------------------------------------------------------------------------
class MissionMemory:
    """Byte memory built from mission writes, for reads and the controller."""

    def __init__(self):
        self.bytes = {}

    def apply_write(self, request):
        for beat, address in enumerate(beat_addresses(request.addr, request.len, request.size, request.burst)):
            data, strb, _ = request.wdata[beat]
            for lane in beat_lanes(address, request.size):
                if (strb >> lane) & 1:
                    self.bytes[(address - address % DATA_BYTES) + lane] = (data >> (8 * lane)) & 0xFF

    def check_read(self, request, error):
        for beat, address in enumerate(beat_addresses(request.addr, request.len, request.size, request.burst)):
            if beat >= len(request.rdata):
                return
            data = request.rdata[beat]
            for lane in beat_lanes(address, request.size):
                byte_addr = (address - address % DATA_BYTES) + lane
                if byte_addr in self.bytes:
                    seen = (data >> (8 * lane)) & 0xFF
                    if seen != self.bytes[byte_addr]:
                        error(
                            f"{request.port}: read ID {request.id} addr 0x{request.addr:x} beat {beat} byte "
                            f"0x{byte_addr:x} is 0x{seen:02x}, expected 0x{self.bytes[byte_addr]:02x}"
                        )
                        return

    def check_controller(self, read_byte, error):
        """Compare every written byte with the controller model's memory."""
        bad = 0
        for byte_addr, value in sorted(self.bytes.items()):
            seen = read_byte(byte_addr)
            if seen != value:
                bad += 1
                if bad <= 4:
                    error(f"controller memory byte 0x{byte_addr:x} is {seen}, expected 0x{value:02x}")
        return bad == 0


# -----------------------------------------------------------------------------
# Reset behaviour
# -----------------------------------------------------------------------------
class ResetChecker:
    """Valid and ready outputs during a block reset and in the first cycle after it."""

    READY_OUTPUTS = ("awready", "wready", "arready")
    VALID_OUTPUTS = ("bvalid", "rvalid")

    def __init__(self, sampler, dut, mission_prefixes, ddr_prefix="ddr_axi"):
        self.sampler = sampler
        self.mission = [sampler.port(prefix) for prefix in mission_prefixes]
        self.ddr = sampler.port(ddr_prefix)
        self.outputs = []
        for prefix in mission_prefixes:
            for name in self.READY_OUTPUTS + self.VALID_OUTPUTS:
                self.outputs.append(getattr(dut, f"{prefix}_{name}"))
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            self.outputs.append(getattr(dut, f"{ddr_prefix}_{name}"))
        self.outputs.append(dut.apb_pready)
        self.outputs.append(dut.irq)
        self.reset_cycles = 0
        self.failures = []
        self.first = None
        self.second = None

    def on_cycle(self, sampler):
        if sampler.reset_cycle:
            self.reset_cycles += 1
            for signal in self.outputs:
                if sample(signal) != 0:
                    self.failures.append((sampler.cycle, signal._name))
                    if len(self.failures) <= 8:
                        sampler.error(f"{signal._name} is {signal.value} in reset cycle {self.reset_cycles}")
        if sampler.first_after_reset and self.reset_cycles:
            self.first = {
                "cycle": sampler.cycle,
                "mission": {
                    port.name: {channel: port.ready[channel] for channel in ("aw", "w", "ar")} for port in self.mission
                },
                "ddr": {channel: self.ddr.ready[channel] for channel in ("r", "b")},
            }
        if sampler.second_after_reset and self.reset_cycles:
            self.second = {
                port.name: {channel: (port.valid[channel], port.ready[channel]) for channel in ("aw", "w", "ar")}
                for port in self.mission
            }

    def check_first_cycle(self):
        """Ready outputs high once rst_n is high, and a transfer on every channel the masters can reach."""
        if self.first is None or self.second is None:
            self.sampler.error("no cycle after a block reset was seen")
            return
        for name, channels in self.first["mission"].items():
            for channel, ready in channels.items():
                if ready != 1:
                    self.sampler.error(f"{name} {channel}ready low in the first cycle after reset")
        for channel, ready in self.first["ddr"].items():
            if ready != 1:
                self.sampler.error(f"ddr_axi {channel}ready low in the first cycle after reset")
        for name, channels in self.second.items():
            for channel, (valid, ready) in channels.items():
                if valid != 1:
                    self.sampler.error(f"testbench: {name} {channel}valid low in the second cycle after reset")
                elif ready != 1:
                    self.sampler.error(f"{name} {channel}ready low when the master first drives it after reset")


# -----------------------------------------------------------------------------
# Mission traffic bench
# -----------------------------------------------------------------------------
class MissionBench:
    """Both mission masters, random bursts and every checker of this file.

    Each worker owns its own 4 KB pages and has one burst in flight, so the
    reference memory is never raced. Workers of one port share IDs, which
    puts several bursts of one ID in flight together.
    """

    PORT_BASE = {"tm_axi": 0x01_0000_0000, "cpu_axi": 0x02_0000_0000}
    PAGES_PER_WORKER = 16

    def __init__(self, dut, seed=1, prefixes=("tm_axi", "cpu_axi")):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sampler = Sampler(dut, dut.clk, dut.rst_n)
        self.ports = {prefix: MissionPortChecker(self.sampler, prefix) for prefix in prefixes}
        self.forward = ForwardChecker(self.sampler, list(self.ports.values()))
        self.wait = WaitMonitor(self.sampler, list(self.ports.values()), self.forward)
        self.sampler.attach(self.wait)
        for checker in self.ports.values():
            self.sampler.attach(checker)
        self.sampler.attach(self.forward)
        self.memory = MissionMemory()
        self.generation = 0
        for checker in self.ports.values():
            checker.listeners.append(self._complete)
        self.masters = {}
        for prefix in prefixes:
            master = AxiMaster(AxiBus.from_prefix(dut, prefix), dut.clk, dut.rst_n, reset_active_level=False)
            for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.write_if.b_channel,
                            master.read_if.ar_channel, master.read_if.r_channel):
                channel.log.setLevel("WARNING")
            master.write_if.log.setLevel("WARNING")
            master.read_if.log.setLevel("WARNING")
            self.masters[prefix] = master
        self.workers = []
        self.counts = defaultdict(int)
        self.sampler.start()

    # Backpressure
    def backpressure(self, level):
        def pattern(rng):
            while True:
                yield rng.random() < level

        for master in self.masters.values():
            for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.write_if.b_channel,
                            master.read_if.ar_channel, master.read_if.r_channel):
                if level > 0:
                    channel.set_pause_generator(pattern(random.Random(self.rng.getrandbits(32))))
                else:
                    channel.clear_pause_generator()

    # Reference memory upkeep
    def _complete(self, event, request):
        if event != "complete" or request.forwarded is None:
            return
        if any(resp != OKAY for resp in request.resp):
            return
        if request.kind == "aw":
            self.memory.apply_write(request)
        else:
            self.memory.check_read(request, self.sampler.error)

    # Random bursts
    def random_burst(self, page_base, kinds=(FIXED, INCR, WRAP)):
        rng = self.rng
        burst = rng.choice(kinds)
        if burst == FIXED:
            size = 6
            length = rng.randint(0, 15)
            addr = page_base + 64 * rng.randint(0, 47)
            return addr, length, size, burst, 64 * (length + 1)
        if burst == WRAP:
            size = rng.choice([4, 5, 6, 6])
            beats = rng.choice([b for b in (2, 4, 8, 16) if (1 << size) * b >= 64])
            container = (1 << size) * beats
            base = page_base + container * rng.randint(0, 4096 // container // 2 - 1)
            addr = base + (1 << size) * rng.randint(0, beats - 1)
            return addr, beats - 1, size, burst, container
        size = rng.choice([0, 2, 3, 5, 6, 6, 6, 6])
        nbytes = 1 << size
        length = rng.choice([0, 0, 1, 3, 7, 15, rng.randint(0, 63)])
        span = nbytes * (length + 1)
        if span > 4096:
            length = 4096 // nbytes - 1
            span = 4096
        offset = rng.randint(0, (4096 - span) // nbytes) * nbytes
        offset += rng.randint(0, nbytes - 1) if rng.random() < 0.3 else 0
        byte_count = span - (offset % nbytes)
        return page_base + offset, length, size, burst, byte_count

    async def one_burst(self, prefix, page_base, axi_id, kinds=(FIXED, INCR, WRAP)):
        master = self.masters[prefix]
        rng = self.rng
        addr, length, size, burst, byte_count = self.random_burst(page_base, kinds)
        cache = rng.randint(0, 15)
        prot = rng.randint(0, 7)
        qos = rng.randint(0, 15)
        kind = rng.choice(("read", "write"))
        self.counts[f"{prefix}.{kind}"] += 1
        if kind == "write":
            data = bytes(rng.getrandbits(8) for _ in range(byte_count))
            await master.write(addr, data, awid=axi_id, burst=AxiBurstType(burst), size=size,
                               cache=cache, prot=prot, qos=qos)
        else:
            await master.read(addr, byte_count, arid=axi_id, burst=AxiBurstType(burst), size=size,
                              cache=cache, prot=prot, qos=qos)

    async def worker(self, prefix, index, bursts, ids, kinds=(FIXED, INCR, WRAP), gap=0):
        generation = self.generation
        first_page = self.PORT_BASE[prefix] + ((generation * 64 + index) * self.PAGES_PER_WORKER << 12)
        for number in range(bursts):
            page = first_page + ((number % self.PAGES_PER_WORKER) << 12)
            await self.one_burst(prefix, page, self.rng.choice(ids), kinds=kinds)
            if gap:
                await ClockCycles(self.dut.clk, self.rng.randint(0, gap))

    def launch(self, bursts, workers=4, ids=(0, 1, 2, 3, 5, 9, 15), kinds=(FIXED, INCR, WRAP), gap=0, ports=None):
        tasks = []
        for prefix in ports or self.masters:
            for index in range(workers):
                tasks.append(cocotb.start_soon(self.worker(prefix, index, bursts, ids, kinds, gap)))
        self.workers.extend(tasks)
        return tasks

    async def join(self, timeout_cycles=200000):
        tasks = self.workers
        for _ in range(timeout_cycles // 64):
            if all(task.done() for task in tasks):
                break
            await ClockCycles(self.dut.clk, 64)
        else:
            raise TimeoutError(f"mission traffic still running after {timeout_cycles} cycles")
        for task in tasks:
            task.result()
        await ClockCycles(self.dut.clk, 16)

    def flood(self, prefix, count, kinds=("read", "write"), max_len=3, ids=range(16)):
        """Queue many short bursts at once, so the port always has a request."""
        master = self.masters[prefix]
        rng = self.rng
        events = []
        base = self.PORT_BASE[prefix] + (0x80 << 24) + (self.generation << 24)
        for number in range(count):
            addr = base + (number << 8)
            length = rng.randint(0, max_len)
            kind = rng.choice(kinds)
            self.counts[f"{prefix}.{kind}"] += 1
            if kind == "write":
                data = bytes(rng.getrandbits(8) for _ in range(64 * (length + 1)))
                events.append(master.init_write(addr, data, awid=rng.choice(ids), size=6))
            else:
                events.append(master.init_read(addr, 64 * (length + 1), arid=rng.choice(ids), size=6))
        self.generation += 1
        return events

    async def wait_events(self, events, timeout_cycles=200000):
        for _ in range(timeout_cycles // 64):
            if all(event.is_set() for event in events):
                break
            await ClockCycles(self.dut.clk, 64)
        else:
            raise TimeoutError(f"mission bursts still open after {timeout_cycles} cycles")
        await ClockCycles(self.dut.clk, 16)

    def cancel(self):
        for task in self.workers:
            if not task.done():
                task.cancel()
        self.workers = []
        self.generation += 1

    def check_answers(self, first, last, forwarded):
        """Judge requests taken after cycle first and answered before cycle last.

        In online mode every one must be forwarded, in offline mode every one
        must be answered locally with SLVERR. Requests taken within
        MODE_SETTLE cycles of the MODE write are left out, because the delay
        from the register to the ports is not specified.
        """
        judged = 0
        for checker in self.ports.values():
            for request in checker.completed:
                if request.cycle <= first + MODE_SETTLE or request.done_cycle >= last:
                    continue
                judged += 1
                if forwarded and request.forwarded is None:
                    self.sampler.error(
                        f"{request.port} {request.kind} ID {request.id} addr 0x{request.addr:x} taken at cycle "
                        f"{request.cycle} in online mode was answered {request.resp} without reaching the controller"
                    )
                if not forwarded and (request.forwarded is not None or set(request.resp) != {SLVERR}):
                    self.sampler.error(
                        f"{request.port} {request.kind} ID {request.id} addr 0x{request.addr:x} taken at cycle "
                        f"{request.cycle} in offline mode: responses {request.resp}, "
                        f"forwarded {request.forwarded is not None}"
                    )
        return judged

    def errors(self):
        return list(self.sampler.errors)

    def check_complete(self):
        for checker in self.ports.values():
            checker.check_idle()
        self.forward.check_idle()

    def check_controller_memory(self, memory):
        def read_byte(byte_addr):
            word = memory.store.get(byte_addr & ~(DATA_BYTES - 1), 0)
            return (word >> (8 * (byte_addr % DATA_BYTES))) & 0xFF

        return self.memory.check_controller(read_byte, self.sampler.error)

    def assert_clean(self, what):
        errors = self.errors()
        assert not errors, f"{what}: {len(errors)} checker errors, first: {errors[0]}"


# -----------------------------------------------------------------------------
# BIST run set-up
# -----------------------------------------------------------------------------
MODE_OFFLINE = 0
MODE_ONLINE = 1


async def _range_zero(env):
    """Range 0 over rank 0, bank group 0, bank 0, rows 0 to 7 and columns 0 to 31."""
    await env.write(0x040, 0)
    await env.write(0x044, 7)
    await env.write(0x048, 31 << 16)
    await env.write(0x04C, 0)


async def open_window_run(env, program, share=64):
    """Window 0 over rank 0 rows 0 to 7, range 0 inside it, share and program."""
    await env.write(0x100, 1)
    await env.write(0x104, 0)
    await env.write(0x108, 7)
    await env.write(0x140, 1)
    for _ in range(100):
        if (await env.read(0x144)) & 0x10F == 1:
            break
    else:
        raise AssertionError(f"window 0 not active after commit: WINDOW_STATUS 0x{await env.read(0x144):03x}")
    await _range_zero(env)
    await env.write(0x0A4, share)
    await env.load_program(program)


async def offline_run(env, program):
    """MODE offline, range 0 and the program, ready for START."""
    await env.write(0x008, MODE_OFFLINE)
    await _range_zero(env)
    await env.load_program(program)
