# ============================================================================
# test_cmp.py : data generator and compare unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

# ============================================================================
# Burst word and data generator reference
# ============================================================================
MASK64 = (1 << 64) - 1
GOLDEN = 0x9E3779B97F4A7C15
ROTATIONS = (13, 29, 41, 7)
LANES = 72
BEATS = 8
BURST_BITS = LANES * BEATS
DATAGEN_LATENCY = 5
COMPARE_LATENCY = DATAGEN_LATENCY + 2

BG_SOLID, BG_CHECKER, BG_ROWSTR, BG_COLSTR, BG_KEYED, BG_NONE = 0, 1, 2, 3, 4, 7


def pack_phys(rank, bank_group, bank, row, col):
    return col | (row << 7) | (bank << 24) | (bank_group << 26) | (rank << 28)


def rotl(value, amount):
    return ((value << amount) | (value >> (64 - amount))) & MASK64


def keyed_lane(seed, phys, lane):
    x = seed ^ phys
    swapped = ((seed & 0xFFFFFFFF) << 32) | (seed >> 32)
    y = swapped ^ GOLDEN ^ int.from_bytes(bytes([lane]) * 8, "little")
    for amount in ROTATIONS:
        x = (x + y) & MASK64
        y = rotl(y, amount) ^ x
    return x ^ y


def burst_word(seed, bg_word, phys, background, invert):
    """Expected burst word, bit 72*b + d is DDR beat b, DQ lane d."""
    if background == BG_KEYED:
        word = 0
        for lane in range(9):
            word |= keyed_lane(seed, phys, lane) << (64 * lane)
    else:
        row0 = (phys >> 7) & 1
        word = 0
        for beat in range(BEATS):
            flip = 0
            if background in (BG_CHECKER, BG_ROWSTR):
                flip ^= row0
            if background in (BG_CHECKER, BG_COLSTR):
                flip ^= beat & 1
            beat_bits = bg_word ^ (((1 << LANES) - 1) if flip else 0)
            word |= beat_bits << (LANES * beat)
    if invert:
        word ^= (1 << BURST_BITS) - 1
    return word


def split_bus(word):
    """Burst word to (rdata, ruser)."""
    data = 0
    check = 0
    for beat in range(BEATS):
        beat_bits = (word >> (LANES * beat)) & ((1 << LANES) - 1)
        data |= (beat_bits & MASK64) << (64 * beat)
        check |= (beat_bits >> 64) << (8 * beat)
    return data, check


def masks(fail_word):
    dq_mask = 0
    beat_mask = 0
    lane_qual = 0
    for beat in range(BEATS):
        beat_bits = (fail_word >> (LANES * beat)) & ((1 << LANES) - 1)
        dq_mask |= beat_bits
        if beat_bits:
            beat_mask |= 1 << beat
        if bin(beat_bits).count("1") <= 2:
            lane_qual |= beat_bits
    return dq_mask, beat_mask, lane_qual


