# ============================================================================
# test_trn_restore.py : codes kept by lanes that fail a training step
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from trn_checks import (CI_RD_VREF, CI_SWEEP, CI_WR_VREF, check, masks, report, run_training,
                        setup_training, untrained)
from trn_env import (CTRL_START, CTRL_TRACK_EN, STATE_ABORTED, STATE_DONE, STATE_FAILED,
                     STEP_GATE, STEP_NAMES, STEP_RD_VREF, STEP_WL, STEP_WR_EYE, STEP_WR_VREF,
                     TrnEnv, sweep_value, vref_value)
from trn_phy import (BITS, BYTES, CODE_GATE, CODE_NAMES, CODE_RD_DESKEW, CODE_RD_DQS,
                     CODE_RD_VREF, CODE_WR_DESKEW, CODE_WR_DQ, MR_MISSION,
                     PHY_READ_VREF_DEFAULT, Ramp, SkewSet)

ALL_STEPS  = 0x7F
GATE_BYTE  = 3
LEVEL_GATE = 1 << STEP_WL | 1 << STEP_GATE

# Short sweeps for the leveling and gate runs: two bursts per point and
# 32-tap coarse steps, as the abort tests use.
SHORT_SWEEP = sweep_value(n=2, vote_limit=0, coarse=5, scan=2, eye=1)

# A byte whose eyes are 11 taps wide, under the 16 taps of READ_MIN and
# WRITE_MIN, at its best Vref
NARROW_HALF = 5
NARROW_BYTE = 5

# Write Vref scan on odd VrefDQ values, so it never visits the mission value
# 24 at which the narrow write byte is open
ODD_WR_VREF = vref_value(9, 8, 2)


async def copy_matches_phy(env, rank, kinds, problems, what):
    """CODE_DATA of every lane of the kinds against what the PHY holds."""
    held = env.core.settled_codes(rank)
    copy = await env.read_codes(rank, kinds)
    for kind in kinds:
        for index, value in enumerate(copy[kind]):
            check(value == held[kind][index], problems,
                  f"{what}: master copy {CODE_NAMES[kind]}[{index}] {value}, PHY holds "
                  f"{held[kind][index]}")


# ============================================================================
# Gate of a failing byte after an aborted sweep or an override
# ============================================================================
async def gate_env(dut, watchdog=600_000):
    """The controller acks the first run with eight refreshes postponed, so
    the two runs of a test pay the grant debt of 8 twice and keep the
    refreshes pulled in within the 8 that DDR4 credits."""
    skews = SkewSet(int(cocotb.RANDOM_SEED))
    env = TrnEnv(dut, skews=skews, watchdog=watchdog, initial_debt=8, postpone=8)
    await env.reset()
    await env.program_timing()
    return env


async def level_gate_run(env, problems, expect):
    await setup_training(env, steps=LEVEL_GATE, sweep=SHORT_SWEEP)
    status, _, _ = await run_training(env, problems, timeout=400_000, expect=expect)
    return status


async def failing_gate(env, problems, before):
    """WL and GATE with the byte's preamble out of the gate's reach: GATE
    fails the byte alone, which keeps the gate code it had before."""
    env.skews.gate_out_of_reach(0, GATE_BYTE)
    status = await level_gate_run(env, problems, STATE_FAILED)
    found = await masks(env, 0)
    want = {STEP_NAMES[STEP_GATE]: (0, 1 << GATE_BYTE)}
    check(found == want, problems, f"fail masks {found}, expected {want}")
    copy = await env.read_code(0, CODE_GATE, GATE_BYTE)
    held = env.core.settled_codes(0)[CODE_GATE][GATE_BYTE]
    env.dut._log.info("byte %d gate code %d before the run, after it %d in the master copy "
                      "and %d in the PHY", GATE_BYTE, before, copy, held)
    check(copy == before, problems,
          f"master copy of byte {GATE_BYTE}'s gate code {copy}, {before} before the run")
    check(held == before, problems,
          f"PHY holds byte {GATE_BYTE}'s gate code {held}, {before} before the run")
    await copy_matches_phy(env, 0, (CODE_GATE,), problems, "after the failed GATE")
    return status


