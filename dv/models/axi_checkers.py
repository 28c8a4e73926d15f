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
ID_OUTSTANDING_LIMIT = 63
MODE_SETTLE = 2
FRAGMENT_BEATS = 1
REFUSED = "refused"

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


def fragment_layout(addr, length, size, burst, lock=0):
    """(addr, len) of each controller fragment of a mission burst.

    INCR bursts of more than two beats with lock clear are cut into two-beat
    fragments, the last of one or two. Fragment k after the first starts at
    the burst address aligned down to the beat size plus 2k beats.
    """
    beats = length + 1
    if burst != INCR or lock or beats <= FRAGMENT_BEATS:
        return [(addr, length)]
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    layout = []
    for k in range((beats + FRAGMENT_BEATS - 1) // FRAGMENT_BEATS):
        start = addr if k == 0 else aligned + FRAGMENT_BEATS * k * nbytes
        layout.append((start, min(FRAGMENT_BEATS, beats - FRAGMENT_BEATS * k) - 1))
    return layout


def merged_bresp(codes):
    """Highest code of a write's fragments: DECERR, SLVERR, EXOKAY, then OKAY."""
    return max(codes)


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
    fragments: list = field(default_factory=list)
    parts: list = field(default_factory=list)
    fragment: int = 0
    valid_cycle: int = -1

    def fields(self):
        return tuple(getattr(self, name) for name in ADDRESS_FIELDS)

    def cut(self):
        """Fill in the expected fragments of a mission burst."""
        self.fragments = fragment_layout(self.addr, self.len, self.size, self.burst, self.lock)
        self.parts = [None] * len(self.fragments)

    def fragment_fields(self, index):
        addr, length = self.fragments[index]
        return (addr, length) + self.fields()[2:]

    def first_beat(self, index):
        return FRAGMENT_BEATS * index if len(self.fragments) > 1 else 0

    def unresolved(self):
        return next((index for index, part in enumerate(self.parts) if part is None), None)

    def refused_parts(self):
        return [index for index, part in enumerate(self.parts) if part is REFUSED]


class Forwarded:
    """Controller fragments of one mission burst that were forwarded."""

    def __init__(self):
        self.parts = []

    @property
    def cycle(self):
        return self.parts[0].cycle

    @property
    def done_cycle(self):
        cycles = [part.done_cycle for part in self.parts]
        return -1 if min(cycles) < 0 else max(cycles)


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
    """Links each mission fragment to its controller request and compares them.

    Each mission burst is cut into the fragments that the controller must
    see, and the fragments of one port and channel must reach the controller
    in the order in which the port took their bursts. A fragment passed over
    by a later one, or still open when its burst is answered, was refused and
    must be answered locally with an error and zero read data. A forwarded
    fragment must come back with exactly the controller's data and
    responses, and the B of a write carries the highest code of its
    fragments. Attach it after the mission port checkers, because answers
    are checked once the controller port of the same cycle has been read.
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
        self.valid_since = {"ar": None, "aw": None}
        self.bist_reads = 0
        self.bist_writes = 0
        self.bist_read_errors = 0
        self.first_bist_cycle = None
        self.last_bist_response = None
        self.mission_response_cycles = []
        self.forwarded = 0
        self.fragments_forwarded = 0
        self.fragments_refused = 0
        self.local_resp = {SLVERR, DECERR}
        self.stray_seen = []
        self.listeners = []
        self.outstanding = defaultdict(int)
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
        self.valid_since = {"ar": None, "aw": None}
        self.outstanding.clear()

    def _notify(self, event, *items):
        for listener in self.listeners:
            listener(event, *items)

    def _mission_event(self, event, request):
        if event == "request":
            request.cut()
            self.pending[request.port][request.kind].append(request)
        elif event == "complete":
            self.answered.append(request)

    def head(self, port, kind):
        """Oldest fragment of a port and channel not yet seen on the controller port."""
        for request in self.pending[port][kind]:
            index = request.unresolved()
            if index is not None:
                return request, index
        return None, None

    def on_cycle(self, sampler):
        if sampler.in_reset:
            self.reset()
            return
        ddr = self.ddr
        bus = ddr.bus
        cycle = sampler.cycle

        # Requests
        for kind in ("ar", "aw"):
            if ddr.valid[kind] == 1 and self.valid_since[kind] is None:
                self.valid_since[kind] = cycle
            if ddr.fire[kind]:
                request = read_request("ddr_axi", bus, kind, cycle)
                request.valid_cycle = self.valid_since[kind]
                self.valid_since[kind] = None
                source, local = split_downstream_id(request.id)
                if source == SOURCE_BIST:
                    if kind == "ar":
                        self.bist_reads += 1
                    else:
                        self.bist_writes += 1
                    if self.first_bist_cycle is None:
                        self.first_bist_cycle = cycle
                    self._notify("bist", kind, request)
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
                    self._retire(request)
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
                        self._retire(request)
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

    def _retire(self, request):
        mission = request.forwarded
        if mission is not None:
            self.outstanding[(mission.port, mission.kind, mission.id)] -= 1

    def _refuse(self, mission, index):
        mission.parts[index] = REFUSED
        self.fragments_refused += 1
        self._notify("refused", mission, index)

    def _match(self, kind, source, local, request):
        name = next((n for n in self.mission if PORT_SOURCE[n] == source), None)
        if name is None:
            self.sampler.error(f"ddr_axi: {kind} with unused source {source}")
            return
        if local >> 4:
            self.sampler.error(f"ddr_axi: {kind} local ID 0x{local:x} has upper bits set")
        if request.user != 0:
            self.sampler.error(f"ddr_axi: mission {kind} with raw flag set")

        # The next fragment in port order, passing over refused ones
        pending = self.pending[name][kind]
        passed = []
        found = None
        for mission in pending:
            for index, part in enumerate(mission.parts):
                if part is not None:
                    continue
                if mission.id == (local & 0xF) and mission.fragment_fields(index) == request.fields():
                    found = (mission, index)
                    break
                passed.append((mission, index))
            if found:
                break
        if found is None:
            head = passed[0] if passed else None
            expected = "none waiting"
            if head is not None:
                expected = (f"next is ID {head[0].id} fragment {head[1]} with (addr, len, size, burst, lock, cache, "
                            f"prot, qos) {tuple(hex(v) for v in head[0].fragment_fields(head[1]))}")
            self.sampler.error(
                f"ddr_axi: {kind} ID 0x{request.id:x} with (addr, len, size, burst, lock, cache, prot, qos) "
                f"{tuple(hex(v) for v in request.fields())} matches no waiting {name} fragment, {expected}"
            )
            return
        for mission, index in passed:
            self._refuse(mission, index)
        mission, index = found
        mission.parts[index] = request
        if mission.forwarded is None:
            mission.forwarded = Forwarded()
            self.forwarded += 1
        mission.forwarded.parts.append(request)
        request.forwarded = mission
        request.fragment = index
        self.fragments_forwarded += 1
        self.outstanding[(name, kind, mission.id)] += 1
        while pending and pending[0].unresolved() is None:
            pending.pop(0)
        self._notify("forwarded", mission, index, request)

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
        port_index = mission.first_beat(request.fragment) + beat_index
        if port_index >= len(mission.wdata):
            self.sampler.error(f"ddr_axi: W beat {port_index} of {mission.port} ID {mission.id} sent before the port "
                               f"took it")
            return
        port_data, port_strb, _ = mission.wdata[port_index]
        last_expected = int(beat_index == request.len)
        if (data, strb, last) != (port_data, port_strb, last_expected):
            self.sampler.error(
                f"ddr_axi: W beat {beat_index} of fragment {request.fragment} of {mission.port} ID {mission.id} "
                f"addr 0x{mission.addr:x} changed (strb 0x{strb:x} vs 0x{port_strb:x}, wlast {last} expected "
                f"{last_expected}, data equal {data == port_data})"
            )

    def _check_answer(self, mission):
        expected_beats = 1 if mission.kind == "aw" else mission.len + 1
        if len(mission.resp) != expected_beats:
            self.sampler.error(f"{mission.port}: {mission.kind} ID {mission.id} got {len(mission.resp)} responses")
        pending = self.pending[mission.port][mission.kind]
        for index, part in enumerate(mission.parts):
            if part is None:
                self._refuse(mission, index)
        if mission in pending:
            pending.remove(mission)
        self._notify("answered", mission)

        forwarded = [part for part in mission.parts if part is not REFUSED]
        refused = mission.refused_parts()
        for part in forwarded:
            if part.done_cycle < 0:
                self.sampler.error(f"{mission.port}: {mission.kind} ID {mission.id} fragment {part.fragment} "
                                   f"answered before the controller answered")
                return
        where = f"{mission.port}: {mission.kind} ID {mission.id} addr 0x{mission.addr:x}"

        # Write: one B with the highest code of the fragments
        if mission.kind == "aw":
            codes = [part.resp[0] for part in forwarded]
            if refused:
                allowed = {merged_bresp(codes + [local]) for local in self.local_resp}
            else:
                allowed = {merged_bresp(codes)}
            if mission.resp and mission.resp[0] not in allowed:
                self.sampler.error(f"{where} B {mission.resp[0]}, expected one of {sorted(allowed)} from fragments "
                                   f"{codes} and {len(refused)} refused")
            return

        # Read: controller beats for forwarded fragments, local error beats for refused ones
        for index, (_, length) in enumerate(mission.fragments):
            first = mission.first_beat(index)
            resp = mission.resp[first:first + length + 1]
            data = mission.rdata[first:first + length + 1]
            part = mission.parts[index]
            if part is REFUSED:
                if any(code not in self.local_resp for code in resp) or any(data):
                    self.sampler.error(f"{where} fragment {index} was not forwarded but answered {resp} "
                                       f"with {'nonzero' if any(data) else 'zero'} data")
                    return
                continue
            if resp != part.resp:
                self.sampler.error(f"{where} fragment {index} responses {resp} differ from the controller's "
                                   f"{part.resp}")
                return
            if data != part.rdata:
                beat = next((i for i, (a, b) in enumerate(zip(data, part.rdata)) if a != b), 0)
                self.sampler.error(f"{where} fragment {index} data differs from the controller's from beat {beat}")
                return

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
    """Longest wait of a mission fragment for a grant, measured two ways.

    The port wait counts cycles in which a request is valid and not ready at
    its port. Behind an earlier burst that still has several fragments to
    send, each of which may take the bound at the port's head, the bound grows
    by one bound per such fragment beyond the first, and only waits with no
    such fragment ahead enter the longest port wait. The head wait
    counts cycles from the point where a fragment is the oldest one of its
    port and channel not yet on the controller port until it appears there.
    Either counts a cycle only while the controller's ready on that channel
    is high and, for AW, a W beat of the fragment has been taken by the port
    and the write-order queue has room. The queue holds BIST and mission
    fragments from their grant until their last W beat leaves it, and
    neither end can be seen at the ports, so its fill count is read from the
    block (order_count). The head wait also leaves out cycles in which 63
    fragments of the head's ID and channel have reached the controller
    without their answer, a count that never exceeds the port's own. A
    refused fragment counts only cycles in which the port's local responder
    of the channel has room, and the ports do not show which fragments the
    firewall will refuse, so the port wait leaves out the cycles in which
    that responder is full, read from the block (local_room). The head wait
    judges forwarded fragments only and keeps them. A fragment refused while
    it waits and forwarded after a window commit or a mode change starts its
    wait again at that change, and the ports do not show which heads the
    change turned, so the head wait of every fragment starts again in the
    cycle after a commit pulse or a change between offline and the other
    modes (restart). Attach it before the mission port checkers, so it sees
    the W beats taken before this cycle.
    """

    def __init__(self, sampler, port_checkers, forward=None, ddr_prefix="ddr_axi", bound=WAIT_BOUND,
                 order_count=None, local_room=None, restart=()):
        self.sampler = sampler
        self.checkers = port_checkers
        self.forward = forward
        self.ddr = sampler.port(ddr_prefix)
        self.bound = bound
        self.order_count = order_count
        self.local_room = local_room
        self.restart = restart
        self.restart_seen = None
        keys = [(c.name, kind) for c in port_checkers for kind in ("ar", "aw")]
        self.count = dict.fromkeys(keys, 0)
        self.longest = dict.fromkeys(keys, 0)
        self.head = dict.fromkeys(keys)
        self.head_count = dict.fromkeys(keys, 0)
        self.head_longest = dict.fromkeys(keys, 0)
        self.ahead = dict.fromkeys(keys)

    def reset(self):
        for key in self.count:
            self.count[key] = 0
            self.ahead[key] = None
            self.head[key] = None
            self.head_count[key] = 0

    def clear_longest(self):
        for key in self.longest:
            self.longest[key] = 0
            self.head_longest[key] = 0

    def on_cycle(self, sampler):
        if sampler.in_reset:
            self.reset()
            return
        ddr = self.ddr
        owing = sample(self.order_count)
        rooms = {kind: sample(signal) for kind, signal in (self.local_room or {}).items()}
        for number, checker in enumerate(self.checkers):
            port = checker.port
            for kind in ("ar", "aw"):
                key = (checker.name, kind)
                if port.valid[kind] == 1 and self.ahead[key] is None:
                    self.ahead[key] = self._fragments_ahead(checker.name, kind)
                counts = ddr.ready[kind] == 1
                if rooms.get(kind) is not None:
                    counts = counts and bool((rooms[kind] >> number) & 1)
                if kind == "aw":
                    counts = counts and self._first_w_at_port(checker) and owing < WRITE_ORDER_DEPTH
                if self.ahead[key]:
                    # Behind other fragments, a cycle counts only when it counts for the fragment at the head
                    counts = counts and self._head_counts(checker.name, kind, owing)
                if port.valid[kind] == 1 and port.ready[kind] != 1 and counts:
                    self.count[key] += 1
                if port.fire[kind] or port.valid[kind] != 1:
                    value = self.count[key]
                    ahead = self.ahead[key] or 0
                    allowance = self.bound * (1 + ahead)
                    if not ahead:
                        self.longest[key] = max(self.longest[key], value)
                    if value > allowance:
                        sampler.error(f"{checker.name} {kind} waited {value} counted cycles behind {ahead} fragments "
                                      f"of earlier bursts, bound {allowance}")
                    self.count[key] = 0
                    self.ahead[key] = None

        if self.forward is not None:
            self._head_wait(sampler, owing)
            seen = tuple(sample(signal) for signal in self.restart)
            if self.restart and self.restart_seen is not None and (seen[0] or seen[1:] != self.restart_seen[1:]):
                for key in self.head_count:
                    self.head_count[key] = 0
            self.restart_seen = seen

    def _fragments_ahead(self, port, kind):
        """Fragments that earlier bursts of several fragments still have to send, less one."""
        if self.forward is None:
            return 0
        ahead = sum(sum(1 for part in request.parts if part is None)
                    for request in self.forward.pending[port][kind] if len(request.fragments) > 1)
        return max(ahead - 1, 0)

    def _head_wait(self, sampler, owing):
        """Oldest fragment of a port and channel not yet on the controller port."""
        ddr = self.ddr
        for checker in self.checkers:
            for kind in ("ar", "aw"):
                key = (checker.name, kind)
                request, index = self.forward.head(checker.name, kind)
                head = None if request is None else (request, index)
                old = self.head[key]
                if head is None or old is None or head[0] is not old[0] or head[1] != old[1]:
                    # A local answer takes the fragment at an unseen cycle, so only forwarded heads are judged
                    value = 0
                    if old is not None and old[0].parts[old[1]] not in (None, REFUSED):
                        value = self.head_count[key]
                    self.head_longest[key] = max(self.head_longest[key], value)
                    if value > self.bound:
                        sampler.error(f"{checker.name} {kind} fragment {old[1]} of ID {old[0].id} waited {value} "
                                      f"counted cycles at the head for its grant, bound {self.bound}")
                    self.head[key] = head
                    self.head_count[key] = 0
                if head is None or request.cycle >= sampler.cycle:
                    continue
                if self._head_counts(checker.name, kind, owing):
                    self.head_count[key] += 1

    def _head_counts(self, port, kind, owing):
        """The cycle counts toward the wait of the oldest fragment not yet on the controller port."""
        request, index = self.forward.head(port, kind)
        if request is None:
            return True
        if self.ddr.ready[kind] != 1:
            return False
        if self.forward.outstanding[(port, kind, request.id)] >= ID_OUTSTANDING_LIMIT:
            return False
        if kind == "aw":
            return owing < WRITE_ORDER_DEPTH and len(request.wdata) > request.first_beat(index)
        return True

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

    def worst(self):
        """Longest port wait and longest head wait over both ports and channels."""
        return max(self.longest.values()), max(self.head_longest.values())


# -----------------------------------------------------------------------------
# Reference memory for mission data
# -----------------------------------------------------------------------------
class MissionMemory:
    """Byte memory built from mission writes, for reads and the controller."""

    def __init__(self):
        self.bytes = {}

    def apply_write(self, request, beats=None):
        for beat, address in enumerate(beat_addresses(request.addr, request.len, request.size, request.burst)):
            if beats is not None and beat not in beats:
                continue
            data, strb, _ = request.wdata[beat]
            for lane in beat_lanes(address, request.size):
                if (strb >> lane) & 1:
                    self.bytes[(address - address % DATA_BYTES) + lane] = (data >> (8 * lane)) & 0xFF

    def check_read(self, request, error, beats=None):
        for beat, address in enumerate(beat_addresses(request.addr, request.len, request.size, request.burst)):
            if beat >= len(request.rdata):
                return
            if beats is not None and beat not in beats:
                continue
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
        self.wait = WaitMonitor(self.sampler, list(self.ports.values()), self.forward,
                                order_count=dut.u_share.u_worder.order_count,
                                local_room={"ar": dut.u_share.r_local_room, "aw": dut.u_share.b_local_room},
                                restart=(dut.cfg.window_commit, dut.u_share.offline))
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
        if all(resp == OKAY for resp in request.resp):
            if request.kind == "aw":
                self.memory.apply_write(request)
            else:
                self.memory.check_read(request, self.sampler.error)
            return

        # A burst cut by a refusal or a controller error: only fragments that the controller took
        beats = set()
        for index, part in enumerate(request.parts):
            if part is None or part is REFUSED:
                continue
            first = request.first_beat(index)
            for beat in range(first, first + request.fragments[index][1] + 1):
                if request.kind == "aw" and part.resp == [OKAY]:
                    beats.add(beat)
                elif request.kind == "ar" and beat < len(request.resp) and request.resp[beat] == OKAY:
                    beats.add(beat)
        if request.kind == "aw":
            self.memory.apply_write(request, beats)
        else:
            self.memory.check_read(request, self.sampler.error, beats)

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


# -----------------------------------------------------------------------------
# APB accesses and the window firewall
# -----------------------------------------------------------------------------
class ApbMonitor:
    """Completed APB accesses, passed to listeners as (cycle, write, offset, data, error)."""

    def __init__(self, sampler, dut, prefix="apb"):
        self.signals = {name: getattr(dut, f"{prefix}_{name}") for name in
                        ("psel", "penable", "pready", "pwrite", "paddr", "pwdata", "prdata", "pslverr")}
        self.listeners = []
        sampler.attach(self)

    def on_cycle(self, sampler):
        if sampler.in_reset:
            return
        signals = self.signals
        if sample(signals["psel"]) != 1 or sample(signals["penable"]) != 1 or sample(signals["pready"]) != 1:
            return
        write = sample(signals["pwrite"]) == 1
        offset = sample(signals["paddr"])
        data = sample(signals["pwdata"] if write else signals["prdata"])
        error = sample(signals["pslverr"]) == 1
        for listener in self.listeners:
            listener(sampler.cycle, write, offset, data, error)


class FirewallMonitor:
    """Feeds the firewall scoreboard from the APB port and the forwarding checker."""

    def __init__(self, bench, scoreboard):
        self.scoreboard = scoreboard
        self.apb = ApbMonitor(bench.sampler, bench.dut)
        self.apb.listeners.append(self._apb)
        bench.forward.listeners.append(self._forward)
        self.refused_fragments = []

    def _apb(self, cycle, write, offset, data, error):
        if data is None or offset is None:
            return
        if write:
            self.scoreboard.apb_write(cycle, offset, data, error)
        else:
            self.scoreboard.apb_read(cycle, offset, data)

    def _forward(self, event, *items):
        if event == "forwarded":
            mission, index, request = items
            self.scoreboard.mission_forwarded(mission.kind, request.addr, mission.cycle, request.valid_cycle, request)
        elif event == "bist":
            kind, request = items
            self.scoreboard.bist_request(kind, request.addr, request.valid_cycle, request.cycle, request)
        elif event == "answered":
            mission = items[0]
            for index in mission.refused_parts():
                addr = mission.fragments[index][0]
                if mission.kind == "aw":
                    responses = mission.resp[:1]
                else:
                    first = mission.first_beat(index)
                    responses = mission.resp[first:first + mission.fragments[index][1] + 1]
                self.scoreboard.mission_refused(mission.kind, addr, mission.cycle, mission.done_cycle, responses)
                self.refused_fragments.append((mission, index))


# -----------------------------------------------------------------------------
# BIST share of the data beats
# -----------------------------------------------------------------------------
class ShareMonitor:
    """BIST and total data beats on the controller port, cycle by cycle.

    A data beat is a W beat accepted by the controller or an R beat returned
    by it. W beats are given to the source of their AW in AW order, and a W
    beat that leads its AW is counted in its own cycle once the AW is seen.
    R beats are also kept apart, so each channel can be reported alone.
    """

    def __init__(self, sampler, ddr_prefix="ddr_axi"):
        self.ddr = sampler.port(ddr_prefix)
        self.start = None
        self.bist = []
        self.total = []
        self.read_bist = []
        self.read_total = []
        self.aw_owner = deque()
        self.w_early = deque()
        sampler.attach(self)

    def begin(self, cycle):
        self.start = cycle
        self.bist = []
        self.total = []
        self.read_bist = []
        self.read_total = []

    def on_cycle(self, sampler):
        if sampler.in_reset or self.start is None:
            return
        ddr = self.ddr
        bus = ddr.bus
        index = len(self.total)
        self.bist.append(0)
        self.total.append(0)
        self.read_bist.append(0)
        self.read_total.append(0)
        if ddr.fire["r"]:
            self.total[index] += 1
            self.read_total[index] += 1
            if split_downstream_id(sample(bus["rid"]))[0] == SOURCE_BIST:
                self.bist[index] += 1
                self.read_bist[index] += 1
        if ddr.fire["aw"]:
            self.aw_owner.append([split_downstream_id(sample(bus["awid"]))[0], sample(bus["awlen"]) + 1])
        if ddr.fire["w"]:
            self.w_early.append(index)
        while self.aw_owner and self.w_early:
            beat = self.w_early.popleft()
            owner = self.aw_owner[0]
            self.total[beat] += 1
            if owner[0] == SOURCE_BIST:
                self.bist[beat] += 1
            owner[1] -= 1
            if owner[1] == 0:
                self.aw_owner.popleft()

    def windows(self, first, last, span=4096):
        """Lowest and highest BIST fraction over every window of span cycles in [first, last)."""
        first -= self.start
        last = min(last - self.start, len(self.total))
        if last - first < span:
            raise ValueError(f"only {last - first} cycles measured, a window needs {span}")
        bist = [0]
        total = [0]
        for index in range(len(self.total)):
            bist.append(bist[-1] + self.bist[index])
            total.append(total[-1] + self.total[index])
        lowest = (2.0, None)
        highest = (-1.0, None)
        for begin in range(first, last - span + 1):
            beats = total[begin + span] - total[begin]
            share = (bist[begin + span] - bist[begin]) / beats if beats else 0.0
            if share < lowest[0]:
                lowest = (share, begin + self.start)
            if share > highest[0]:
                highest = (share, begin + self.start)
        beats = total[last] - total[first]
        read_beats = sum(self.read_total[first:last])
        read_bist = sum(self.read_bist[first:last])
        return {"lowest": lowest, "highest": highest, "beats": beats,
                "bist": bist[last] - bist[first], "cycles": last - first,
                "read_beats": read_beats, "read_bist": read_bist,
                "write_beats": beats - read_beats, "write_bist": bist[last] - bist[first] - read_bist}


def requests_touching(bench, byte_addr):
    """Completed mission bursts of every port whose beats cover a byte, for failure reports."""
    lines = []
    for checker in bench.ports.values():
        for request in checker.completed:
            addresses = beat_addresses(request.addr, request.len, request.size, request.burst)
            beats = [index for index, address in enumerate(addresses)
                     if (address - address % DATA_BYTES) + min(beat_lanes(address, request.size)) <= byte_addr
                     < (address - address % DATA_BYTES) + max(beat_lanes(address, request.size)) + 1]
            if not beats:
                continue
            states = ["refused" if part is REFUSED else "none" if part is None else f"fwd@{part.cycle}"
                      for part in request.parts]
            lines.append(f"{request.port} {request.kind} ID {request.id} addr 0x{request.addr:x} len {request.len} "
                         f"size {request.size} burst {request.burst} taken {request.cycle} done {request.done_cycle} "
                         f"beats {beats} resp {sorted(set(request.resp))} fragments {states}")
    return lines
