# ============================================================================
# test_fmap.py : failure map unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from fmap_unit_model import (BITMAP_BASE, BITMAP_OVF, CLASS_BANK, CLASS_CELL, CLASS_COLUMN,
                             CLASS_DQ, CLASS_NONE, CLASS_ROW, KIND_DATA, KIND_ERROR, LOG_BASE,
                             LOG_COUNT, FmapModel)

LANES = 72
BEATS = 8
ACK_BOUND = 8


def pack_phys(rank, bank_group, bank, row, col):
    return col | (row << 7) | (bank << 24) | (bank_group << 26) | (rank << 28)


def masks(fail_word):
    """DQ mask, beat mask and lane qualifier of a 576-bit fail word."""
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


def lanes_word(lanes, beats=range(BEATS)):
    word = 0
    for beat in beats:
        for lane in lanes:
            word |= 1 << (LANES * beat + lane)
    return word


def fail_read(phys, fail_word, element=1, op=0, iteration=0):
    dq_mask, beat_mask, lane_qual = masks(fail_word)
    return {"kind": KIND_DATA, "fail": int(dq_mask != 0), "resp": 0, "phys": phys,
            "element": element, "op": op, "iteration": iteration, "beat_mask": beat_mask,
            "dq_mask": dq_mask, "lane_qual": lane_qual}


def pass_read(phys, element=1, op=0, iteration=0):
    return fail_read(phys, 0, element, op, iteration)


def error_read(phys, resp, element=1, op=0, iteration=0):
    return {"kind": KIND_ERROR, "fail": 1, "resp": resp, "phys": phys, "element": element,
            "op": op, "iteration": iteration, "beat_mask": 0, "dq_mask": 0, "lane_qual": 0}


# ============================================================================
# Testbench
# ============================================================================
class Bench:
    def __init__(self, dut, lane=0, row=0, col=0, bitmap_rank=0, bitmap_row_first=0):
        self.dut = dut
        self.model = FmapModel(lane, row, col, bitmap_rank, bitmap_row_first)
        self.ev_log_full = 0
        self.ev_write_error = 0
        self.ev_bitmap_overflow = 0
        self.cycle = 0
        self.max_ack = 0
        self.ack_counts = {}

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        dut.rst_n.value = 0
        dut.bist_rst_n.value = 0
        dut.run_start.value = 0
        dut.res_valid.value = 0
        dut.werr_valid.value = 0
        dut.rd_req.value = 0
        dut.rd_addr.value = 0
        dut.classify.value = 0
        for name in ("res_fail", "res_kind", "res_resp", "res_phys", "res_element", "res_op",
                     "res_iteration", "res_beat_mask", "res_dq_mask", "res_lane_qual",
                     "werr_id", "werr_resp", "werr_addr"):
            getattr(dut, name).value = 0
        self.set_thresholds(self.model.lane_threshold, self.model.row_threshold,
                            self.model.col_threshold)
        self.set_window(self.model.bitmap_rank, self.model.bitmap_row_first)
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.bist_rst_n.value = 1
        cocotb.start_soon(self.monitor())
        await RisingEdge(dut.clk)

    def set_thresholds(self, lane, row, col):
        self.model.lane_threshold = lane
        self.model.row_threshold = row
        self.model.col_threshold = col
        self.dut.cfg_lane_threshold.value = lane
        self.dut.cfg_row_threshold.value = row
        self.dut.cfg_col_threshold.value = col

    def set_window(self, rank, row_first):
        self.model.bitmap_rank = rank
        self.model.bitmap_row_first = row_first
        self.dut.cfg_bitmap_rank.value = rank
        self.dut.cfg_bitmap_row_first.value = row_first

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst_n.value) == 0:
                continue
            assert int(dut.res_ready.value) == 1, "result ready dropped"
            self.ev_log_full += int(dut.ev_log_full.value)
            self.ev_write_error += int(dut.ev_write_error.value)
            self.ev_bitmap_overflow += int(dut.ev_bitmap_overflow.value)

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------
    async def reads(self, reads, gap_rng=None):
        cycles = []
        for read in reads:
            cycles.append((read, None))
            if gap_rng is not None and gap_rng.random() < 0.25:
                cycles.append((None, None))
        await self.drive_cycles(cycles)

    async def drive_cycles(self, cycles):
        """A cycle can also be a reset name, held low for that one cycle."""
        dut = self.dut
        for cycle in cycles:
            if isinstance(cycle, str):
                getattr(dut, cycle).value = 0
                dut.res_valid.value = 1
                dut.werr_valid.value = 1
                dut.werr_resp.value = 2
                self.model.clear()
                await RisingEdge(dut.clk)
                getattr(dut, cycle).value = 1
                continue
            self._apply(*cycle)
            await RisingEdge(dut.clk)
        dut.res_valid.value = 0
        dut.werr_valid.value = 0

    def _apply(self, read, werr):
        dut = self.dut
        if read is not None:
            dut.res_valid.value = 1
            for key in ("fail", "kind", "resp", "phys", "element", "op", "iteration",
                        "beat_mask", "dq_mask", "lane_qual"):
                getattr(dut, "res_" + key).value = read[key]
            self.model.read(**read)
        else:
            dut.res_valid.value = 0
        if werr is not None:
            dut.werr_valid.value = 1
            dut.werr_id.value = werr[0]
            dut.werr_resp.value = werr[1]
            dut.werr_addr.value = werr[2]
            self.model.write_error(*werr)
        else:
            dut.werr_valid.value = 0

    async def pulse(self, name, clear_model=True):
        dut = self.dut
        getattr(dut, name).value = 1 if name == "run_start" else 0
        await RisingEdge(dut.clk)
        getattr(dut, name).value = 0 if name == "run_start" else 1
        if clear_model:
            self.model.clear()
        await RisingEdge(dut.clk)

    async def classify(self):
        """Pulse the command, then wait for the classifier to finish."""
        dut = self.dut
        dut.classify.value = 1
        await ReadOnly()
        await RisingEdge(dut.clk)
        dut.classify.value = 0
        self.model.classify()
        await ReadOnly()
        assert int(dut.classify_busy.value) == 1, "classify_busy low after the command"
        cycles = 1
        while int(dut.classify_busy.value):
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycles += 1
            assert cycles < 400, "classify_busy stuck high"
        await RisingEdge(dut.clk)
        return cycles

    async def idle(self):
        dut = self.dut
        for _ in range(50):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.fmap_busy.value) == 0:
                await RisingEdge(dut.clk)
                return
        raise AssertionError("fmap_busy stuck high")

    # ------------------------------------------------------------------------
    # Register reads
    # ------------------------------------------------------------------------
    async def read_register(self, offset, bound=ACK_BOUND):
        dut = self.dut
        dut.rd_req.value = 1
        dut.rd_addr.value = offset
        waited = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            waited += 1
            if int(dut.rd_ack.value):
                value = int(dut.rd_data.value)
                break
            assert waited < bound, f"no rd_ack for {offset:#x} within {bound} cycles"
        await RisingEdge(dut.clk)
        self.max_ack = max(self.max_ack, waited)
        self.ack_counts[waited] = self.ack_counts.get(waited, 0) + 1
        # The request line falls one cycle late, as behind a registered PREADY
        await RisingEdge(dut.clk)
        dut.rd_req.value = 0
        await RisingEdge(dut.clk)
        return value

    async def check_all(self, label=""):
        await self.idle()
        model = self.model
        mismatches = []
        for offset in model.register_offsets():
            expected = model.register(offset)
            got = await self.read_register(offset)
            if got != expected:
                mismatches.append(f"{offset:#06x}: got {got:#x} expected {expected:#x}")
        assert not mismatches, f"{label}: {len(mismatches)} mismatches, first " + \
            "; ".join(mismatches[:6])
        assert int(self.dut.log_full.value) == int(model.log_full), "log_full status"
        assert self.ev_log_full == model.log_full_events, \
            f"ev_log_full {self.ev_log_full} expected {model.log_full_events}"
        assert self.ev_write_error == model.write_error_events, \
            f"ev_write_error {self.ev_write_error} expected {model.write_error_events}"
        assert int(self.dut.bitmap_overflow.value) == int(model.bitmap_overflow), \
            "bitmap overflow status"
        assert self.ev_bitmap_overflow == model.bitmap_overflow_events, \
            f"ev_bitmap_overflow {self.ev_bitmap_overflow} expected " \
            f"{model.bitmap_overflow_events}"
        storms = [sum(1 for r in model.log if (r >> shift) & mask)
                  for shift, mask in ((144, (1 << 72) - 1), (4, 1), (5, 1), (0, 3))]
        self.dut._log.info(
            "%s: %d registers and %d records matched (lane, row and column storm records "
            "%d %d %d, error records %d, suppressed %d, dropped %d)", label,
            len(model.register_offsets()), len(model.log), *storms, model.suppressed,
            model.dropped)