async def gate_after_abort(dut, point):
    """An override sets byte 3's gate code to 1500, a GATE run is aborted
    once its coarse sweep has transferred the given point to the byte, and
    CODE_DATA then reads that point. A WL and GATE run with the byte's
    preamble out of reach fails the byte, which must get back that point in
    the master copy and the PHY."""
    problems = []
    env = await gate_env(dut)
    await env.write_code(0, CODE_GATE, GATE_BYTE, 1500)
    await env.cycles(40)

    # GATE alone, aborted once the sweep has moved the byte's code
    await setup_training(env, steps=1 << STEP_GATE, sweep=SHORT_SWEEP)
    since = len(env.core.code_log)
    await env.start()
    waited = 0
    while not any(kind == CODE_GATE and index == GATE_BYTE and value == point
                  for _, _, kind, index, value in env.core.code_log[since:]):
        await RisingEdge(dut.clk)
        waited += 1
        if waited > 300_000:
            raise TimeoutError(f"gate point {point} never transferred to byte {GATE_BYTE}")
    await env.abort()
    status = await env.wait_end(50_000, poll=16)
    check(status.state == STATE_ABORTED, problems, f"aborted run ended {status}")
    before = await env.read_code(0, CODE_GATE, GATE_BYTE)
    held = env.core.settled_codes(0)[CODE_GATE][GATE_BYTE]
    check(before != 1500 and before == held, problems,
          f"after the abort byte {GATE_BYTE}'s gate code reads {before}, PHY holds {held}")
    dut._log.info("ABORT after gate point %d: byte %d reads %d", point, GATE_BYTE, before)

    await failing_gate(env, problems, before)
    report(env, problems, dut._log)


@cocotb.test()
async def restore_gate_abort_32(dut):
    await gate_after_abort(dut, 32)


@cocotb.test()
async def restore_gate_abort_64(dut):
    await gate_after_abort(dut, 64)


@cocotb.test()
async def restore_gate_abort_128(dut):
    await gate_after_abort(dut, 128)


@cocotb.test()
async def restore_gate_override(dut):
    """A clean WL and GATE run, then an override of byte 3's gate code to
    1603, then the same run with the byte's preamble out of reach: the byte
    fails GATE and keeps 1603."""
    problems = []
    env = await gate_env(dut)
    await level_gate_run(env, problems, STATE_DONE)
    found = await masks(env, 0)
    check(not found, problems, f"fail masks after the clean run: {found}")
    await env.write_code(0, CODE_GATE, GATE_BYTE, 1603)
    await env.cycles(40)
    before = await env.read_code(0, CODE_GATE, GATE_BYTE)
    check(before == 1603, problems, f"override of 1603 reads back {before}")
    await failing_gate(env, problems, 1603)
    report(env, problems, dut._log)


@cocotb.test()
async def restore_gate_override_in_flight(dut):
    """Two overrides of byte 3's gate code (1500, then 1603) are written
    right before START of a GATE run with the byte's preamble out of reach.
    With no grant debt and one refresh pulled in, the run is granted while
    the second override still waits out the spacing of gate overrides. The
    byte fails GATE and must keep 1603, the code the PHY held when the gate
    sweep began."""
    problems = []
    skews = SkewSet(int(cocotb.RANDOM_SEED))
    env = TrnEnv(dut, skews=skews, watchdog=600_000)
    await env.reset()
    await env.program_timing()
    env.skews.gate_out_of_reach(0, GATE_BYTE)
    await setup_training(env, steps=1 << STEP_GATE, sweep=SHORT_SWEEP)
    await env.write("REFRESH", 1)
    await env.write("IRQ_STATUS", 0xFF)

    since = len(env.core.code_log)
    await env.write_code(0, CODE_GATE, GATE_BYTE, 1500)
    await env.write_code(0, CODE_GATE, GATE_BYTE, 1603)
    await env.write("CTRL", CTRL_START)
    started = env.core.cycle
    status = await env.wait_end(400_000, poll=16)
    check(status.state == STATE_FAILED, problems, f"GATE run ended {status}")

    # The case needs the second override to reach the PHY after START
    gate_codes = [(when, value) for when, _, kind, index, value in env.core.code_log[since:]
                  if kind == CODE_GATE and index == GATE_BYTE]
    dut._log.info("START at cycle %d, first gate codes of byte %d (cycle, value): %s",
                  started, GATE_BYTE, gate_codes[:4])
    check([value for _, value in gate_codes[:2]] == [1500, 1603], problems,
          f"the overrides are not the first gate codes of byte {GATE_BYTE}: {gate_codes[:4]}")
    check(len(gate_codes) > 1 and gate_codes[1][0] > started, problems,
          f"1603 reached the PHY before START (cycle {started}): {gate_codes[:2]}")
    copy = await env.read_code(0, CODE_GATE, GATE_BYTE)
    held = env.core.settled_codes(0)[CODE_GATE][GATE_BYTE]
    dut._log.info("byte %d gate code after the run %d in the master copy, %d in the PHY",
                  GATE_BYTE, copy, held)
    check(copy == 1603, problems, f"master copy of byte {GATE_BYTE}'s gate code {copy}, "
          "1603 before the sweep")
    check(held == 1603, problems, f"PHY holds byte {GATE_BYTE}'s gate code {held}, "
          "1603 before the sweep")
    report(env, problems, dut._log)