# ============================================================================
# Testbench helpers
# ============================================================================
async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
    dut.rst_n.value = 0
    dut.gen_in_valid.value = 0
    dut.ret_valid.value = 0
    dut.res_ready.value = 1
    dut.run_start.value = 0
    dut.cfg_seed.value = 0
    dut.cfg_bg_word.value = 0
    for name in ("gen_phys", "gen_background", "gen_invert", "gen_seed", "gen_bg_word",
                 "gen_in_tag", "ret_phys", "ret_element", "ret_op", "ret_iteration",
                 "ret_background", "ret_invert", "ret_resp", "ret_check", "ret_data"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


def random_phys(rng):
    return pack_phys(rng.getrandbits(2), rng.getrandbits(2), rng.getrandbits(2),
                     rng.getrandbits(17), rng.getrandbits(7))


async def collect(dut, valid, fields, count, limit, log):
    """Sample named outputs on every cycle with valid set, with the cycle."""
    cycle = 0
    while len(log) < count and cycle < limit:
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        if dut.ret_ready.value != 1:
            raise AssertionError("ret_ready dropped")
        if int(getattr(dut, valid).value):
            log.append((cycle, {f: int(getattr(dut, f).value) for f in fields}))


# ============================================================================
# Data generator
# ============================================================================
@cocotb.test()
async def test_datagen(dut):
    """Every background and invert, random seeds and addresses, back to back."""
    await start(dut)
    rng = random.Random(11)
    cases = []
    for background in range(8):
        for invert in (0, 1):
            for _ in range(6):
                cases.append((rng.getrandbits(64), rng.getrandbits(72), random_phys(rng),
                              background, invert))
    cases.append((0, 0, 0, BG_KEYED, 0))
    cases.append((MASK64, (1 << 72) - 1, (1 << 30) - 1, BG_KEYED, 1))
    cases.append((0x0123456789ABCDEF, 0, pack_phys(3, 2, 1, 0x1FFFF, 0x7F), BG_CHECKER, 0))

    log = []
    monitor = cocotb.start_soon(collect(dut, "gen_out_valid", ["gen_out_data", "gen_out_tag"],
                                        len(cases), len(cases) + 40, log))
    for tag, (seed, bg_word, phys, background, invert) in enumerate(cases):
        dut.gen_in_valid.value = 1
        dut.gen_seed.value = seed
        dut.gen_bg_word.value = bg_word
        dut.gen_phys.value = phys
        dut.gen_background.value = background
        dut.gen_invert.value = invert
        dut.gen_in_tag.value = tag
        await RisingEdge(dut.clk)
        # A bubble now and then checks that valid travels with the data
        if tag % 7 == 6:
            dut.gen_in_valid.value = 0
            await RisingEdge(dut.clk)
    dut.gen_in_valid.value = 0
    await monitor

    assert len(log) == len(cases), f"{len(log)} outputs for {len(cases)} inputs"
    for index, (_, sample) in enumerate(log):
        assert sample["gen_out_tag"] == index, f"tag {sample['gen_out_tag']} at output {index}"
        seed, bg_word, phys, background, invert = cases[index]
        expected = burst_word(seed, bg_word, phys, background, invert)
        if sample["gen_out_data"] != expected:
            diff = sample["gen_out_data"] ^ expected
            raise AssertionError(
                f"case {index} background {background} invert {invert}: "
                f"{bin(diff).count('1')} bits differ, first at {(diff & -diff).bit_length() - 1}")
    dut._log.info("%d generator words matched", len(cases))


@cocotb.test()
async def test_datagen_latency(dut):
    """One word alone comes out exactly DATAGEN_LATENCY cycles later."""
    await start(dut)
    dut.gen_in_valid.value = 1
    dut.gen_background.value = BG_KEYED
    dut.gen_seed.value = 5
    dut.gen_phys.value = 9
    dut.gen_in_tag.value = 0x55AA
    await RisingEdge(dut.clk)
    dut.gen_in_valid.value = 0
    for cycle in range(1, 12):
        await RisingEdge(dut.clk)
        await ReadOnly()
        valid = int(dut.gen_out_valid.value)
        assert valid == (1 if cycle == DATAGEN_LATENCY - 1 else 0), f"valid {valid} at {cycle}"
        if valid:
            assert int(dut.gen_out_tag.value) == 0x55AA
            assert int(dut.gen_out_data.value) == burst_word(5, 0, 9, BG_KEYED, 0)


# ============================================================================
# Compare
# ============================================================================
RESULT_FIELDS = ["res_fail", "res_kind", "res_resp", "res_phys", "res_element", "res_op",
                 "res_iteration", "res_beat_mask", "res_dq_mask", "res_lane_qual"]


def flip_pattern(rng, kind):
    """Fail word for one injected pattern."""
    word = 0
    if kind == "none":
        return 0
    if kind == "single":
        return 1 << rng.randrange(BURST_BITS)
    if kind == "two_lanes":
        beat = rng.randrange(BEATS)
        for lane in rng.sample(range(LANES), 2):
            word |= 1 << (LANES * beat + lane)
        return word
    if kind == "three_lanes":
        beat = rng.randrange(BEATS)
        for lane in rng.sample(range(LANES), 3):
            word |= 1 << (LANES * beat + lane)
        return word
    if kind == "dead_lane":
        lane = rng.randrange(LANES)
        for beat in range(BEATS):
            word |= 1 << (LANES * beat + lane)
        return word
    if kind == "check_lane":
        lane = 64 + rng.randrange(8)
        for beat in rng.sample(range(BEATS), rng.randrange(1, 9)):
            word |= 1 << (LANES * beat + lane)
        return word
    if kind == "full_beat":
        beat = rng.randrange(BEATS)
        return ((1 << LANES) - 1) << (LANES * beat)
    if kind == "mixed":
        # One crowded beat and a few sparse ones
        crowded = rng.randrange(BEATS)
        for lane in rng.sample(range(LANES), rng.randrange(3, 20)):
            word |= 1 << (LANES * crowded + lane)
        for beat in range(BEATS):
            if beat != crowded and rng.random() < 0.5:
                for lane in rng.sample(range(LANES), rng.randrange(1, 3)):
                    word |= 1 << (LANES * beat + lane)
        return word
    if kind == "random":
        return rng.getrandbits(BURST_BITS)
    raise ValueError(kind)


async def run_reads(dut, reads, gap_rng=None):
    """Drive reads (dicts) back to back and return the result samples."""
    log = []
    monitor = cocotb.start_soon(collect(dut, "res_valid", RESULT_FIELDS, len(reads),
                                        3 * len(reads) + 40, log))
    for read in reads:
        dut.ret_valid.value = 1
        for key, value in read["bus"].items():
            getattr(dut, key).value = value
        await RisingEdge(dut.clk)
        if gap_rng is not None and gap_rng.random() < 0.3:
            dut.ret_valid.value = 0
            await RisingEdge(dut.clk)
    dut.ret_valid.value = 0
    await monitor
    return log


def make_read(rng, seed, bg_word, background, invert, fail_word, resp=0):
    phys = random_phys(rng)
    expected = burst_word(seed, bg_word, phys, background, invert)
    data, check = split_bus(expected ^ fail_word)
    return {
        "bus": {
            "ret_phys": phys, "ret_element": rng.getrandbits(6), "ret_op": rng.randrange(6),
            "ret_iteration": rng.getrandbits(11), "ret_background": background,
            "ret_invert": invert, "ret_resp": resp, "ret_check": check, "ret_data": data,
        },
        "fail_word": fail_word,
    }


def expected_result(read):
    bus = read["bus"]
    resp = bus["ret_resp"]
    compared = resp == 0 and bus["ret_background"] != BG_NONE
    dq_mask, beat_mask, lane_qual = masks(read["fail_word"]) if compared else (0, 0, 0)
    return {
        "res_fail": int(resp != 0 or dq_mask != 0),
        "res_kind": 1 if resp != 0 else 0,
        "res_resp": resp,
        "res_phys": bus["ret_phys"],
        "res_element": bus["ret_element"],
        "res_op": bus["ret_op"],
        "res_iteration": bus["ret_iteration"],
        "res_beat_mask": beat_mask,
        "res_dq_mask": dq_mask,
        "res_lane_qual": lane_qual,
    }


def check_results(reads, log):
    assert len(log) == len(reads), f"{len(log)} results for {len(reads)} reads"
    for index, (read, (_, sample)) in enumerate(zip(reads, log)):
        expected = expected_result(read)
        for key, value in expected.items():
            assert sample[key] == value, (
                f"read {index} {key}: got {sample[key]:#x} expected {value:#x}")


@cocotb.test()
async def test_compare_flips(dut):
    """Injected bit flips on every background give the expected masks."""
    await start(dut)
    rng = random.Random(23)
    seed = rng.getrandbits(64)
    bg_word = rng.getrandbits(72)
    dut.cfg_seed.value = seed
    dut.cfg_bg_word.value = bg_word
    kinds = ["none", "single", "two_lanes", "three_lanes", "dead_lane", "check_lane",
             "full_beat", "mixed", "random"]
    reads = []
    for background in (BG_SOLID, BG_CHECKER, BG_ROWSTR, BG_COLSTR, BG_KEYED, 5, 6):
        for invert in (0, 1):
            for kind in kinds:
                reads.append(make_read(rng, seed, bg_word, background, invert,
                                       flip_pattern(rng, kind)))
    log = await run_reads(dut, reads)
    check_results(reads, log)
    dut._log.info("%d compares matched", len(reads))


@cocotb.test()
async def test_compare_latency_and_busy(dut):
    """Results keep order at a fixed latency and busy covers the pipeline."""
    await start(dut)
    rng = random.Random(31)
    dut.cfg_seed.value = 0x1234
    dut.cfg_bg_word.value = 0
    read = make_read(rng, 0x1234, 0, BG_KEYED, 0, 1 << 100)
    for key, value in read["bus"].items():
        getattr(dut, key).value = value
    dut.ret_valid.value = 1
    await RisingEdge(dut.clk)
    dut.ret_valid.value = 0
    seen = None
    for cycle in range(1, 15):
        await ReadOnly()
        busy = int(dut.cmp_busy.value)
        if seen is None:
            assert busy == 1, f"cmp_busy low at cycle {cycle} with a read in flight"
        if int(dut.res_valid.value):
            seen = cycle
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert seen == COMPARE_LATENCY, f"result after {seen} cycles"
    assert int(dut.cmp_busy.value) == 0, "cmp_busy stuck"


@cocotb.test()
async def test_compare_errors(dut):
    """Error responses are not compared, hammer reads never fail on data."""
    await start(dut)
    rng = random.Random(47)
    seed = rng.getrandbits(64)
    bg_word = rng.getrandbits(72)
    dut.cfg_seed.value = seed
    dut.cfg_bg_word.value = bg_word
    reads = []
    for resp in (1, 2, 3):
        for kind in ("none", "random", "dead_lane"):
            reads.append(make_read(rng, seed, bg_word, BG_KEYED, rng.getrandbits(1),
                                   flip_pattern(rng, kind), resp))
    for resp in (0, 2, 3):
        for kind in ("none", "random", "single"):
            reads.append(make_read(rng, seed, bg_word, BG_NONE, 0,
                                   flip_pattern(rng, kind), resp))
    rng.shuffle(reads)
    log = await run_reads(dut, reads, gap_rng=random.Random(5))
    check_results(reads, log)


@cocotb.test()
async def test_compare_stream(dut):
    """A long random stream with bubbles, mixed patterns and responses."""
    await start(dut)
    rng = random.Random(59)
    seed = rng.getrandbits(64)
    bg_word = rng.getrandbits(72)
    dut.cfg_seed.value = seed
    dut.cfg_bg_word.value = bg_word
    kinds = ["none", "none", "single", "two_lanes", "three_lanes", "dead_lane", "mixed"]
    reads = []
    for _ in range(300):
        resp = rng.choice((0, 0, 0, 0, 0, 0, 2, 3))
        reads.append(make_read(rng, seed, bg_word, rng.choice((0, 1, 2, 3, 4, 4, 7)),
                               rng.getrandbits(1), flip_pattern(rng, rng.choice(kinds)), resp))
    log = await run_reads(dut, reads, gap_rng=random.Random(7))
    check_results(reads, log)


@cocotb.test()
async def test_reset_mid_stream(dut):
    """Reads in flight at a reset are dropped, a read right after it is compared."""
    await start(dut)
    rng = random.Random(71)
    seed = rng.getrandbits(64)
    dut.cfg_seed.value = seed
    dut.cfg_bg_word.value = 0
    early = [make_read(rng, seed, 0, BG_KEYED, 0, flip_pattern(rng, "single")) for _ in range(5)]
    for read in early:
        dut.ret_valid.value = 1
        for key, value in read["bus"].items():
            getattr(dut, key).value = value
        await RisingEdge(dut.clk)
    dut.ret_valid.value = 0
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.res_valid.value) == 0, "result valid during reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.cmp_busy.value) == 0, "cmp_busy set after reset"
    await RisingEdge(dut.clk)
    late = [make_read(rng, seed, 0, BG_KEYED, 1, flip_pattern(rng, "two_lanes"))]
    log = await run_reads(dut, late)
    check_results(late, log)
