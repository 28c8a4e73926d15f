# ============================================================================
# scoreboards.py : ordering, ID and request-format scoreboards
# ============================================================================

from collections import defaultdict, deque

from ow_ref import bus_to_burst

SOURCE_BIST = 0
LOCAL_BITS  = 7
FULL_STRB   = (1 << 64) - 1


def source_of(axi_id):
    return axi_id >> LOCAL_BITS


class Scoreboard:
    def __init__(self, name):
        self.name = name
        self.errors = []
        self.checks = 0

    def fail(self, text):
        if len(self.errors) < 50:
            self.errors.append(f"{self.name}: {text}")

    def report(self):
        return self.errors


# ============================================================================
# Program order
# ============================================================================
class OrderScoreboard(Scoreboard):
    """At each BIST read, the fault-free store must hold the last write in program order.

    The controller samples the shadow word at the moment it takes the read data,
    so a read that overtook its write, or a write that overtook its read, shows
    here whatever the faults do.
    """

    def __init__(self, reference):
        super().__init__("order")
        self.reference = reference
        self.labels = {}

    def on_ar(self, beat, read):
        self.labels[beat.axi_id] = read

    def on_r(self, beat):
        read = self.labels.pop(beat.axi_id, None)
        if read is None or beat.resp != 0:
            return
        self.checks += 1
        wanted = self.reference.order.last_write_data(read)
        if wanted is None:
            return
        if beat.clean != wanted:
            diff = bus_to_burst(beat.clean ^ wanted)
            self.fail(f"read of {beat.addr:#x} (element {read.step.element}, op {read.op}, "
                      f"iteration {read.step.iteration}) saw data other than the last "
                      f"write in program order, burst diff {diff:#x}")


# ============================================================================
# IDs
# ============================================================================
class IdScoreboard(Scoreboard):
    """Every request ID gets exactly one response, per source and channel."""

    def __init__(self):
        super().__init__("ids")
        self.reads = defaultdict(int)
        self.writes = defaultdict(int)
        self.expected_strays = defaultdict(int)

    def expect_stray(self, kind, axi_id):
        self.expected_strays[(kind, axi_id)] += 1

    def on_ar(self, beat):
        if source_of(beat.axi_id) == SOURCE_BIST and self.reads[beat.axi_id]:
            self.fail(f"BIST read ID {beat.axi_id:#x} reused while outstanding")
        self.reads[beat.axi_id] += 1

    def on_aw(self, beat):
        if source_of(beat.axi_id) == SOURCE_BIST and self.writes[beat.axi_id]:
            self.fail(f"BIST write ID {beat.axi_id:#x} reused while outstanding")
        self.writes[beat.axi_id] += 1

    def on_r(self, beat):
        if not beat.last:
            return
        self._retire(self.reads, "r", beat.axi_id)

    def on_b(self, beat):
        self._retire(self.writes, "b", beat.axi_id)

    def _retire(self, table, kind, axi_id):
        self.checks += 1
        if self.expected_strays[(kind, axi_id)]:
            self.expected_strays[(kind, axi_id)] -= 1
            return
        if table[axi_id] <= 0:
            self.fail(f"{kind.upper()} response for ID {axi_id:#x} that is not outstanding")
            return
        table[axi_id] -= 1

    def outstanding(self, source=None):
        total = 0
        for table in (self.reads, self.writes):
            for axi_id, count in table.items():
                if source is None or source_of(axi_id) == source:
                    total += count
        return total


