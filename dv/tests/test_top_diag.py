# ============================================================================
# test_top_diag.py : row bitmap, classifier and diagnosis score on ow_top
# ============================================================================

import math
import os
import random

import cocotb

from dram_faults import (Cell, ColumnFault, DeadLane, RowFault, StuckAt, Transition,
                         diagnosis_config, diagnosis_program, random_fault_set,
                         score_fault_set, verdict_text)
from ow_ref import (BG_KEYED, BG_SOLID, CLASS_BANK, CLASS_CELL, CLASS_COLUMN, CLASS_DQ,
                    CLASS_NAMES, CLASS_NONE, CLASS_ROW, CTRL_CLASSIFY, FAST_ROW,
                    MODE_OFFLINE, STATE_DONE, Config, LogRecord, Phys, Range, end,
                    march_c_minus)
from test_top_bist import report, run_program
from top_env import TopEnv

DIAG_SETS    = 20
DIAG_TARGET  = 0.95
RECORD_WORDS = range(5)


# ============================================================================
# Helpers
# ============================================================================
def wide_config(bg_word=0xC3_5A5A_0FF0_A5A5_3C3C):
    cfg = Config()
    cfg.mode = MODE_OFFLINE
    cfg.seed = 0x6A09E667F3BCC908
    cfg.bg_word = bg_word
    cfg.geometry = Phys(rank=1, bg=3, ba=3, row=0x1FFFF, col=0x7F)
    return cfg


async def check_bitmap(env, bench, name):
    words = await env.read_bitmap()
    overflow = await env.read("BITMAP_OVF")
    status = await env.status()
    irq = await env.read("IRQ_STATUS")
    problems = bench.compare_bitmap(words, overflow, status, irq)
    fmap = bench.reference.fmap
    env.dut._log.info(f"{name}: {bin(fmap.bitmap).count('1')} bits set, BITMAP_OVF "
                      f"{fmap.bitmap_ovf} expected, {overflow} seen")
    return [f"{name}: {line}" for line in problems]


async def classify_and_compare(env, bench, name):
    await env.classify()
    count = await env.read("LOG_COUNT") & 0x1FF
    records = await env.read_records(count)
    problems = bench.compare_classes(records)
    return [f"{name}: {line}" for line in problems], records


def classes_reached(bench):
    return {record.fault_class for record in bench.reference.fmap.log}