def spread_phys(rng, index):
    """Distinct rows and columns for reads that should not build storms."""
    return pack_phys(rng.getrandbits(2), rng.getrandbits(2), rng.getrandbits(2),
                     (index * 7919 + 13) & 0x1FFFF, (index * 37) & 0x7F)


# ============================================================================
# Lane storms
# ============================================================================
@cocotb.test()
async def test_lane_storm(dut):
    """One lane crosses its threshold, later fails of it are suppressed."""
    bench = Bench(dut, lane=4)
    await bench.start()
    rng = random.Random(1)
    reads = [fail_read(spread_phys(rng, i), lanes_word([5], beats=[i % 8]), op=i % 6)
             for i in range(12)]
    reads.insert(6, pass_read(spread_phys(rng, 50)))
    await bench.reads(reads)
    await bench.check_all("single lane")
    assert bench.model.storm_lane_counts().count(1) == 1 and bench.model.suppressed == 8


@cocotb.test()
async def test_lanes_cross_one_read(dut):
    """Several lanes cross on one read and share one record."""
    bench = Bench(dut, lane=3)
    await bench.start()
    rng = random.Random(2)
    word = lanes_word([1, 2], beats=[0]) | lanes_word([10, 40], beats=[1]) \
        | lanes_word([64, 71], beats=[5])
    reads = [fail_read(spread_phys(rng, i), word) for i in range(5)]
    # A crowded beat adds lanes to the DQ mask without qualifying them
    crowded = word | lanes_word(range(20, 30), beats=[3])
    reads += [fail_read(spread_phys(rng, 10 + i), crowded) for i in range(4)]
    await bench.reads(reads)
    await bench.check_all("lanes crossing")
    assert max(bench.model.storm_lane_counts()) == 6


@cocotb.test()
async def test_dead_lane_with_row_fault(dut):
    """A dead lane storms while a whole-row fault keeps its own record."""
    bench = Bench(dut, lane=4, row=3)
    await bench.start()
    rng = random.Random(3)
    dead = lanes_word([7])
    fault_row = pack_phys(1, 2, 3, 0x1234, 0)
    reads = []
    for i in range(24):
        if i % 3 == 1:
            phys = fault_row | ((i * 5) & 0x7F)
            reads.append(fail_read(phys, ((1 << 576) - 1) ^ (rng.getrandbits(8) << 100)))
        else:
            reads.append(fail_read(spread_phys(rng, i), dead))
    await bench.reads(reads, gap_rng=random.Random(4))
    await bench.check_all("dead lane and row")
    assert bench.model.masked == 1 << 7 and bench.model.row_storm_records() == 1