@cocotb.test()
async def restore_gate_step_in_flight(dut):
    """Rank 0 is tracked with a GATE_THRESHOLD of 1 under gate ramps of one
    tap per 40 cycles, and the PHY takes each code 15 cycles after it is
    presented, so gate steps of the rank are still on their way when START
    of a GATE run is written. Every byte's preamble is out of reach, so
    every byte fails GATE and must keep the gate code that reached the PHY
    last before the gate sweep."""
    problems = []
    skews = SkewSet(int(cocotb.RANDOM_SEED), ranks=1)
    for rank in range(4):
        skews.write_vref_optimum[rank] = MR_MISSION[6] & 0x3F
    env = TrnEnv(dut, skews=skews, watchdog=400_000)
    await env.reset()
    await env.program_timing()
    await env.write("TRACK_CTRL", 1 << 8 | 4 << 16)
    await env.write("TRACK_WIN", 0)
    await env.load_codes(0, env.skews.trained_codes(0))
    await env.write("RANKS", 1 | env.present << 4 | 1 << 8)
    await env.cycles(8)

    # Gate steps faster than the PHY takes them
    env.core.code_delay = 15
    begun = env.cycle
    for byte in range(BYTES):
        sign = 1 if byte % 2 else -1
        env.core.set_read_drift(0, byte, Ramp(40, 24, begun, sign))
        env.core.set_gate_drift(0, byte, Ramp(40, 96, begun, -sign))
    await env.write("CTRL", CTRL_TRACK_EN)
    env.ctl.traffic = True
    # At this point of the refresh schedule the run copies the master copy
    # about 35 cycles after START, before the waiting steps have drained
    await env.cycles(3000)

    for byte in range(BYTES):
        env.skews.gate_out_of_reach(0, byte)
    await setup_training(env, steps=1 << STEP_GATE, sweep=SHORT_SWEEP)
    await env.write("REFRESH", 0x08)
    since = len(env.core.code_log)
    await env.write("CTRL", CTRL_START | CTRL_TRACK_EN)
    started = env.core.cycle
    env.ctl.traffic = False
    status = await env.wait_end(300_000, poll=64)
    check(status.state == STATE_FAILED, problems, f"GATE run ended {status}")

    # Last gate code of each byte before the first gate sweep code
    log = env.core.code_log
    sweep = next(index for index in range(since, len(log))
                 if log[index][1] == 0 and log[index][2] == CODE_GATE and log[index][4] == 0)
    before = {}
    for cycle, rank, kind, index, value in log[:sweep]:
        if rank == 0 and kind == CODE_GATE:
            before[index] = (cycle, value)
    late = [cycle for cycle, _ in before.values() if cycle > started]
    dut._log.info("START at cycle %d, first gate sweep code at cycle %d, %d bytes with a gate "
                  "code after START", started, log[sweep][0], len(late))
    held = env.core.settled_codes(0)[CODE_GATE]
    for byte in range(BYTES):
        cycle, value = before[byte]
        copy = await env.read_code(0, CODE_GATE, byte)
        check(copy == value and held[byte] == value, problems,
              f"byte {byte}: last gate code before the sweep {value} (cycle {cycle}), after "
              f"the run master copy {copy} and PHY {held[byte]}")

    # The ramps outrun tracking, so the models' mission read errors are
    # expected here and left out
    for line in problems:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# ============================================================================