# ============================================================================
# Request format
# ============================================================================
class RequestScoreboard(Scoreboard):
    """BIST requests are single raw beats; mission requests carry no raw flag."""

    def __init__(self):
        super().__init__("requests")
        self.w_owner = deque()
        self.w_pending = deque()
        self.bist_reads = 0
        self.bist_writes = 0

    def _check_address(self, beat, channel):
        self.checks += 1
        if source_of(beat.axi_id) == SOURCE_BIST:
            fields = (beat.length, beat.size, beat.burst, beat.lock, beat.cache, beat.prot,
                      beat.qos, beat.user, beat.addr & 63)
            if fields != (0, 6, 1, 0, 0, 0, 0, 1, 0):
                self.fail(f"BIST {channel} ID {beat.axi_id:#x} addr {beat.addr:#x} "
                          f"(len, size, burst, lock, cache, prot, qos, user, offset) = {fields}")
            return True
        if source_of(beat.axi_id) == 3:
            self.fail(f"{channel} with unused source 3, ID {beat.axi_id:#x}")
        if beat.user:
            self.fail(f"mission {channel} ID {beat.axi_id:#x} with the raw flag set")
        return False

    def on_ar(self, beat):
        if self._check_address(beat, "AR"):
            self.bist_reads += 1

    def on_aw(self, beat):
        bist = self._check_address(beat, "AW")
        if bist:
            self.bist_writes += 1
        self.w_owner.append([bist, beat.length + 1, beat.axi_id])
        self._drain()

    def on_w(self, beat):
        # W can lead its AW, so a beat is checked once its owner is known
        self.w_pending.append(beat)
        self._drain()

    def _drain(self):
        while self.w_pending and self.w_owner:
            self._check_w(self.w_pending.popleft())

    def _check_w(self, beat):
        owner = self.w_owner[0]
        bist, remaining, axi_id = owner
        owner[1] -= 1
        last_expected = owner[1] == 0
        if last_expected:
            self.w_owner.popleft()
        if bool(beat.last) != last_expected:
            self.fail(f"W for ID {axi_id:#x}: wlast {beat.last}, expected {int(last_expected)}")
        if bist and beat.strb != FULL_STRB:
            self.fail(f"BIST W for ID {axi_id:#x} with wstrb {beat.strb:#x}")
        if not bist and beat.user:
            self.fail(f"mission W for ID {axi_id:#x} with wuser {beat.user:#x}")


# ============================================================================
# Window firewall
# ============================================================================
WINDOWS            = 4
MODE_OFFLINE       = 0
OFFSET_MODE        = 0x008
OFFSET_MAP         = 0x080
OFFSET_WINDOW      = 0x100
OFFSET_COMMIT      = 0x140
OFFSET_WIN_STATUS  = 0x144
STATUS_PENDING     = 1 << 9
RESP_DECERR        = 3
MODE_SETTLE_CYCLES = 2


class WindowSet:
    """One committed window set and what the ports tell of its activation."""

    def __init__(self, cycle, windows):
        self.commit_cycle = cycle
        self.windows = [tuple(window) for window in windows]
        self.active_lo = cycle + 1
        self.active_hi = None
        self.release_hi = {}
        self.held_seen = {}

    def valid_mask(self):
        return sum(1 << slot for slot, window in enumerate(self.windows) if window[0])


def window_holds(window, rank, row):
    valid, window_rank, first, last = window
    return bool(valid) and window_rank == rank and first <= row <= last