# ============================================================================
# Row and column storms
# ============================================================================
@cocotb.test()
async def test_row_and_column_storms(dut):
    """Row and column thresholds, reads on and off the storm rows and columns."""
    bench = Bench(dut, lane=0, row=3, col=4)
    await bench.start()
    rng = random.Random(5)
    hot_row = pack_phys(0, 1, 2, 77, 0)
    reads = []
    for i in range(40):
        choice = rng.randrange(4)
        if choice == 0:
            phys = hot_row | rng.randrange(128)
        elif choice == 1:
            phys = pack_phys(rng.getrandbits(2), 0, 0, rng.getrandbits(17), 99)
        elif choice == 2:
            phys = hot_row | 99
        else:
            phys = spread_phys(rng, i)
        lanes = rng.sample(range(LANES), rng.randrange(1, 3))
        reads.append(fail_read(phys, lanes_word(lanes, beats=[rng.randrange(8)])))
    await bench.reads(reads)
    await bench.check_all("row and column")
    assert bench.model.row_storm_records() and bench.model.col_storm_records()


@cocotb.test()
async def test_row_table_full(dut):
    """Twenty failing rows, the last four are not tracked."""
    bench = Bench(dut, lane=0, row=2, col=0)
    await bench.start()
    rng = random.Random(6)
    rows = [pack_phys(i % 4, (i >> 2) % 4, i % 3, 1000 + i, 0) for i in range(20)]
    reads = []
    for round_index in range(3):
        for index, row in enumerate(rows):
            reads.append(fail_read(row | rng.randrange(128),
                                   lanes_word([index % LANES], beats=[round_index])))
    await bench.reads(reads)
    await bench.check_all("row table full")
    assert len(bench.model.rows) == 16


# ============================================================================
# Log full, read errors and write errors
# ============================================================================
@cocotb.test()
async def test_log_full_and_dropped(dut):
    """Three hundred logged reads fill the log and the rest are dropped."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(7)
    reads = []
    for i in range(300):
        if i % 17 == 5:
            reads.append(error_read(spread_phys(rng, i), rng.choice((1, 2, 3)), op=i % 6))
        else:
            reads.append(fail_read(spread_phys(rng, i), rng.getrandbits(576) | 1,
                                   element=i % 64, op=i % 6, iteration=i))
    await bench.reads(reads)
    await bench.check_all("log full")
    assert bench.model.dropped == 44


@cocotb.test()
async def test_read_errors(dut):
    """Error responses among passing and failing reads give type 1 records."""
    bench = Bench(dut, lane=2, row=2, col=2)
    await bench.start()
    rng = random.Random(8)
    reads = []
    for i in range(60):
        phys = pack_phys(0, 0, rng.randrange(2), rng.randrange(3), rng.randrange(3))
        pick = rng.randrange(3)
        if pick == 0:
            reads.append(error_read(phys, rng.choice((1, 2, 3)), element=i % 64,
                                    iteration=rng.getrandbits(11)))
        elif pick == 1:
            reads.append(pass_read(phys))
        else:
            reads.append(fail_read(phys, lanes_word([rng.randrange(LANES)],
                                                   beats=[rng.randrange(8)])))
    await bench.reads(reads, gap_rng=random.Random(9))
    await bench.check_all("read errors")


@cocotb.test()
async def test_write_errors(dut):
    """Write errors in the same cycles as read fails, first capture per run."""
    bench = Bench(dut, lane=3)
    await bench.start()
    rng = random.Random(10)
    cycles = []
    for i in range(30):
        read = fail_read(spread_phys(rng, i), lanes_word([i % 5], beats=[i % 8]))
        werr = None
        if i in (4, 5, 9, 20):
            werr = (rng.getrandbits(7), rng.choice((2, 3)), rng.getrandbits(40))
        elif i == 12:
            werr = (3, 0, 0x12345)    # an OKAY response is not an error
        cycles.append((read, werr))
    await bench.drive_cycles(cycles)
    await bench.check_all("write errors")

    # A new run captures its own first error
    await bench.pulse("run_start")
    await bench.check_all("after run start")
    await bench.drive_cycles([(None, (0x55, 2, 0xAB_CDEF_0123)), (None, (0x11, 3, 0x40))])
    await bench.check_all("second run")


# ============================================================================
# Back-to-back hazards
# ============================================================================
@cocotb.test()
async def test_back_to_back_same_state(dut):
    """Consecutive reads on one lane, row entry and column, with low thresholds."""
    bench = Bench(dut, lane=2, row=2, col=2)
    await bench.start()
    phys = pack_phys(2, 1, 0, 500, 17)
    reads = [fail_read(phys, lanes_word([9], beats=[b])) for b in range(5)]
    reads += [fail_read(pack_phys(3, 3, 3, 900 + i, 17), lanes_word([11, 12], beats=[i]))
              for i in range(4)]
    reads += [fail_read(pack_phys(0, 0, 1, 7, i), lanes_word([30])) for i in range(4)]
    await bench.reads(reads)
    await bench.check_all("back to back")
    model = bench.model
    assert model.storm_lane_counts().count(0) < len(model.log)
    assert model.row_storm_records() and model.col_storm_records()


@cocotb.test()
async def test_random_stream(dut):
    """Random back-to-back traffic on a small address space, several thresholds."""
    for seed, thresholds in ((21, (3, 4, 5)), (22, (1, 1, 1)), (23, (0, 2, 0)),
                             (24, (255, 6, 2))):
        bench = Bench(dut, *thresholds)
        if seed == 21:
            await bench.start()
        else:
            bench.set_thresholds(*thresholds)
            await bench.pulse("run_start", clear_model=False)
            cocotb.start_soon(bench.monitor())
        rng = random.Random(seed)
        cycles = []
        for i in range(400):
            read = None
            if rng.random() < 0.85:
                phys = pack_phys(rng.randrange(2), 0, rng.randrange(2), rng.randrange(12),
                                 rng.randrange(6))
                pick = rng.random()
                if pick < 0.05:
                    read = error_read(phys, rng.choice((1, 2, 3)))
                elif pick < 0.2:
                    read = pass_read(phys)
                else:
                    lanes = rng.sample(range(LANES), rng.choice((1, 1, 2, 3, 8)))
                    beats = rng.sample(range(BEATS), rng.randrange(1, 9))
                    read = fail_read(phys, lanes_word(lanes, beats), element=i % 64,
                                     op=i % 6, iteration=i)
            werr = None
            if rng.random() < 0.03:
                werr = (rng.getrandbits(7), rng.randrange(4), rng.getrandbits(40))
            cycles.append((read, werr))
        await bench.drive_cycles(cycles)
        await bench.check_all(f"random seed {seed}")


# ============================================================================
# Resets and register access
# ============================================================================
@cocotb.test()
async def test_soft_reset(dut):
    """A BIST soft reset empties the log and clears every counter."""
    bench = Bench(dut, lane=2, row=2, col=2)
    await bench.start()
    rng = random.Random(12)
    reads = [fail_read(spread_phys(rng, i), lanes_word([i % 3])) for i in range(20)]
    await bench.drive_cycles([(r, (1, 2, 0x100)) for r in reads])
    await bench.check_all("before soft reset")
    await bench.pulse("bist_rst_n")
    await bench.check_all("after soft reset")
    await bench.reads(reads[:5])
    await bench.check_all("after soft reset and reads")


@cocotb.test()
async def test_log_read_during_writes(dut):
    """A log word read in the middle of a record stream keeps the access bound."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(13)
    first = [fail_read(spread_phys(rng, i), rng.getrandbits(576) | 1) for i in range(4)]
    await bench.reads(first)
    await bench.idle()
    expected = bench.model.register(LOG_BASE + 4)
    stream = [fail_read(spread_phys(rng, 100 + i), rng.getrandbits(576) | 1)
              for i in range(40)]
    writer = cocotb.start_soon(bench.reads(stream))
    for _ in range(3):
        await RisingEdge(dut.clk)
    got = await bench.read_register(LOG_BASE + 4)
    assert got == expected, f"log word read during writes: {got:#x} expected {expected:#x}"
    await writer
    bench.max_ack = 0
    await bench.check_all("after streamed writes")
    assert bench.max_ack <= ACK_BOUND


