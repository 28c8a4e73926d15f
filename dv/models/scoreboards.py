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
