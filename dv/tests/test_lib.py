# =============================================================================
# test_lib.py : library module tests under random traffic
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CYCLES = 3000


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
INPUTS = [
    "eb_in_valid", "eb_in_data", "eb_out_ready",
    "fifo_in_valid", "fifo_in_data", "fifo_out_ready",
    "fifo1_in_valid", "fifo1_in_data", "fifo1_out_ready",
    "fork_in_valid", "fork_out_ready", "join_in_valid", "join_out_ready",
]
for ram in ["ram128", "ram1024", "ramwide", "ramflop"]:
    INPUTS += [f"{ram}_{name}" for name in ["wr_en", "wr_addr", "wr_data", "rd_en", "rd_addr"]]
for ram in ["sp256", "spflop"]:
    INPUTS += [f"{ram}_{name}" for name in ["en", "we", "addr", "wdata"]]


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def next_cycle(dut):
    # Inputs change 100 ps after the edge
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")


class StreamTest:
    """Random source and sink around one valid/ready queue"""

    def __init__(self, dut, prefix, valid_rate, ready_rate, width=16):
        self.dut = dut
        self.prefix = prefix
        self.valid_rate = valid_rate
        self.ready_rate = ready_rate
        self.width = width
        self.sent = []
        self.received = []
        self.offer = None
        self.stalled_out = None
        self.occupancy = 0

    def port(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    async def run(self, cycles, count_check=None):
        occupancy = self.occupancy
        for _ in range(cycles):
            await next_cycle(self.dut)
            if self.offer is None and random.random() < self.valid_rate:
                self.offer = random.getrandbits(self.width)
            self.port("in_valid").value = int(self.offer is not None)
            if self.offer is not None:
                self.port("in_data").value = self.offer
            self.port("out_ready").value = int(random.random() < self.ready_rate)

            await FallingEdge(self.dut.clk)
            in_fire = self.offer is not None and int(self.port("in_ready").value)
            out_valid = int(self.port("out_valid").value)
            out_fire = out_valid and int(self.port("out_ready").value)
            data = int(self.port("out_data").value) if out_valid else None
            if self.stalled_out is not None:
                assert out_valid, f"{self.prefix}: out_valid dropped while stalled"
                assert data == self.stalled_out, f"{self.prefix}: out_data moved while stalled"
            self.stalled_out = data if out_valid and not out_fire else None
            if count_check is not None:
                assert int(self.port("count").value) == occupancy, \
                    f"{self.prefix}: count {int(self.port('count').value)}, held {occupancy}"
                assert int(self.port("in_ready").value) == int(occupancy < count_check)
                assert out_valid == int(occupancy > 0)
            if out_fire:
                self.received.append(data)
                occupancy -= 1
            if in_fire:
                self.sent.append(self.offer)
                self.offer = None
                occupancy += 1
        self.occupancy = occupancy
        return occupancy

    async def drain(self, limit=50):
        self.valid_rate = 0.0
        self.ready_rate = 1.0
        for _ in range(limit):
            await self.run(1)
            if self.offer is None and len(self.received) == len(self.sent):
                break

    def check(self):
        assert self.received == self.sent, \
            f"{self.prefix}: {len(self.sent)} sent, {len(self.received)} received, order or data differ"


# -----------------------------------------------------------------------------
# Elastic buffer
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_eb_random(dut):
    """Elastic buffer keeps order with no loss or duplication under random traffic"""
    await start(dut)
    random.seed(21)
    stream = StreamTest(dut, "eb", 0.5, 0.5)
    for valid_rate, ready_rate in [(0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 0.7), (0.8, 1.0)]:
        stream.valid_rate, stream.ready_rate = valid_rate, ready_rate
        occupancy = await stream.run(CYCLES // 5)
        assert 0 <= occupancy <= 2
    await stream.drain()
    stream.check()
    assert len(stream.sent) > CYCLES // 4


@cocotb.test()
async def test_eb_throughput(dut):
    """Elastic buffer passes one token a cycle when the output never stalls"""
    await start(dut)
    random.seed(22)
    stream = StreamTest(dut, "eb", 1.0, 1.0)
    await stream.run(5)
    first = len(stream.received)
    await stream.run(500)
    assert len(stream.received) - first == 500, f"{len(stream.received) - first} of 500"

    # After a stall of any length the buffer holds two tokens and resumes at full rate
    stream.ready_rate = 0.0
    await stream.run(7)
    assert len(stream.sent) - len(stream.received) == 2
    stream.ready_rate = 1.0
    await stream.run(1)
    first = len(stream.received)
    await stream.run(200)
    assert len(stream.received) - first == 200
    await stream.drain()
    stream.check()


# -----------------------------------------------------------------------------
# FIFO
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_fifo_random(dut):
    """FIFO keeps order, count and flags under random traffic"""
    await start(dut)
    random.seed(23)
    for prefix, depth in [("fifo", 5), ("fifo1", 1)]:
        stream = StreamTest(dut, prefix, 0.5, 0.5)
        for valid_rate, ready_rate in [(0.5, 0.5), (0.9, 0.2), (0.2, 0.9), (1.0, 1.0), (1.0, 0.0)]:
            stream.valid_rate, stream.ready_rate = valid_rate, ready_rate
            await stream.run(CYCLES // 10, count_check=depth)
        await stream.drain()
        stream.check()
        assert len(stream.sent) > CYCLES // 20


@cocotb.test()
async def test_fifo_throughput(dut):
    """FIFO passes one token a cycle while neither full nor empty"""
    await start(dut)
    random.seed(24)
    stream = StreamTest(dut, "fifo", 1.0, 1.0)
    await stream.run(5, count_check=5)
    first = len(stream.received)
    await stream.run(300, count_check=5)
    assert len(stream.received) - first == 300
    await stream.drain()
    stream.check()


# -----------------------------------------------------------------------------
# Fork and join
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_fork(dut):
    """Each branch takes every token once, the input moves when all have it"""
    await start(dut)
    random.seed(25)
    tokens = 0
    taken = [0, 0, 0]
    holding = False
    has = [False, False, False]
    for _ in range(CYCLES):
        await next_cycle(dut)
        if not holding and random.random() < 0.7:
            holding = True
            has = [False, False, False]
        dut.fork_in_valid.value = int(holding)
        ready = [int(random.random() < 0.5) for _ in range(3)]
        dut.fork_out_ready.value = sum(r << i for i, r in enumerate(ready))

        await FallingEdge(dut.clk)
        valid = int(dut.fork_out_valid.value)
        for branch in range(3):
            branch_valid = valid >> branch & 1
            assert branch_valid == int(holding and not has[branch]), \
                f"branch {branch} valid {branch_valid}"
            if branch_valid and ready[branch]:
                has[branch] = True
                taken[branch] += 1
        in_ready = int(dut.fork_in_ready.value)
        if holding:
            assert in_ready == int(all(has)), "input ready before every branch took it"
        if holding and in_ready:
            tokens += 1
            holding = False
    assert all(t in (tokens, tokens + 1) for t in taken), f"{tokens} tokens, {taken}"
    assert tokens > CYCLES // 10


@cocotb.test()
async def test_join(dut):
    """Join is valid when every input is, and takes all inputs together"""
    await start(dut)
    random.seed(26)
    for _ in range(500):
        valid = random.getrandbits(3)
        ready = random.getrandbits(1)
        dut.join_in_valid.value = valid
        dut.join_out_ready.value = ready
        await Timer(100, unit="ps")
        all_valid = int(valid == 7)
        assert int(dut.join_out_valid.value) == all_valid
        assert int(dut.join_in_ready.value) == (7 if all_valid and ready else 0)


# -----------------------------------------------------------------------------
# RAM wrappers
# -----------------------------------------------------------------------------
async def ram_1r1w(dut, prefix, width, depth, cycles):
    def port(name):
        return getattr(dut, f"{prefix}_{name}")

    model = {}
    expected = None
    collisions = 0
    for cycle in range(cycles):
        await next_cycle(dut)
        if expected is not None:
            got = int(port("rd_data").value)
            assert got == expected, f"{prefix}: read 0x{got:x}, expected 0x{expected:x}"
            expected = None

        # Fill first so that later reads see written words
        write = cycle < depth or random.random() < 0.5
        write_addr = cycle if cycle < depth else random.randrange(depth)
        read = cycle >= depth and random.random() < 0.7
        read_addr = random.randrange(depth)
        if read and write and random.random() < 0.2:
            read_addr = write_addr
        write_data = random.getrandbits(width)

        port("wr_en").value = int(write)
        port("wr_addr").value = write_addr
        port("wr_data").value = write_data
        port("rd_en").value = int(read)
        port("rd_addr").value = read_addr

        # A read of the word written in the same cycle returns the old word
        if read:
            expected = model[read_addr]
            collisions += int(write and read_addr == write_addr)
        if write:
            model[write_addr] = write_data
    await next_cycle(dut)
    port("wr_en").value = 0
    port("rd_en").value = 0
    if expected is not None:
        assert int(port("rd_data").value) == expected
    assert collisions > 0, f"{prefix}: no read-during-write case"


@cocotb.test()
async def test_ram_1r1w(dut):
    """1R1W wrappers against a Python array, macro tiles and flops"""
    await start(dut)
    random.seed(27)
    await ram_1r1w(dut, "ram128", 64, 128, 1200)
    await ram_1r1w(dut, "ram1024", 64, 1024, 4000)
    await ram_1r1w(dut, "ramwide", 100, 256, 2000)
    await ram_1r1w(dut, "ramflop", 16, 32, 600)


async def ram_sp(dut, prefix, width, depth, cycles):
    def port(name):
        return getattr(dut, f"{prefix}_{name}")

    model = {}
    expected = None
    for cycle in range(cycles):
        await next_cycle(dut)
        if expected is not None:
            got = int(port("rdata").value)
            assert got == expected, f"{prefix}: read 0x{got:x}, expected 0x{expected:x}"
            expected = None
        if cycle < depth:
            enable, write, address = 1, 1, cycle
        else:
            enable = int(random.random() < 0.8)
            write = int(random.random() < 0.4)
            address = random.randrange(depth)
        data = random.getrandbits(width)
        port("en").value = enable
        port("we").value = write
        port("addr").value = address
        port("wdata").value = data
        if enable and write:
            model[address] = data
        elif enable:
            expected = model[address]
    await next_cycle(dut)
    port("en").value = 0
    if expected is not None:
        assert int(port("rdata").value) == expected


@cocotb.test()
async def test_ram_sp(dut):
    """Single-port wrappers against a Python array, macro and flops"""
    await start(dut)
    random.seed(28)
    await ram_sp(dut, "sp256", 256, 256, 1500)
    await ram_sp(dut, "spflop", 32, 16, 400)


# -----------------------------------------------------------------------------
# Reset under traffic
# -----------------------------------------------------------------------------
async def reset_one_cycle(dut):
    # rst_n is low for exactly one rising edge
    await next_cycle(dut)
    dut.rst_n.value = 0
    await next_cycle(dut)
    dut.rst_n.value = 1


async def queue_reset(dut, prefix, depth, count_check=None):
    stream = StreamTest(dut, prefix, 0.9, 0.3)
    await stream.run(60, count_check=count_check)
    stream.valid_rate, stream.ready_rate = 1.0, 0.0
    held = await stream.run(depth + 2, count_check=count_check)
    assert held == depth, f"{prefix}: {held} of {depth} slots filled before the reset"

    # The offer stays valid through the reset, with the output ready
    stream.port("out_ready").value = 1
    await reset_one_cycle(dut)

    # First cycle after the reset: empty, and a new token is taken
    token = random.getrandbits(16)
    stream.port("in_valid").value = 1
    stream.port("in_data").value = token
    await FallingEdge(dut.clk)
    assert int(stream.port("out_valid").value) == 0, f"{prefix}: token kept through reset"
    assert int(stream.port("in_ready").value) == 1, f"{prefix}: not ready after reset"
    if count_check is not None:
        assert int(stream.port("count").value) == 0, f"{prefix}: count kept through reset"

    fresh = StreamTest(dut, prefix, 0.6, 0.6)
    fresh.sent = [token]
    fresh.occupancy = 1
    await fresh.run(300, count_check=count_check)
    await fresh.drain()
    fresh.check()


@cocotb.test()
async def test_eb_reset(dut):
    """Elastic buffer: reset while full and offered, token in the first cycle after it"""
    await start(dut)
    random.seed(29)
    await queue_reset(dut, "eb", 2)


@cocotb.test()
async def test_fifo_reset(dut):
    """FIFO: reset while full and offered, token in the first cycle after it"""
    await start(dut)
    random.seed(30)
    await queue_reset(dut, "fifo", 5, count_check=5)
    await queue_reset(dut, "fifo1", 1, count_check=1)


@cocotb.test()
async def test_fork_reset(dut):
    """Fork: a token taken by one branch before a reset is forgotten after it"""
    await start(dut)
    random.seed(31)
    await next_cycle(dut)
    dut.fork_in_valid.value = 1
    dut.fork_out_ready.value = 0b001
    await FallingEdge(dut.clk)
    assert int(dut.fork_out_valid.value) == 0b111
    await next_cycle(dut)
    dut.fork_out_ready.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.fork_out_valid.value) == 0b110, "branch 0 did not take the token"

    await reset_one_cycle(dut)
    await FallingEdge(dut.clk)
    assert int(dut.fork_out_valid.value) == 0b111, "branch state kept through reset"
    assert int(dut.fork_in_ready.value) == 0

    # Random traffic from the first cycle after the reset
    holding = True
    has = [False, False, False]
    tokens = 0
    for cycle in range(600):
        if cycle:
            await next_cycle(dut)
            if not holding and random.random() < 0.7:
                holding = True
                has = [False, False, False]
        dut.fork_in_valid.value = int(holding)
        ready = [int(random.random() < 0.5) for _ in range(3)]
        dut.fork_out_ready.value = sum(r << i for i, r in enumerate(ready))
        await FallingEdge(dut.clk)
        valid = int(dut.fork_out_valid.value)
        for branch in range(3):
            branch_valid = valid >> branch & 1
            assert branch_valid == int(holding and not has[branch]), \
                f"branch {branch} valid {branch_valid} in cycle {cycle}"
            if branch_valid and ready[branch]:
                has[branch] = True
        if holding and int(dut.fork_in_ready.value):
            assert all(has)
            tokens += 1
            holding = False
    assert tokens > 50