# ============================================================================
# Row bitmap
# ============================================================================
@cocotb.test()
async def bitmap_window(dut):
    """Fails inside the bitmap window, in another rank, below and above it."""
    env = TopEnv(dut, seed=71)
    await env.reset()
    env.ctrl.randomize(0.25)
    problems = []

    # window of rank 0 from row 8, fails on both sides of each edge
    first = 8
    cfg = wide_config()
    cfg.bitmap_rank, cfg.bitmap_first = 0, first
    cfg.ranges[0] = Range(Phys(0, 0, 0, first - 2, 0), Phys(1, 1, 0, first + 1, 1))
    cfg.ranges[1] = Range(Phys(0, 1, 1, first + 4094, 2), Phys(0, 1, 1, first + 4097, 3))
    program = march_c_minus(0, BG_SOLID) + march_c_minus(1, BG_KEYED, FAST_ROW) + [end()]
    faults = [DeadLane(44, 1), StuckAt(Cell(1, 1, 0, first, 9, 3), 0),
              RowFault(0, 1, 1, first + 4095, "invert")]
    bench, found = await run_program(env, cfg, program, faults=faults)
    problems += [f"edges: {line}" for line in found]
    problems += await check_bitmap(env, bench, "edges")
    fmap = bench.reference.fmap
    inside = [fmap.bitmap_bit(Phys(0, 0, 0, first, 0)),
              fmap.bitmap_bit(Phys(0, 1, 1, first + 4095, 0))]
    if None in inside or not all((fmap.bitmap >> bit) & 1 for bit in inside):
        problems.append("edges: the model's bitmap misses a window edge")
    if fmap.bitmap_ovf == 0:
        problems.append("edges: no fail outside the window")

    # window at the top of the row range in rank 1, earlier bits cleared by START
    top = 0x1F800
    cfg = wide_config()
    cfg.bitmap_rank, cfg.bitmap_first = 1, top
    cfg.ranges[0] = Range(Phys(1, 2, 1, 0x1FFFE, 5), Phys(1, 2, 3, 0x1FFFF, 5))
    cfg.ranges[1] = Range(Phys(1, 3, 0, top - 1, 0), Phys(1, 3, 0, top, 1))
    program = march_c_minus(0, BG_SOLID) + march_c_minus(1, BG_SOLID) + [end()]
    bench, found = await run_program(env, cfg, program, faults=[DeadLane(2, 0)])
    problems += [f"top: {line}" for line in found]
    problems += await check_bitmap(env, bench, "top")
    if not bench.reference.fmap.bitmap >> (2047 * 16):
        problems.append("top: the model sets no bit in the last row of the window")

    # every fail inside the window leaves the overflow clear
    cfg = wide_config()
    cfg.bitmap_rank, cfg.bitmap_first = 0, 0x100
    cfg.ranges[0] = Range(Phys(0, 0, 2, 0x100, 0), Phys(0, 0, 2, 0x103, 3))
    program = march_c_minus(0, BG_SOLID) + [end()]
    bench, found = await run_program(env, cfg, program,
                                     faults=[StuckAt(Cell(0, 0, 2, 0x102, 17, 66), 1),
                                             RowFault(0, 0, 2, 0x100, 1)])
    problems += [f"inside: {line}" for line in found]
    problems += await check_bitmap(env, bench, "inside")
    if bench.reference.fmap.bitmap_ovf:
        problems.append("inside: the model counts a fail outside the window")
    report(dut, "bitmap_window", problems)


# ============================================================================
# Classifier
# ============================================================================
@cocotb.test()
async def classify_records(dut):
    """CLASSIFY after a run gives every record the model's class, each class reached."""
    env = TopEnv(dut, seed=72)
    await env.reset()
    env.ctrl.randomize(0.25)
    problems = []
    reached = set()

    # DQ, column, row and cell in one bank, and a read error record
    cfg = diagnosis_config(random.Random(72))
    region = cfg.ranges[0].first
    rank, bg, ba, row, col = region.rank, region.bg, region.ba, region.row, region.col
    faults = [DeadLane(30, 1), ColumnFault(rank, bg, ba, 8 * col + 3, 0),
              RowFault(rank, bg, ba, row + 2, "invert"),
              StuckAt(Cell(rank, bg, ba, row + 1, 8 * (col + 2) + 6, 51), 1),
              Transition(Cell(rank, bg, ba, row + 3, 8 * (col + 1) + 1, 12), rising=False)]
    program = diagnosis_program()

    # CLASSIFY while busy is refused
    await env.configure(cfg)
    await env.load_program(program)
    bench = env.attach(cfg, program, faults)
    await env.start()
    if not await env.write_response("CTRL", CTRL_CLASSIFY):
        problems.append("CLASSIFY while BUSY accepted without PSLVERR")
    if (await env.status()).classify_busy:
        problems.append("CLASSIFY_BUSY set by a CLASSIFY written while BUSY")
    dut._log.info(f"CLASSIFY while BUSY written, {await env.status()}")
    await env.wait_final(100_000)
    await env.wait_idle_controller()
    bench.detach()

    env.ctrl.error_addr[("r", cfg.map.encode(Phys(rank, bg, ba, row, col + 3)))] = 2
    bench, found = await run_program(env, cfg, program, faults=faults)
    env.ctrl.error_addr.clear()
    problems += [f"mixed: {line}" for line in found]
    found, _ = await classify_and_compare(env, bench, "mixed")
    problems += found
    reached |= classes_reached(bench)

    # a second CLASSIFY gives the same classes
    found, _ = await classify_and_compare(env, bench, "again")
    problems += found

    # sixteen failing rows of one bank in the window's rank
    cfg = wide_config()
    cfg.bitmap_rank, cfg.bitmap_first = 0, 0
    cfg.ranges[0] = Range(Phys(0, 1, 0, 0, 4), Phys(0, 1, 1, 15, 4))
    faults = [ColumnFault(0, 1, 0, 8 * 4 + 5, 1), StuckAt(Cell(0, 1, 1, 7, 8 * 4, 20), 0)]
    program = march_c_minus(0, BG_SOLID, FAST_ROW) + [end()]
    bench, found = await run_program(env, cfg, program, faults=faults)
    problems += [f"bank: {line}" for line in found]
    found, _ = await classify_and_compare(env, bench, "bank")
    problems += found
    reached |= classes_reached(bench)

    # the same fails outside the window's rank are cells
    cfg.bitmap_rank = 1
    bench, found = await run_program(env, cfg, program, faults=faults)
    problems += [f"other rank: {line}" for line in found]
    found, _ = await classify_and_compare(env, bench, "other rank")
    problems += found
    if classes_reached(bench) - {CLASS_CELL}:
        problems.append("other rank: the model gives a class other than cell")

    missing = {CLASS_NONE, CLASS_CELL, CLASS_ROW, CLASS_COLUMN, CLASS_DQ, CLASS_BANK} - reached
    if missing:
        problems.append(f"classes not reached: {[CLASS_NAMES[c] for c in sorted(missing)]}")
    report(dut, "classify_records", problems)