class FirewallScoreboard(Scoreboard):
    """Closed windows from the APB writes seen, and every request judged against them.

    The set committed by a WINDOW_COMMIT write becomes active at the earliest
    in the cycle after the write. A WINDOW_STATUS read showing no pending set
    bounds the activation of the last commit from above, and its held bits
    bound the release of the old versions. With these bounds a mission
    fragment is judged strictly: it is a violation when it was taken at its
    port after its window was surely active and reached the controller
    before the old version could have been released. BIST requests and
    refusals are judged leniently: each needs one window version that could
    have been in the BIST set, or closed, at that time. A BIST request into a
    window new in its set is an error before the last response of the
    mission fragments that reached the controller before that set could be
    active, because those fragments are surely in the drain.
    """

    def __init__(self, address_map):
        super().__init__("firewall")
        self.map = address_map
        self.shadow = [[0, 0, 0, 0] for _ in range(WINDOWS)]
        self.sets = [WindowSet(-1, [(0, 0, 0, 0)] * WINDOWS)]
        self.sets[0].active_hi = 0
        self.modes = [(0, 1)]
        self.forwarded = []
        self.refused = []
        self.bist = []
        self.mission_fragments = []
        self.status_reads = []
        self._drain_memo = {}
        self._hold_memo = {}
        self.bist_requests = []
        self.window_rows_forwarded = 0

    # APB
    def apb_write(self, cycle, offset, value, error):
        if error:
            return
        if offset == OFFSET_MODE:
            self.modes.append((cycle, value & 3))
        elif OFFSET_MAP <= offset < OFFSET_MAP + 32:
            select = list(self.map.select)
            for k in range(4):
                bit = 4 * ((offset - OFFSET_MAP) // 4) + k
                if bit < len(select):
                    select[bit] = (value >> (8 * k)) & 0x3F
            self.map = type(self.map)(select)
        elif OFFSET_WINDOW <= offset < OFFSET_WINDOW + 16 * WINDOWS:
            slot, word = divmod(offset - OFFSET_WINDOW, 16)
            if word == 0:
                self.shadow[slot][0] = value & 1
                self.shadow[slot][1] = (value >> 4) & 3
            elif word == 4:
                self.shadow[slot][2] = value & 0x1FFFF
            elif word == 8:
                self.shadow[slot][3] = value & 0x1FFFF
        elif offset == OFFSET_COMMIT:
            self.sets.append(WindowSet(cycle, self.shadow))

    def apb_read(self, cycle, offset, value):
        if offset != OFFSET_WIN_STATUS:
            return
        self.status_reads.append((cycle, value))
        latest = max((index for index, window_set in enumerate(self.sets)
                      if window_set.commit_cycle < cycle), default=0)
        window_set = self.sets[latest]

        if value & STATUS_PENDING:
            return
        if value & 0xF != window_set.valid_mask():
            self.fail(f"cycle {cycle}: WINDOW_STATUS 0x{value:03x} with no pending set, active bits expected "
                      f"0x{window_set.valid_mask():x} from the commit at cycle {window_set.commit_cycle}")
            return
        if window_set.active_hi is None:
            window_set.active_hi = cycle
        held = (value >> 4) & 0xF
        for slot in range(WINDOWS):
            if held >> slot & 1:
                window_set.held_seen[slot] = max(window_set.held_seen.get(slot, cycle), cycle)
            elif slot not in window_set.release_hi:
                window_set.release_hi[slot] = cycle

    # Events from the ports
    def mode_at(self, cycle):
        """MODE in force at a cycle, or None within the settling cycles of a change."""
        mode = 1
        for when, value in self.modes:
            if when <= cycle:
                if cycle <= when + MODE_SETTLE_CYCLES:
                    return None
                mode = value
        return mode

    def mission_forwarded(self, kind, addr, accept_cycle, valid_cycle, fragment):
        phys = self.map.decode(addr)
        self.forwarded.append((kind, addr, phys.rank, phys.row, accept_cycle, valid_cycle, fragment))
        self.mission_fragments.append(fragment)

    def mission_refused(self, kind, addr, accept_cycle, done_cycle, responses):
        phys = self.map.decode(addr)
        self.refused.append((kind, addr, phys.rank, phys.row, accept_cycle, done_cycle, tuple(responses)))

    def bist_request(self, kind, addr, valid_cycle, fire_cycle, request=None):
        phys = self.map.decode(addr)
        self.bist.append((kind, addr, phys.rank, phys.row, valid_cycle, fire_cycle))
        if request is not None:
            self.bist_requests.append(request)

    # Window versions
    def _end_lower(self, index, slot):
        """Earliest cycle at which the version of a slot in set index can stop being closed.

        A changed window is held at least until its set is active and every
        BIST request of its own rows that reached the controller before then
        has its answer. Each window is released on its own, so requests of
        other windows do not extend the hold.
        """
        window = self.sets[index].windows[slot]
        for later in range(index + 1, len(self.sets)):
            if self.sets[later].windows[slot] != window:
                held = self.sets[later].held_seen.get(slot)
                return max(self.sets[later].active_lo, held or 0, self._bist_answered(later, index, slot))
        return None

    def _bist_answered(self, later, index, slot):
        """Last answer of the requests that surely belong to a window version, sent before set later could be active.

        A request belongs to the windows that hold its element's whole range.
        One that lies in this version and in no other valid window of its set
        can only belong to this version.
        """
        key = (later, index, slot)
        if key not in self._hold_memo:
            active_lo = self.sets[later].active_lo
            window = self.sets[index].windows[slot]
            others = [other for number, other in enumerate(self.sets[index].windows) if number != slot]
            last = 0
            for request in self.bist_requests:
                if request.cycle >= active_lo:
                    continue
                phys = self.map.decode(request.addr)
                if not window_holds(window, phys.rank, phys.row):
                    continue
                if any(window_holds(other, phys.rank, phys.row) for other in others):
                    continue
                last = max(last, request.done_cycle)
            self._hold_memo[key] = last
        return self._hold_memo[key]

    def _end_upper(self, index, slot):
        """Latest cycle at which the version can still be closed, or None when unknown."""
        window = self.sets[index].windows[slot]
        for later in range(index + 1, len(self.sets)):
            if self.sets[later].windows[slot] != window:
                return self.sets[later].release_hi.get(slot)
        return None

    def _previous_known(self, index):
        for earlier in range(index - 1, -1, -1):
            if self.sets[earlier].active_hi is not None:
                return earlier, all(self.sets[between].active_hi is not None
                                    for between in range(earlier + 1, index))
        return None, False

    def _drain_end(self, index):
        """Last controller answer of mission fragments that surely were in the drain of set index."""
        if index in self._drain_memo:
            return self._drain_memo[index]
        self._drain_memo[index] = self._drain_scan(index)
        return self._drain_memo[index]

    def _drain_scan(self, index):
        active_lo = self.sets[index].active_lo
        ends = [fragment.done_cycle for fragment in self.mission_fragments if fragment.cycle < active_lo]
        if any(end < 0 for end in ends):
            return float("inf")
        return max(ends, default=0)

    def _new_window(self, index, slot):
        earlier, certain = self._previous_known(index)
        if earlier is None or not certain:
            return False
        return self.sets[earlier].windows[slot] != self.sets[index].windows[slot]

    def _possibly_closed(self, rank, row, first, last, drain=False):
        """Some version holding the row could be closed (or in the BIST set) within [first, last]."""
        for index, window_set in enumerate(self.sets):
            for slot, window in enumerate(window_set.windows):
                if not window_holds(window, rank, row) or window_set.active_lo > last:
                    continue
                end = self._end_upper(index, slot)
                if end is not None and end < first:
                    continue
                if drain and self._new_window(index, slot) and last < self._drain_end(index):
                    # only the unchanged or held versions admit the BIST during the drain
                    continue
                return True
        return False

    # Checks
    def finish(self):
        """Judge every request seen. Returns the errors."""
        for kind, addr, rank, row, accept, valid, _ in self.forwarded:
            mode = self.mode_at(valid)
            if mode is None or mode == MODE_OFFLINE:
                continue
            self.checks += 1
            if any(window_holds(window, rank, row) for window_set in self.sets for window in window_set.windows):
                self.window_rows_forwarded += 1
            for index, window_set in enumerate(self.sets):
                if window_set.active_hi is None or window_set.active_hi >= accept:
                    continue
                for slot, window in enumerate(window_set.windows):
                    if not window_holds(window, rank, row):
                        continue
                    end = self._end_lower(index, slot)
                    if end is None or valid < end:
                        self.fail(f"mission {kind} fragment 0x{addr:x} (rank {rank}, row {row}) taken at cycle "
                                  f"{accept} reached the controller at cycle {valid} inside window {slot} "
                                  f"{window[1:]}, active by cycle {window_set.active_hi}")
                        break
        for kind, addr, rank, row, accept, done, responses in self.refused:
            mode = self.mode_at(accept)
            if mode is None or self.mode_at(done) is None or mode != self.mode_at(done):
                continue
            if mode == MODE_OFFLINE:
                continue
            self.checks += 1
            if any(code != RESP_DECERR for code in responses):
                self.fail(f"mission {kind} fragment 0x{addr:x} refused in a window answered {list(responses)}, "
                          f"expected DECERR")
            if not self._possibly_closed(rank, row, accept, done):
                self.fail(f"mission {kind} fragment 0x{addr:x} (rank {rank}, row {row}) taken at cycle {accept} "
                          f"was refused, but no window could hold it before cycle {done}")
        for kind, addr, rank, row, valid, fire in self.bist:
            mode = self.mode_at(valid)
            if mode is None or mode == MODE_OFFLINE:
                continue
            self.checks += 1
            if not self._possibly_closed(rank, row, valid, fire, drain=True):
                self.fail(f"BIST {kind} 0x{addr:x} (rank {rank}, row {row}) at cycle {fire} lies in no window of "
                          f"the BIST set")
        return self.errors

    def violations(self):
        """Refused mission fragments in online and diagnostic mode, as VIOL_COUNT counts them."""
        return [item for item in self.refused
                if self.mode_at(item[4]) not in (None, MODE_OFFLINE)]


# ============================================================================
# Self-check
# ============================================================================
class _Fragment:
    def __init__(self, cycle, done_cycle, addr=0):
        self.cycle = cycle
        self.done_cycle = done_cycle
        self.addr = addr


def _firewall_case(steps):
    from ow_ref import AddressMap
    firewall = FirewallScoreboard(AddressMap())
    for step in steps:
        kind, arguments = step[0], step[1:]
        if kind == "write":
            firewall.apb_write(*arguments, 0)
        elif kind == "read":
            firewall.apb_read(*arguments)
        elif kind == "mission":
            addr, accept, valid, done = arguments
            firewall.mission_forwarded("ar", addr, accept, valid, _Fragment(valid, done))
        elif kind == "refused":
            firewall.mission_refused("ar", *arguments)
        elif kind == "bist":
            addr, fire, done = arguments
            firewall.bist_request("ar", addr, fire - 1, fire, _Fragment(fire, done, addr))
        elif kind == "drain":
            firewall.mission_fragments.append(_Fragment(*arguments))
    return firewall.finish()


def self_check():
    row = 1 << 17
    window0 = [("write", 10, 0x100, 1), ("write", 12, 0x104, 0), ("write", 14, 0x108, 7),
               ("write", 20, 0x140, 1), ("read", 30, 0x144, 0x001)]
    cases = {
        "clean": (window0 + [("mission", 9 * row, 40, 45, 60), ("bist", 1 * row, 81, 90),
                             ("refused", 2 * row, 50, 70, [3])], 0),
        "mission into an active window": (window0 + [("mission", 3 * row, 40, 45, 60)], 1),
        "refused outside every window": (window0 + [("refused", 20 * row, 50, 70, [3])], 1),
        "refused with SLVERR": (window0 + [("refused", 2 * row, 50, 70, [2])], 1),
        "BIST outside the windows": (window0 + [("bist", 30 * row, 81, 90)], 1),
        "BIST after the removal": (window0 + [("write", 95, 0x100, 0), ("write", 100, 0x140, 1),
                                              ("read", 120, 0x144, 0), ("mission", 3 * row, 130, 135, 150),
                                              ("bist", 2 * row, 141, 150)], 1),
        "held while a BIST write is open": (window0 + [("bist", 5 * row, 90, 200), ("write", 95, 0x108, 3),
                                                       ("write", 100, 0x140, 1), ("read", 110, 0x144, 0x011),
                                                       ("mission", 5 * row, 150, 160, 170),
                                                       ("mission", 6 * row, 150, 210, 220)], 1),
        "BIST into a draining window": (window0 + [("write", 240, 0x110, 1), ("write", 242, 0x114, 50),
                                                   ("write", 244, 0x118, 60), ("drain", 245, 300),
                                                   ("write", 250, 0x140, 1), ("read", 255, 0x144, 0x103),
                                                   ("bist", 55 * row, 260, 270), ("bist", 55 * row, 310, 320)], 1),
        "window 1 released beside open BIST writes of window 0": (
            window0 + [("write", 22, 0x110, 1), ("write", 24, 0x114, 20), ("write", 26, 0x118, 29),
                       ("write", 28, 0x140, 1), ("read", 40, 0x144, 0x003), ("bist", 5 * row, 90, 200),
                       ("write", 95, 0x114, 40), ("write", 97, 0x118, 49), ("write", 100, 0x140, 1),
                       ("read", 110, 0x144, 0x003), ("mission", 25 * row, 150, 160, 170)], 0),
        "status without the committed set": (window0 + [("write", 40, 0x100, 0), ("write", 50, 0x140, 1),
                                                        ("read", 60, 0x144, 0x001)], 1),
    }
    failures = 0
    for name, (steps, expected) in cases.items():
        errors = _firewall_case(steps)
        if len(errors) != expected:
            failures += 1
            print(f"FAIL  firewall {name}: {len(errors)} errors, expected {expected}: {errors}")
    print(f"firewall scoreboard: {len(cases) - failures} of {len(cases)} cases as expected")
    return failures == 0


if __name__ == "__main__":
    import sys
    sys.exit(0 if self_check() else 1)
