# ============================================================================
# test_addr.py : address map encoder and decoder
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

# ============================================================================
# Layouts
# ============================================================================
PHYS_W = 30
AXI_W = 40
SEL_W = 6
STEP_W = 107           # phys, addr, ops, op count, background, element,
STEP_ADDR_LSB = 37     # iteration, fence, row order
STEP_PHYS_LSB = 77
RET_W = 642            # addr on top of 602 bits passed along
DEC_W = 632            # phys on top of the same 602 bits
PASS_W = 602

# Reset map of the specification, physical bit i to AXI bit
RESET_MAP = ([6 + i for i in range(7)] +          # column
             [17 + i for i in range(17)] +        # row
             [15, 16] +                           # bank
             [13, 14] +                           # bank group
             [34, 35])                            # rank


def pack_map(selects):
    value = 0
    for i, sel in enumerate(selects):
        value |= sel << (SEL_W * i)
    return value


def random_map(rng):
    """A map that passes the map check: selects 6 to 39, all different, rank
    and row selects 12 or above."""
    while True:
        picks = rng.sample(range(6, 40), PHYS_W)
        high = [i for i in range(7, 24)] + [28, 29]
        if all(picks[i] >= 12 for i in high):
            return picks


def encode(selects, phys):
    addr = 0
    for i, sel in enumerate(selects):
        if (phys >> i) & 1:
            addr |= 1 << sel
    return addr


def decode(selects, addr):
    phys = 0
    for i, sel in enumerate(selects):
        if sel < AXI_W and (addr >> sel) & 1:
            phys |= 1 << i
    return phys


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


# ============================================================================
# Testbench
# ============================================================================
async def bench_up(dut, selects):
    cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
    dut.rst_n.value = 0
    for name in ("step_in_valid", "step_in", "step_out_ready", "ret_in_valid",
                 "ret_in"):
        getattr(dut, name).value = 0
    dut.ret_out_ready.value = 1
    dut.map.value = pack_map(selects)
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def stream_steps(dut, rng, selects, count):
    """Random steps in with random gaps, random backpressure out. Returns the
    steps sent and the steps received, in order."""
    pending = [rng.getrandbits(STEP_W) for _ in range(count)]
    sent, seen = [], []
    current = None
    for _ in range(count * 8):
        await FallingEdge(dut.clk)
        if current is None and pending and rng.random() < 0.7:
            current = pending.pop(0)
        dut.step_in_valid.value = int(current is not None)
        dut.step_in.value = current if current is not None else 0
        out_ready = int(rng.random() < 0.6)
        dut.step_out_ready.value = out_ready
        await ReadOnly()
        if current is not None and int(dut.step_in_ready.value):
            sent.append(current)
            current = None
        if int(dut.step_out_valid.value) and out_ready:
            seen.append(int(dut.step_out.value))
        if not pending and current is None and len(seen) == len(sent) == count:
            break
    return sent, seen


def expected_step(selects, step):
    phys = field(step, STEP_PHYS_LSB, PHYS_W)
    mask = ((1 << AXI_W) - 1) << STEP_ADDR_LSB
    return (step & ~mask) | (encode(selects, phys) << STEP_ADDR_LSB)


async def check_map(dut, rng, selects, label):
    await FallingEdge(dut.clk)
    dut.map.value = pack_map(selects)

    # Encoder stream
    sent, seen = await stream_steps(dut, rng, selects, 150)
    assert len(seen) == len(sent) == 150, "%s: %d in, %d out" % (
        label, len(sent), len(seen))
    for number, (step, got) in enumerate(zip(sent, seen)):
        want = expected_step(selects, step)
        assert got == want, "%s: step %d addr %010x expected %010x" % (
            label, number, field(got, STEP_ADDR_LSB, AXI_W),
            field(want, STEP_ADDR_LSB, AXI_W))

    # Decoder, one return a cycle with gaps, fed from the encoded addresses
    returns = []
    for step in seen:
        addr = field(step, STEP_ADDR_LSB, AXI_W)
        rest = rng.getrandbits(PASS_W)
        returns.append((field(step, STEP_PHYS_LSB, PHYS_W), addr, rest))
    got_returns = []
    queue = list(returns)
    for _ in range(len(returns) * 3 + 4):
        await FallingEdge(dut.clk)
        drive = queue and rng.random() < 0.8
        if drive:
            _, addr, rest = queue.pop(0)
            dut.ret_in.value = (addr << PASS_W) | rest
        dut.ret_in_valid.value = int(bool(drive))
        await ReadOnly()
        assert int(dut.ret_in_ready.value) == 1
        if int(dut.ret_out_valid.value):
            got_returns.append(int(dut.ret_out.value))
    await FallingEdge(dut.clk)
    dut.ret_in_valid.value = 0
    assert len(got_returns) == len(returns), label
    for (phys, addr, rest), got in zip(returns, got_returns):
        assert field(got, PASS_W, PHYS_W) == phys, "%s: round trip" % label
        assert field(got, PASS_W, PHYS_W) == decode(selects, addr)
        assert field(got, 0, PASS_W) == rest, "%s: passed fields" % label


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def reset_map(dut):
    """Reset map: encode and round trip."""
    rng = random.Random(101)
    await bench_up(dut, RESET_MAP)
    await check_map(dut, rng, RESET_MAP, "reset map")
    # Spot values from the reset map table
    assert encode(RESET_MAP, 1) == 1 << 6
    assert encode(RESET_MAP, 1 << 28) == 1 << 34