@cocotb.test()
async def test_log_reads_back_to_back_writes(dut):
    """Log words read over the control port while a record is written every cycle.

    Each round streams 300 logged reads with no gap, so the log fills and the
    last records are dropped. Meanwhile LOG_COUNT is read, then a word of one
    of the newest records below that count, at a random phase against the
    writes. Every read must be answered within the access bound and match the
    model.
    """
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(15)
    reads_checked = 0
    for round_index in range(3):
        if round_index:
            await bench.pulse("run_start")
        stream = []
        for i in range(300):
            phys = spread_phys(rng, 1000 * round_index + i)
            if i % 23 == 7:
                stream.append(error_read(phys, rng.choice((1, 2, 3)), op=i % 6))
            else:
                stream.append(fail_read(phys, rng.getrandbits(576) | 1, element=i % 64,
                                        op=i % 6, iteration=i))
        # The model takes each record when it is driven, ahead of the RAM, so
        # the expected words are copied before the reads start.
        expected_log = FmapModel()
        for read in stream:
            expected_log.read(**read)
        writer = cocotb.start_soon(bench.reads(stream))
        for _ in range(2):
            await RisingEdge(dut.clk)
        while not writer.done():
            count = await bench.read_register(LOG_COUNT)
            assert count <= len(expected_log.log), f"LOG_COUNT {count} mid stream"
            if count:
                index = count - 1 - rng.randrange(min(count, 6))
                offset = LOG_BASE + 32 * index + 4 * rng.randrange(8)
                got = await bench.read_register(offset)
                want = expected_log.register(offset)
                assert got == want, \
                    f"round {round_index} record {index} word {offset:#x}: got {got:#x} " \
                    f"expected {want:#x}"
                reads_checked += 1
            for _ in range(rng.randrange(4)):
                await RisingEdge(dut.clk)
        await writer
        await bench.check_all(f"back-to-back round {round_index}")
        assert bench.model.dropped == 44
    dut._log.info("%d log words read during record writes, cycles to rd_ack %s",
                  reads_checked, dict(sorted(bench.ack_counts.items())))
    assert reads_checked >= 30
    assert bench.max_ack <= ACK_BOUND


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Each reset alone with reads in every stage, then a read at once."""
    bench = Bench(dut, lane=2, row=3, col=2)
    await bench.start()
    rng = random.Random(14)
    for reset in ("bist_rst_n", "rst_n"):
        cycles = []
        for i in range(30):
            lanes = rng.sample(range(LANES), rng.choice((1, 2, 5)))
            phys = pack_phys(0, 1, rng.randrange(2), rng.randrange(4), rng.randrange(4))
            werr = (i, 3, 0x1000 + i) if i % 11 == 3 else None
            cycles.append((fail_read(phys, lanes_word(lanes, [i % 8]), iteration=i), werr))
        # The reset cycle itself carries a read and a write error, both dropped
        cycles.insert(17, reset)
        await bench.drive_cycles(cycles)
        await bench.check_all(f"{reset} in mid traffic")
    # A register read in the first cycle after a block reset
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.model.clear()
    value = await bench.read_register(0x0F4)
    assert value == 0, f"READ_COUNT {value:#x} after reset"


# ============================================================================
# Row bitmap
# ============================================================================
def window_phys(bench, offset, bank, col=0, rank=None):
    """Address of row offset and bank index {bank group, bank} of the window."""
    model = bench.model
    rank = model.bitmap_rank if rank is None else rank
    return pack_phys(rank, bank >> 2, bank & 3, model.bitmap_row_first + offset, col)


@cocotb.test()
async def test_bitmap_window(dut):
    """Fails inside and outside the window, then a window at the top of the rows."""
    bench = Bench(dut, lane=2, row=2, col=3, bitmap_rank=2, bitmap_row_first=0x1F00)
    await bench.start()
    rng = random.Random(31)
    first = bench.model.bitmap_row_first
    reads = []
    for i in range(80):
        pick = rng.randrange(8)
        bank = rng.randrange(16)
        if pick == 0:
            phys = window_phys(bench, 0, bank, rng.randrange(128))
        elif pick == 1:
            phys = window_phys(bench, 4095, bank, rng.randrange(128))
        elif pick == 2:
            phys = window_phys(bench, -rng.randrange(1, 300), bank)
        elif pick == 3:
            phys = window_phys(bench, 4096 + rng.randrange(300), bank)
        elif pick == 4:
            phys = window_phys(bench, rng.randrange(4096), bank, rank=rng.choice((0, 1, 3)))
        else:
            phys = window_phys(bench, rng.randrange(4096), bank, rng.randrange(128))
        kind = rng.random()
        if kind < 0.1:
            reads.append(error_read(phys, rng.choice((1, 2, 3))))
        elif kind < 0.2:
            reads.append(pass_read(phys))
        else:
            reads.append(fail_read(phys, lanes_word([rng.randrange(LANES)], [i % 8])))
    await bench.reads(reads, gap_rng=random.Random(32))
    await bench.check_all("window inside and outside")
    model = bench.model
    assert model.bitmap_ovf > 10 and model.bitmap_overflow_events == 1
    assert model.suppressed > 0 and sum(model.bank_rows) > 20
    assert first == 0x1F00

    # A window that reaches past the last row is shorter
    await bench.pulse("run_start")
    bench.set_window(1, 0x1F800)
    await RisingEdge(dut.clk)
    reads = [fail_read(window_phys(bench, offset, bank), lanes_word([3], [0]))
             for offset, bank in ((0, 0), (0x7FF, 15), (0x7FF, 3), (0x7FE, 3), (100, 9))]
    reads.append(fail_read(window_phys(bench, -1, 2), lanes_word([4], [1])))
    await bench.reads(reads)
    await bench.check_all("window at the top")
    assert bench.model.bitmap_ovf == 1 and bench.model.bitmap[0x1FF] != 0


@cocotb.test()
async def test_bitmap_back_to_back(dut):
    """Consecutive fails on one word, on alternating words and on one bit."""
    bench = Bench(dut, bitmap_rank=1, bitmap_row_first=0x400)
    await bench.start()
    word = lanes_word([9], [2])
    reads = []
    # Every bit of one word on consecutive cycles, some twice in a row
    for offset in range(4):
        for bank in range(16):
            reads.append(fail_read(window_phys(bench, offset, bank), word))
            if bank % 5 == 0:
                reads.append(fail_read(window_phys(bench, offset, bank, col=3), word))
    # Two words alternating, then three
    for i in range(24):
        reads.append(fail_read(window_phys(bench, 8 + 4 * (i % 2), i % 16), word))
    for i in range(24):
        reads.append(fail_read(window_phys(bench, 20 + 4 * (i % 3) + (i % 4), i % 7), word))
    # Outside fails in between updates of one word
    for i in range(12):
        if i % 2:
            reads.append(fail_read(window_phys(bench, 5000, i), word))
        else:
            reads.append(fail_read(window_phys(bench, 40 + (i % 4), i), word))
    await bench.reads(reads)
    await bench.check_all("back-to-back bitmap updates")
    model = bench.model
    assert model.bitmap[0] == (1 << 64) - 1
    assert model.bitmap_overflow_events == 1


@cocotb.test()
async def test_bitmap_bank_counts(dut):
    """Bank row counts around the bank rule, repeated fails counted once."""
    bench = Bench(dut, bitmap_rank=0, bitmap_row_first=0x800)
    await bench.start()
    rng = random.Random(33)
    reads = []
    # Bank 5 gets 16 failing rows, bank 6 only 15, each row failing several times
    for bank, rows in ((5, 16), (6, 15)):
        offsets = rng.sample(range(4096), rows)
        for repeat in range(3):
            for offset in offsets:
                reads.append(fail_read(window_phys(bench, offset, bank, rng.randrange(128)),
                                       lanes_word([rng.randrange(LANES)], [repeat])))
    # The same rows of bank 7 in another rank and outside the window
    for offset in range(20):
        reads.append(fail_read(window_phys(bench, offset, 7, rank=3), lanes_word([1], [0])))
        reads.append(fail_read(window_phys(bench, 4096 + offset, 7), lanes_word([1], [0])))
    rng.shuffle(reads)
    await bench.reads(reads, gap_rng=random.Random(34))
    await bench.classify()
    await bench.check_all("bank row counts")
    model = bench.model
    assert model.bank_rows[5] == 16 and model.bank_rows[6] == 15 and model.bank_rows[7] == 0
    classes = set(model.classes())
    assert CLASS_BANK in classes and CLASS_CELL in classes


@cocotb.test()
async def test_bitmap_overflow_status(dut):
    """BITMAP_OVF counts every outside fail, status and event once a run."""
    bench = Bench(dut, bitmap_rank=3, bitmap_row_first=100)
    await bench.start()
    outside = [fail_read(window_phys(bench, 5000 + i, i % 16), lanes_word([i % 72], [0]))
               for i in range(6)]
    await bench.reads([pass_read(window_phys(bench, 9000, 1)),
                       error_read(window_phys(bench, 9000, 1), 2)])
    await bench.check_all("no overflow from passing and error reads")
    assert bench.model.bitmap_ovf == 0
    await bench.reads(outside)
    await bench.check_all("first overflow")
    assert int(dut.bitmap_overflow.value) == 1 and bench.ev_bitmap_overflow == 1
    await bench.reads(outside[:3])
    await bench.check_all("more overflow")
    assert bench.model.bitmap_ovf == 9

    # START clears the count and the status, and a new run raises the event again
    await bench.pulse("run_start")
    await bench.check_all("after run start")
    assert int(dut.bitmap_overflow.value) == 0
    await bench.reads(outside[:1])
    await bench.check_all("second run")
    assert bench.ev_bitmap_overflow == 2

    # Soft reset clears them as well
    await bench.pulse("bist_rst_n")
    await bench.check_all("after soft reset")


@cocotb.test()
async def test_bitmap_cleared_by_start(dut):
    """START clears the bitmap, fails in the cycles right after it are kept."""
    bench = Bench(dut, bitmap_rank=0, bitmap_row_first=0)
    await bench.start()
    rng = random.Random(35)
    first_run = [fail_read(window_phys(bench, rng.randrange(4096), rng.randrange(16)),
                           lanes_word([rng.randrange(LANES)], [0])) for _ in range(150)]
    await bench.reads(first_run)
    await bench.check_all("first run")
    old_words = [index for index, word in enumerate(bench.model.bitmap) if word]

    # Fails in the cycle of the start are dropped, the next ones are kept. Some
    # fall on words of the first run, which must read as if empty.
    second_run = [fail_read(window_phys(bench, 4 * old_words[i] + (i % 4), (i * 3) % 16),
                            lanes_word([5], [1])) for i in range(12)]
    dut.run_start.value = 1
    bench._apply(first_run[0], None)
    await RisingEdge(dut.clk)
    dut.run_start.value = 0
    bench.model.clear()
    await bench.drive_cycles([(read, None) for read in second_run])
    await bench.check_all("second run right after start")
    for index in old_words:
        expected = bench.model.bitmap[index]
        got = await bench.read_register(BITMAP_BASE + 8 * index)
        got |= await bench.read_register(BITMAP_BASE + 8 * index + 4) << 32
        assert got == expected, f"word {index}: got {got:#x} expected {expected:#x}"


@cocotb.test()
async def test_bitmap_reads_during_updates(dut):
    """Bitmap words read over the control port while fails set bits."""
    bench = Bench(dut, bitmap_rank=2, bitmap_row_first=0x3000)
    await bench.start()
    rng = random.Random(36)
    history = []

    async def traffic():
        for i in range(1500):
            read = None
            pick = rng.random()
            if pick < 0.7:
                # Clusters of rows, so consecutive fails often share a word
                base = 64 * ((i // 40) % 8)
                phys = window_phys(bench, base + rng.randrange(24), rng.randrange(16),
                                   rng.randrange(128))
                read = fail_read(phys, lanes_word([rng.randrange(LANES)], [i % 8]))
            elif pick < 0.8:
                read = fail_read(window_phys(bench, 4096 + i, 3), lanes_word([2], [0]))
            bench._apply(read, None)
            await RisingEdge(dut.clk)
            history.append(list(bench.model.bitmap))
        dut.res_valid.value = 0

    writer = cocotb.start_soon(traffic())
    samples = []
    while not writer.done():
        word = rng.choice((0, 1, 2, 3, 4, 5, 16, 17, 32, 48, 100, 1023))
        half = rng.randrange(2)
        issued = len(history)
        got = await bench.read_register(BITMAP_BASE + 8 * word + 4 * half)
        samples.append((word, half, issued, got))
    await writer
    await bench.check_all("after the stream")
    # A read shows every bit set by fails driven at least eight cycles before
    # its request and no bit that the run never sets.
    final = bench.model.bitmap
    for word, half, issued, got in samples:
        low = history[issued - 8][word] if issued >= 8 else 0
        low = (low >> (32 * half)) & 0xFFFFFFFF
        high = (final[word] >> (32 * half)) & 0xFFFFFFFF
        assert got & low == low and got & ~high == 0, \
            f"word {word} half {half}: got {got:#x}, bits {low:#x} to {high:#x}"
    dut._log.info("%d bitmap reads during updates, cycles to rd_ack %s", len(samples),
                  dict(sorted(bench.ack_counts.items())))
    assert len(samples) > 100 and bench.max_ack <= ACK_BOUND


@cocotb.test()
async def test_bitmap_reads_saturated(dut):
    """Bitmap reads while every cycle brings a fail on a word that holds data."""
    bench = Bench(dut, bitmap_rank=0, bitmap_row_first=0)
    await bench.start()
    rng = random.Random(40)
    # One fail on each of 256 words, so every later word holds data
    await bench.reads([fail_read(window_phys(bench, 4 * word, word % 16), lanes_word([1], [0]))
                       for word in range(256)])
    await bench.idle()

    async def traffic():
        for i in range(600):
            word = (37 * i) % 256
            read = fail_read(window_phys(bench, 4 * word + (i % 4), i % 16),
                             lanes_word([2], [0]))
            bench._apply(read, None)
            await RisingEdge(dut.clk)
        dut.res_valid.value = 0

    writer = cocotb.start_soon(traffic())
    reads_done = 0
    while not writer.done():
        await bench.read_register(BITMAP_BASE + 8 * rng.randrange(256))
        reads_done += 1
    await writer
    await bench.check_all("after saturated updates")
    dut._log.info("%d bitmap reads under saturated updates, cycles to rd_ack %s", reads_done,
                  dict(sorted(bench.ack_counts.items())))
    assert bench.max_ack <= ACK_BOUND


def bit_phys(bench, word, bit, col=0):
    """Address of the fail that sets bit of word."""
    return window_phys(bench, 4 * word + bit // 16, bit % 16, col)


@cocotb.test()
async def test_bitmap_read_word_being_written(dut):
    """One word read at every phase of a burst of updates to it."""
    bench = Bench(dut, bitmap_rank=1, bitmap_row_first=0x2000)
    await bench.start()
    target = 77
    word = lanes_word([6], [3])

    # Every bit of the word is left set in the RAM by a first run
    await bench.reads([fail_read(bit_phys(bench, target, bit), word) for bit in range(64)])
    await bench.check_all("first run")
    burst = [(target, 3), (target, 40), (target + 1, 5), (target, 17), (target, 3),
             (target, 63), (target + 2, 0), (target, 33)]
    for held in (False, True):
        seen = [0, 0]
        for phase in range(len(burst) + 12):
            await bench.pulse("run_start")
            if held:
                await bench.reads([fail_read(bit_phys(bench, target, bit), word)
                                   for bit in (1, 36)])
                await bench.idle()
            half = phase % 2
            states = [bench.model.bitmap[target]]
            reader = None
            for cycle in range(max(len(burst), phase) + 1):
                if cycle == phase:
                    reader = cocotb.start_soon(
                        bench.read_register(BITMAP_BASE + 8 * target + 4 * half))
                if cycle < len(burst):
                    bench._apply(fail_read(bit_phys(bench, *burst[cycle]), word), None)
                    states.append(bench.model.bitmap[target])
                else:
                    bench._apply(None, None)
                await RisingEdge(dut.clk)
            dut.res_valid.value = 0
            got = await reader
            halves = [(state >> (32 * half)) & 0xFFFFFFFF for state in states]
            assert got in halves, \
                f"phase {phase} held {held}: got {got:#x}, not one of {halves}"
            # A later phase sees at least the bits of an earlier one
            assert seen[half] & ~got == 0, \
                f"phase {phase} held {held}: got {got:#x} after {seen[half]:#x}"
            seen[half] = got
            if phase >= len(burst) + ACK_BOUND:
                assert got == halves[-1], f"phase {phase}: got {got:#x} expected {halves[-1]:#x}"
            dut._log.info("held %s phase %2d: step %d of %d", held, phase,
                          halves.index(got), len(burst))
        await bench.check_all(f"burst held {held}")


@cocotb.test()
async def test_bitmap_reads_across_start(dut):
    """Bitmap reads under saturated updates while run starts clear the map."""
    bench = Bench(dut, bitmap_rank=3, bitmap_row_first=0x100)
    await bench.start()
    rng = random.Random(41)
    starts = (250, 551, 820)
    runs = []
    history = []

    def pool(run):
        return [8 * run + 5 * index for index in range(32)]

    async def traffic():
        run = 0
        for i in range(1100):
            words = pool(run)
            phys = bit_phys(bench, words[(37 * i) % len(words)], rng.randrange(64),
                            rng.randrange(128))
            if i in starts:
                runs.append(list(bench.model.bitmap))
            bench._apply(fail_read(phys, lanes_word([rng.randrange(LANES)], [i % 8])), None)
            if i in starts:
                # The fail of the start cycle is dropped with the map
                dut.run_start.value = 1
                await RisingEdge(dut.clk)
                dut.run_start.value = 0
                bench.model.clear()
                run += 1
            else:
                await RisingEdge(dut.clk)
            history.append((run, list(bench.model.bitmap)))
        dut.res_valid.value = 0
        runs.append(list(bench.model.bitmap))

    writer = cocotb.start_soon(traffic())
    samples = []
    words = sorted({word for run in range(len(starts) + 1) for word in pool(run)} | {1000})
    while not writer.done():
        word = rng.choice(words)
        half = rng.randrange(2)
        issued = len(history)
        got = await bench.read_register(BITMAP_BASE + 8 * word + 4 * half)
        samples.append((word, half, issued, got))
    await writer
    await bench.check_all("after the last run")

    # A read shows the bits set at least eight cycles before its request in
    # its run, and only bits of a run that it overlaps.
    last = len(history) - 1
    for word, half, issued, got in samples:
        run_first = history[max(issued - ACK_BOUND, 0)][0]
        run_last = history[min(issued + ACK_BOUND, last)][0]
        high = 0
        for run in range(run_first, run_last + 1):
            high |= runs[run][word]
        low = 0
        if issued >= ACK_BOUND and run_first == run_last:
            low = history[issued - ACK_BOUND][1][word]
        low = (low >> (32 * half)) & 0xFFFFFFFF
        high = (high >> (32 * half)) & 0xFFFFFFFF
        assert got & low == low and got & ~high == 0, \
            f"word {word} half {half} at {issued}: got {got:#x}, bits {low:#x} to {high:#x}"
    near = sum(1 for _, _, issued, _ in samples
               if any(abs(issued - start) <= ACK_BOUND for start in starts))
    dut._log.info("%d bitmap reads across %d run starts, %d near a start, cycles to rd_ack %s",
                  len(samples), len(starts), near, dict(sorted(bench.ack_counts.items())))
    assert len(samples) > 150 and near >= len(starts)
    assert bench.max_ack <= ACK_BOUND


# ============================================================================
# Classifier
# ============================================================================
@cocotb.test()
async def test_classify_classes(dut):
    """Every class, and records that meet several rules take the first."""
    bench = Bench(dut, lane=3, row=3, col=3, bitmap_rank=1, bitmap_row_first=0)
    await bench.start()
    rng = random.Random(37)
    reads = []
    # Row 500 of rank 0 storms, its first read on column 99
    for i in range(5):
        col = 99 if i == 0 else 40 + i
        reads.append(fail_read(pack_phys(0, 2, 2, 500, col), lanes_word([30 + i], [1])))
    # Lane 7 storms on column 99, which storms as well
    for i in range(5):
        reads.append(fail_read(pack_phys(0, 0, 0, 200 + i, 99), lanes_word([7], [i])))
    for i in range(3):
        reads.append(fail_read(pack_phys(0, 1, 1, 300 + i, 99), lanes_word([20 + i], [0])))
    # Bank 6 of rank 1 gets 16 failing rows, one of them a storm row
    for i in range(16):
        reads.append(fail_read(pack_phys(1, 1, 2, 1000 + 8 * i, 100 + i),
                               lanes_word([40 + (i % 8)], [2])))
    for i in range(3):
        reads.append(fail_read(pack_phys(1, 1, 2, 1000, 70 + i), lanes_word([50 + i], [3])))
    # The same bank in rank 2 is not the bitmap's rank
    for i in range(16):
        reads.append(fail_read(pack_phys(2, 1, 2, 1000 + 8 * i, 20 + i),
                               lanes_word([10 + (i % 8)], [i % 8])))
    # Cells, and error responses
    for i in range(6):
        reads.append(fail_read(pack_phys(3, 3, 3, 7000 + 11 * i, 5 * i),
                               lanes_word([60 + i], [4])))
        reads.append(error_read(pack_phys(0, 0, 0, 9, i), rng.choice((1, 2, 3))))
    await bench.reads(reads)
    await bench.idle()
    before = list(bench.model.log)
    await bench.check_all("before classification")
    cycles = await bench.classify()
    await bench.check_all("classified")
    classes = bench.model.classes()
    for wanted in (CLASS_NONE, CLASS_CELL, CLASS_ROW, CLASS_COLUMN, CLASS_DQ, CLASS_BANK):
        assert wanted in classes, f"no record of class {wanted}: {classes}"
    dut._log.info("%d records classified in %d cycles: %s", len(before), cycles, classes)
    assert cycles <= len(before) + 6

    # Records that meet more than one rule
    def class_of(phys):
        return [c for word, c in zip(bench.model.log, classes)
                if (word >> 32) & 0x3FFFFFFF == phys]
    assert class_of(pack_phys(0, 2, 2, 500, 99)) == [CLASS_COLUMN]
    assert class_of(pack_phys(0, 0, 0, 200, 99)) == [CLASS_DQ]
    assert class_of(pack_phys(1, 1, 2, 1000, 100)) == [CLASS_ROW]
    assert class_of(pack_phys(1, 1, 2, 1008, 101)) == [CLASS_BANK]
    assert class_of(pack_phys(2, 1, 2, 1008, 21)) == [CLASS_CELL]

    # A second pass gives the same classes
    await bench.classify()
    await bench.check_all("classified twice")


@cocotb.test()
async def test_classify_thresholds_off(dut):
    """With every threshold zero only the bank rule and cells remain."""
    bench = Bench(dut, lane=0, row=0, col=0, bitmap_rank=0, bitmap_row_first=0)
    await bench.start()
    reads = [fail_read(pack_phys(0, 3, 1, 4 * i, 7), lanes_word([1], [0])) for i in range(20)]
    reads += [fail_read(pack_phys(0, 0, 0, 2, 7), lanes_word([1, 2], [i])) for i in range(8)]
    await bench.reads(reads)
    await bench.classify()
    await bench.check_all("thresholds off")
    assert set(bench.model.classes()) == {CLASS_BANK, CLASS_CELL}


@cocotb.test()
async def test_classify_empty_and_restart(dut):
    """CLASSIFY on an empty log, and a run start in the middle of a pass."""
    bench = Bench(dut, lane=2, row=2, col=2)
    await bench.start()
    cycles = await bench.classify()
    assert cycles <= 6
    rng = random.Random(38)
    reads = [fail_read(spread_phys(rng, i), rng.getrandbits(576) | 1) for i in range(200)]
    await bench.reads(reads)
    await bench.idle()
    dut.classify.value = 1
    await RisingEdge(dut.clk)
    dut.classify.value = 0
    for _ in range(40):
        await RisingEdge(dut.clk)
    await bench.pulse("run_start")
    await ReadOnly()
    assert int(dut.classify_busy.value) == 0, "run start did not stop the classifier"
    await RisingEdge(dut.clk)
    await bench.reads(reads[:30])
    await bench.check_all("after a stopped pass")


@cocotb.test()
async def test_classify_log_reads(dut):
    """Log words read while the classifier rewrites a full log."""
    bench = Bench(dut, lane=4, row=3, col=5, bitmap_rank=0, bitmap_row_first=0)
    await bench.start()
    rng = random.Random(39)
    reads = []
    for i in range(300):
        phys = pack_phys(0, rng.randrange(4), rng.randrange(4), rng.randrange(64),
                         rng.randrange(128))
        if i % 19 == 4:
            reads.append(error_read(phys, 2))
        else:
            reads.append(fail_read(phys, rng.getrandbits(576) | 1, element=i % 64,
                                   iteration=i))
    await bench.reads(reads)
    await bench.idle()
    before = list(bench.model.log)
    after_model = bench.model
    dut.classify.value = 1
    await RisingEdge(dut.clk)
    dut.classify.value = 0
    after_model.classify()
    after = list(after_model.log)
    checked = 0
    await ReadOnly()
    while int(dut.classify_busy.value):
        await RisingEdge(dut.clk)
        index = rng.randrange(len(before))
        word = rng.randrange(8)
        got = await bench.read_register(LOG_BASE + 32 * index + 4 * word)
        allowed = {(before[index] >> (32 * word)) & 0xFFFFFFFF,
                   (after[index] >> (32 * word)) & 0xFFFFFFFF}
        assert got in allowed, f"record {index} word {word}: got {got:#x}, allowed {allowed}"
        checked += 1
        await ReadOnly()
    await RisingEdge(dut.clk)
    await bench.check_all("after classification with reads")
    dut._log.info("%d log words read while classifying, cycles to rd_ack %s", checked,
                  dict(sorted(bench.ack_counts.items())))
    assert checked >= 20 and bench.max_ack <= ACK_BOUND