# Read Vref scan with no point meeting READ_MIN
# ============================================================================
@cocotb.test()
async def restore_rd_vref(dut):
    """Byte 5's read eye is 11 taps wide at its best read Vref, 32, which is
    the PHY's Vref during RD_EYE. Every byte's CODE_RD_VREF is set to 32 by
    override before a run of every step. RD_EYE passes the byte (READ_MIN
    does not apply there with RD_VREF enabled), and no point of the read Vref
    scan meets READ_MIN, so RD_VREF fails the byte. It must keep read Vref 32
    and the read DQS code and deskews that RD_EYE set, so its sample points
    stay at the model's eye centers."""
    problems = []
    seed = int(cocotb.RANDOM_SEED)
    skews = SkewSet(seed, narrow_read_bytes=[(0, NARROW_BYTE, NARROW_HALF)])
    for rank in range(4):
        skews.read_vref_optimum[rank][NARROW_BYTE] = PHY_READ_VREF_DEFAULT
    env = TrnEnv(dut, skews=skews, watchdog=1_200_000)
    untrained(env)
    await env.reset()
    await env.program_timing()
    for byte in range(BYTES):
        await env.write_code(0, CODE_RD_VREF, byte, PHY_READ_VREF_DEFAULT)
    await env.cycles(40)

    await setup_training(env, steps=ALL_STEPS, sweep=CI_SWEEP, rd_vref=CI_RD_VREF,
                         wr_vref=CI_WR_VREF)
    await run_training(env, problems, timeout=1_000_000, expect=STATE_FAILED)
    # The final read eye skips the failed byte, so none of its bits is set
    found = await masks(env, 0)
    want = {STEP_NAMES[STEP_RD_VREF]: (0, 1 << NARROW_BYTE)}
    check(found == want, problems, f"fail masks {found}, expected {want}")

    held = env.core.settled_codes(0)
    copy = {kind: await env.read_code(0, kind, NARROW_BYTE) for kind in (CODE_RD_VREF,
                                                                         CODE_RD_DQS)}
    want_dqs, _ = skews.expected_read(0, NARROW_BYTE)
    dut._log.info("byte %d: read Vref %d in the PHY, %d in the master copy; read DQS %d in "
                  "the PHY, %d in the master copy, eye center code %d", NARROW_BYTE,
                  held[CODE_RD_VREF][NARROW_BYTE], copy[CODE_RD_VREF],
                  held[CODE_RD_DQS][NARROW_BYTE], copy[CODE_RD_DQS], want_dqs)
    check(held[CODE_RD_VREF][NARROW_BYTE] == PHY_READ_VREF_DEFAULT and
          copy[CODE_RD_VREF] == PHY_READ_VREF_DEFAULT, problems,
          f"byte {NARROW_BYTE} read Vref {held[CODE_RD_VREF][NARROW_BYTE]} in the PHY, "
          f"{copy[CODE_RD_VREF]} in the master copy, {PHY_READ_VREF_DEFAULT} before RD_VREF")
    check(abs(held[CODE_RD_DQS][NARROW_BYTE] - want_dqs) <= 1, problems,
          f"byte {NARROW_BYTE} read DQS {held[CODE_RD_DQS][NARROW_BYTE]} in the PHY, the "
          f"eye calls for {want_dqs}")
    offsets = env.core.read_offsets(0)
    for bit in range(NARROW_BYTE * 8, NARROW_BYTE * 8 + 8):
        check(abs(offsets[bit]) <= 1, problems,
              f"bit {bit}: read sample point {offsets[bit]:+} taps from the eye center")
    await copy_matches_phy(env, 0, (CODE_RD_VREF, CODE_RD_DQS, CODE_RD_DESKEW), problems,
                           "after the failed RD_VREF")
    report(env, problems, dut._log)