# ============================================================================
# Diagnosis score
# ============================================================================
async def diagnosis_run(env, cfg, program, faults, first):
    """One fault set: run, CLASSIFY, and the design's records with their classes."""
    await env.configure(cfg, changed_only=not first)
    if first:
        await env.load_program(program)
    bench = env.attach(cfg, program, faults)
    await env.start()
    status = await env.wait_final(100_000)
    await env.wait_idle_controller()
    bench.detach()
    await env.classify()
    count = await env.read("LOG_COUNT") & 0x1FF
    values = await env.read_records(min(count, 256), RECORD_WORDS)
    return bench, status, [LogRecord.unpack(value) for value in values]


@cocotb.test()
async def diagnosis_score(dut):
    """Random fault sets under March C-, scored against the injected faults."""
    # the list's seed names the fault sets, so a miss can be replayed on the model alone
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", cocotb.RANDOM_SEED))
    env = TopEnv(dut, seed=seed)
    await env.reset()
    env.ctrl.randomize(0.2)
    program = diagnosis_program()
    correct = 0
    model_correct = 0
    problems = []
    for index in range(DIAG_SETS):
        rng = random.Random(seed * 1_000_003 + index)
        cfg = diagnosis_config(rng)
        faults = random_fault_set(rng, cfg)
        bench, status, records = await diagnosis_run(env, cfg, program, faults, index == 0)
        errors = bench.scoreboard_errors()
        if errors or status.state != STATE_DONE:
            problems.append(f"set {index}: {status}, {errors[:3]}")
        fmap = bench.reference.fmap
        model_classes = fmap.classify()
        model_ok = all(ok for _, _, ok in score_fault_set(faults, fmap.log, model_classes))
        model_correct += model_ok
        verdicts = score_fault_set(faults, records, [r.fault_class for r in records])
        agree = sum(1 for mine, theirs in zip(records, fmap.log)
                    if mine.fault_class == theirs.fault_class)
        if all(ok for _, _, ok in verdicts):
            correct += 1
        else:
            dut._log.warning(f"miss, set {index} (seed {seed}, {len(records)} records, "
                             f"{agree} classes as the model, model "
                             f"{'correct' if model_ok else 'also wrong'}): "
                             f"{verdict_text(faults, verdicts)}")
    needed = math.ceil(DIAG_TARGET * DIAG_SETS)
    dut._log.info(f"diagnosis score: {correct} of {DIAG_SETS} fault sets correct "
                  f"(seed {seed}, model {model_correct} of {DIAG_SETS}, {needed} needed)")
    if correct < needed:
        problems.append(f"{correct} of {DIAG_SETS} fault sets classified correctly, "
                        f"{needed} needed")
    report(dut, "diagnosis_score", problems)