@cocotb.test()
async def random_maps(dut):
    """Random valid maps under backpressure."""
    rng = random.Random(102)
    await bench_up(dut, RESET_MAP)
    for trial in range(8):
        selects = random_map(rng)
        await check_map(dut, rng, selects, "map %d" % trial)


@cocotb.test()
async def reset_mid_stream(dut):
    """Block reset with steps buffered and a return in flight, then a step and
    a return in the first cycle after the reset: only those come out."""
    rng = random.Random(103)
    await bench_up(dut, RESET_MAP)
    dut.step_out_ready.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        dut.step_in_valid.value = 1
        dut.step_in.value = rng.getrandbits(STEP_W)
    dut.step_in_valid.value = 0
    dut.ret_in_valid.value = 1
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.step_out_valid.value) == 0
    assert int(dut.ret_out_valid.value) == 0

    # First cycle after the reset
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.step_out_ready.value = 1
    step = rng.getrandbits(STEP_W)
    dut.step_in_valid.value = 1
    dut.step_in.value = step
    phys = rng.getrandbits(PHYS_W)
    addr = encode(RESET_MAP, phys)
    rest = rng.getrandbits(PASS_W)
    dut.ret_in_valid.value = 1
    dut.ret_in.value = (addr << PASS_W) | rest
    await ReadOnly()
    assert int(dut.step_in_ready.value) == 1, "step refused in the first cycle"
    assert int(dut.ret_in_ready.value) == 1, "return refused in the first cycle"
    assert int(dut.step_out_valid.value) == 0
    assert int(dut.ret_out_valid.value) == 0

    await FallingEdge(dut.clk)
    dut.step_in_valid.value = 0
    dut.ret_in_valid.value = 0
    await ReadOnly()
    assert int(dut.step_out_valid.value) == 1
    assert int(dut.step_out.value) == expected_step(RESET_MAP, step)
    assert int(dut.ret_out_valid.value) == 1
    assert int(dut.ret_out.value) == (phys << PASS_W) | rest
    for _ in range(5):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.step_out_valid.value) == 0, "a step from before the reset"
        assert int(dut.ret_out_valid.value) == 0


@cocotb.test()
async def idle_flag(dut):
    """addr_idle is low from the cycle after a step is taken until the last
    step leaves, with both buffer slots full under backpressure."""
    rng = random.Random(104)
    await bench_up(dut, RESET_MAP)
    held = 0
    taken_before = False
    current = None
    for cycle in range(400):
        await FallingEdge(dut.clk)
        if current is None and rng.random() < 0.5:
            current = rng.getrandbits(STEP_W)
        valid = int(current is not None)
        ready = int(rng.random() < (0.1 if cycle % 100 < 50 else 0.8))
        dut.step_in_valid.value = valid
        dut.step_in.value = current or 0
        dut.step_out_ready.value = ready
        await ReadOnly()
        assert int(dut.addr_idle.value) == int(held == 0), \
            "cycle %d: addr_idle %d with %d steps held" % (
                cycle, int(dut.addr_idle.value), held)
        if taken_before:
            assert int(dut.addr_idle.value) == 0, "idle right after a step was taken"
        took = valid and int(dut.step_in_ready.value)
        if took:
            current = None
        left = int(dut.step_out_valid.value) and ready
        held += int(bool(took)) - int(bool(left))
        assert 0 <= held <= 2
        taken_before = bool(took)
    await FallingEdge(dut.clk)
    dut.step_in_valid.value = 0
    dut.step_out_ready.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    assert int(dut.addr_idle.value) == 1