# ============================================================================
# Write Vref scan with no point meeting WRITE_MIN
# ============================================================================
async def write_vref_fails(dut, steps):
    """Byte 5's write eye is 11 taps wide at every VrefDQ value except the
    mission value of MR6, where it is as wide as the others, and the scan
    visits odd values only. WR_VREF fails every byte. After the mode is left
    no write code goes to the PHY except the restore of its value from before
    the step, the WR_VREF mask holds the nine bytes and no bit, and every
    write code and write edge is as it was before the step."""
    problems = []
    seed = int(cocotb.RANDOM_SEED)
    mission = MR_MISSION[6] & 0x3F
    skews = SkewSet(seed, narrow_write_bytes=[(0, NARROW_BYTE, NARROW_HALF, mission)])
    for rank in range(4):
        skews.write_vref_optimum[rank] = mission
    env = TrnEnv(dut, skews=skews, watchdog=1_200_000)
    untrained(env)
    await env.reset()
    await env.program_timing()

    # PHY write codes when the rank first enters VrefDQ training, and the
    # cycles in which it leaves the mode
    before = {}
    exits = []
    mrs = env.core._mrs

    def watched(ck, rank, number, value):
        if rank.index == 0 and number == 6:
            training = value >> 7 & 1
            if training and not rank.vref_training and not before:
                codes = env.core.settled_codes(0)
                before[CODE_WR_DQ] = list(codes[CODE_WR_DQ])
                before[CODE_WR_DESKEW] = list(codes[CODE_WR_DESKEW])
            if not training and rank.vref_training:
                exits.append(ck // 4)
        mrs(ck, rank, number, value)

    env.core._mrs = watched

    await setup_training(env, steps=steps, sweep=CI_SWEEP, rd_vref=CI_RD_VREF,
                         wr_vref=ODD_WR_VREF)
    await env.write("IRQ_STATUS", 0xFF)
    await env.write("CTRL", 1)
    await env.wait_step(0, STEP_WR_VREF, 800_000, poll=64)
    edges_before = await env.read_edges(0, write=True)
    status = await env.wait_end(600_000, poll=256)
    check(status.state == STATE_FAILED, problems, f"run ended {status}")
    check(bool(before), problems, "the rank never entered VrefDQ training")

    # write codes sent after VrefDQ training was left
    left = exits[-1] if exits else 0
    late = [(cycle, kind, index, value) for cycle, rank, kind, index, value in env.core.code_log
            if rank == 0 and cycle > left and kind in (CODE_WR_DQ, CODE_WR_DESKEW)]
    strays = [entry for entry in late if before and entry[3] != before[entry[1]][entry[2]]]
    dut._log.info("%d write codes after VrefDQ training was left in cycle %d, %d of them not "
                  "the value from before the step", len(late), left, len(strays))
    check(len(late) <= BYTES + BITS and not strays, problems,
          f"{len(late)} write codes after VrefDQ training was left, {len(strays)} not the "
          f"value from before the step, first {strays[:3]}")

    found = await masks(env, 0)
    vref_bits, vref_bytes = found.pop(STEP_NAMES[STEP_WR_VREF], (0, 0))
    check(vref_bytes == 0x1FF and vref_bits == 0, problems,
          f"WR_VREF fail bytes {vref_bytes:#x}, bits {vref_bits:#x}")
    check(not found, problems, f"other fail masks set: {found}")
    check(env.core.ranks[0].mr[6] == MR_MISSION[6], problems,
          f"MR6 {env.core.ranks[0].mr[6]:#x} after the failed WR_VREF")

    held = env.core.settled_codes(0)
    for kind in (CODE_WR_DQ, CODE_WR_DESKEW):
        moved = [(index, before[kind][index], value) for index, value in enumerate(held[kind])
                 if before and value != before[kind][index]]
        check(not moved, problems, f"{CODE_NAMES[kind]} (lane, before, after) moved: "
              f"{moved[:6]}")
    await copy_matches_phy(env, 0, (CODE_WR_DQ, CODE_WR_DESKEW), problems,
                           "after the failed WR_VREF")
    edges_after = await env.read_edges(0, write=True)
    changed = [(bit, edges_before[bit], edges_after[bit]) for bit in range(BITS)
               if edges_before[bit] != edges_after[bit]]
    check(not changed, problems, f"{len(changed)} write edges changed after the step was "
          f"entered, first {changed[:3]}")
    for text in env.core.restored():
        problems.append(f"DRAM after the run: {text}")
    report(env, problems, dut._log)


@cocotb.test()
async def restore_wr_vref(dut):
    await write_vref_fails(dut, ALL_STEPS)


@cocotb.test()
async def restore_wr_vref_no_eye(dut):
    await write_vref_fails(dut, ALL_STEPS & ~(1 << STEP_WR_EYE))
